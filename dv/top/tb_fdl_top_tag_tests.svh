// Tag reuse, late completions and the bridge's side of the translation enable rule

localparam logic [15:0] REG_STAT_TLP_RX = REG_STAT + 16'(4 * STAT_TLP_RX);
localparam logic [15:0] REG_STAT_MALFORMED = REG_STAT + 16'(4 * STAT_MALFORMED);

// One-beat reads of every device function but skip, toward whichever host function
// has a free page. The lost reads of a test use ARID 15, so these never wait behind
// them on R. A read's old request header is forgotten, so its own shows when it is sent.
task automatic stream_reads(int skip, int size);
  fdl_tb_txn txn;
  for (int i = 0; !gen_stop[DEV]; i++) begin
    int func;
    func = i % active_funcs;
    if (func == skip) continue;
    txn = null;
    for (int target = 0; target < active_funcs && txn == null; target++) begin
      txn = make_txn(DEV, 0, func, 0, 0, (i + target) % active_funcs, size, size);
    end
    if (txn == null) begin
      @(posedge clk);
      continue;
    end
    txn.axi_id = AXI_ID_W'(i % 15);
    ref_model.req_hdr[DEV].delete(txn.addr);
    issue(txn);
  end
endtask

// Cycles in which the device's s_axi accepted no AR, and how many had ARREADY low
longint ar_idle[$];
int ar_refused = 0;
bit ar_watching = 0;

task automatic watch_ar();
  while (ar_watching) begin
    @(posedge clk);
    if (!(s_axi_dev.arvalid === 1'b1 && s_axi_dev.arready === 1'b1))
      ar_idle.push_back(longint'(cycle));
    if (s_axi_dev.arvalid === 1'b1 && s_axi_dev.arready !== 1'b1) ar_refused++;
  end
endtask

function automatic int idle_between(longint from, longint to);
  int count;
  count = 0;
  foreach (ar_idle[i]) if (ar_idle[i] > from && ar_idle[i] <= to) count++;
  return count;
endfunction

// Device reads accepted in (from, to]
function automatic int reads_accepted(longint from, longint to);
  int count;
  count = 0;
  foreach (ref_model.all_txns[i]) begin
    fdl_tb_txn txn;
    txn = ref_model.all_txns[i];
    if (txn.side == DEV && !txn.is_write && txn.addr_done && txn.t_addr > from && txn.t_addr <= to)
      count++;
  end
  return count;
endfunction

// The outstanding device read whose request just went out with tag
function automatic fdl_tb_txn read_with_tag(int tag, fdl_tb_txn skip);
  for (int i = ref_model.all_txns.size() - 1; i >= 0; i--) begin
    fdl_tb_txn txn;
    txn = ref_model.all_txns[i];
    if (txn == skip || txn.side != DEV || txn.is_write || txn.resp_done) continue;
    if (ref_model.req_hdr[DEV].exists(
            txn.addr
        ) && int'(ref_model.req_hdr[DEV][txn.addr].tag) == tag)
      return txn;
  end
  return null;
endfunction

// A read of func whose data the host memory holds until the test releases its page.
// The read's old request header is forgotten, so its own shows when it is sent.
function automatic fdl_tb_txn held_read(int func, logic [AXI_ID_W-1:0] axi_id, bit must_fail);
  fdl_tb_txn txn;
  longint unsigned page;
  txn = make_txn(DEV, 0, func, 0, 0, 0, 256, 256);
  if (txn == null) return null;
  page = txn.addr & ~64'hFFF;
  u_host_mem.held_reads.push_back('{page, page + 4096, AXI_RESP_OKAY});
  if (must_fail) begin
    ref_model.pages[page>>12].retired = 1;
    txn.expect_slverr = 1;
  end
  txn.axi_id = axi_id;
  ref_model.req_hdr[DEV].delete(txn.addr);
  return txn;
endfunction

function automatic bit read_sent(fdl_tb_txn txn);
  return ref_model.req_hdr[DEV].exists(txn.addr);
endfunction

// Bring-up with a 4 MB host PF BAR, so that the host has pages for some 500 open reads
task automatic bring_up_wide_host(int funcs);
  localparam int PF_LOG2 = 22;
  active_funcs = funcs;
  reset_all();
  wait_link_up(5000);
  apb_write(HOST, REG_BAR_SIZE, 32'h0000_1000 | 32'(PF_LOG2));
  ref_model.cfg[HOST].pf_bar_log2 = PF_LOG2;
  configure(DEV, funcs);
  configure(HOST, funcs);
endtask

// Lost reads of func whose pages are taken before a stream holds them all
task automatic build_lost(int func, int count, ref fdl_tb_txn built[$]);
  for (int k = 0; k < count; k++) begin
    built.push_back(held_read(func, AXI_ID_W'(15), 1));
    if (built[$] == null) fail_now("no free host page for a lost read");
    built[$].budget = 1;
  end
endtask

// Reads of VF 3 lose their completions at code 0 while the other functions stream
// reads. First, the others' bytes are measured against an equal window without the
// lost completions. Then the reuse bound of the "Tags" section is checked. A timed-out
// tag is free once its SLVERR beats are taken, and the tracker offers every free tag
// at least once in every 1,024 cycles to reads that take tags in acceptance order, one
// a cycle. So while a read is accepted in every cycle, at most 1,024 reads are accepted
// after the last SLVERR beat, up to and including the one that takes the tag. The
// block takes fewer than one one-beat read a cycle for long, so the outstanding limit
// is raised from just before a round of lost reads can time out until their tags are
// taken again, and the test fails when a read was not accepted in some cycle of that.
task automatic test_tag_reuse_timeout();
  localparam int VF = 3;
  localparam int ROUNDS = 2;
  localparam int READS_PER_ROUND = 4;
  localparam int WINDOW = 4000;
  localparam int TIMEOUT = 1024;
  localparam int OFFER_PERIOD = 1024;
  localparam int LOW_OUTSTANDING = 48;
  localparam int BURST_OUTSTANDING = 500;
  fdl_tb_txn built[$];
  fdl_tb_txn lost[$];
  fdl_tb_txn reuse[$];
  int tag[$];
  int uses[$];
  longint reused_at[$];
  longint base_from;
  longint lost_from;
  longint deadline;
  int worst;
  real lowest;
  int lowest_func;
  bit pending;

  bring_up_wide_host(8);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  set_backpressure(0, 1);
  max_outstanding[DEV] = 64;
  build_lost(VF, READS_PER_ROUND, built);
  fork
    stream_reads(VF, 256);
  join_none

  // Window without lost completions, then one with them
  wait_cycles(1000);
  base_from = longint'(cycle);
  wait_cycles(WINDOW);
  lost_from = longint'(cycle);
  while (built.size() > 0) begin
    lost.push_back(built.pop_front());
    issue(lost[$]);
  end
  wait_cycles(WINDOW);
  lowest = 2.0;
  lowest_func = -1;
  for (int f = 0; f < active_funcs; f++) begin
    longint earlier;
    longint during;
    real ratio;
    if (f == VF) continue;
    earlier = func_bytes(f, base_from, base_from + longint'(WINDOW));
    during  = func_bytes(f, lost_from, lost_from + longint'(WINDOW));
    ratio   = (earlier > 0) ? real'(during) / real'(earlier) : 0.0;
    $display("function %0d read %0d bytes before and %0d with lost completions (%0.1f%%)", f,
             earlier, during, 100.0 * ratio);
    tb_check(during > 0, $sformatf(
             "function %0d finished no read while VF %0d lost its completions", f, VF));
    if (ratio < lowest) begin
      lowest = ratio;
      lowest_func = f;
    end
  end
  $display("MEASURED tag_reuse_timeout: lowest other function %0d at %0.1f%% of its bytes",
           lowest_func, 100.0 * lowest);
  foreach (lost[i]) begin
    tb_check(lost[i].resp_done && lost[i].slverr_beats == lost[i].beats, {
             "lost read did not fail on every beat: ", lost[i].describe()});
  end
  gen_stop[DEV] = 1;
  foreach (lost[i]) u_host_mem.release_reads(lost[i].addr);
  drain(40000);
  lost.delete();

  // One-beat reads at a low outstanding limit, raised around each round of lost reads
  gen_stop[DEV] = 0;
  max_outstanding[DEV] = LOW_OUTSTANDING;
  build_lost(VF, ROUNDS * READS_PER_ROUND, built);
  fork
    stream_reads(VF, 64);
  join_none
  wait_cycles(1000);
  ar_watching = 1;
  fork
    watch_ar();
  join_none
  for (int round = 0; round < ROUNDS; round++) begin
    int first;
    first = lost.size();
    for (int k = 0; k < READS_PER_ROUND; k++) begin
      lost.push_back(built.pop_front());
      reuse.push_back(null);
      tag.push_back(-1);
      uses.push_back(0);
      reused_at.push_back(-1);
      issue(lost[$]);
    end
    while (!lost[$].addr_done) @(posedge clk);
    deadline = lost[first].t_addr + longint'(4 * TIMEOUT) + longint'(OFFER_PERIOD);
    do begin
      @(posedge clk);
      if (longint'(cycle) >= lost[first].t_addr + longint'(TIMEOUT) - 64)
        max_outstanding[DEV] = BURST_OUTSTANDING;
      pending = 0;
      for (int i = first; i < lost.size(); i++) begin
        if (tag[i] < 0 && read_sent(lost[i])) begin
          tag[i]  = int'(ref_model.req_hdr[DEV][lost[i].addr].tag);
          uses[i] = link_mon[DEV].tag_uses[tag[i]];
        end
        if (tag[i] >= 0 && reused_at[i] < 0 && link_mon[DEV].tag_uses[tag[i]] > uses[i]) begin
          reused_at[i] = longint'(cycle);
          reuse[i] = read_with_tag(tag[i], lost[i]);
        end
        if (reused_at[i] < 0) pending = 1;
      end
    end while (pending && longint'(cycle) < deadline);
    max_outstanding[DEV] = LOW_OUTSTANDING;
    while (mgr_inflight(DEV) > LOW_OUTSTANDING) @(posedge clk);
    wait_cycles(500);
  end
  ar_watching = 0;

  // Timeout and reuse of every lost tag
  worst = 0;
  foreach (lost[i]) begin
    int accepted;
    int idle;
    tb_check(tag[i] >= 0, {"lost read never sent: ", lost[i].describe()});
    tb_check(lost[i].resp_done && lost[i].slverr_beats == lost[i].beats, {
             "lost read did not fail on every beat: ", lost[i].describe()});
    if (tag[i] < 0 || !lost[i].resp_done) continue;
    tb_check(lost[i].t_resp - lost[i].t_addr >= longint'(TIMEOUT), $sformatf(
             "tag %0d timed out %0d cycles after its read was accepted, before the timeout of %0d",
             tag[i],
             lost[i].t_resp - lost[i].t_addr,
             TIMEOUT
             ));
    if (reused_at[i] < 0) begin
      tb_error($sformatf(
               "tag %0d, free from cycle %0d, was not given to a new read by %0d",
               tag[i],
               lost[i].t_resp,
               cycle
               ));
      continue;
    end
    tb_check(reused_at[i] - lost[i].t_addr >= longint'(TIMEOUT), $sformatf(
             "tag %0d given to a new read %0d cycles after the lost read was accepted",
             tag[i],
             reused_at[i] - lost[i].t_addr
             ));
    if (reuse[i] == null) begin
      tb_error($sformatf("no outstanding read found for the new request with tag %0d", tag[i]));
      continue;
    end
    accepted = reads_accepted(lost[i].t_resp, reuse[i].t_addr);
    idle = idle_between(lost[i].t_resp, reuse[i].t_addr);
    $display("tag %0d: accepted %0d, timed out %0d, taken by a read accepted %0d, %0d reads later",
             tag[i], lost[i].t_addr, lost[i].t_resp, reuse[i].t_addr, accepted);
    if (accepted > worst) worst = accepted;
    tb_check(idle == 0, $sformatf(
             "%0d cycles without an accepted read while tag %0d was free, so no bound applies",
             idle,
             tag[i]
             ));
    tb_check(accepted <= OFFER_PERIOD, $sformatf(
             "tag %0d was taken by the %0dth read accepted after it was free, bound %0d",
             tag[i],
             accepted,
             OFFER_PERIOD
             ));
  end
  $display("%0d cycles without an accepted read, %0d of them with ARREADY low", ar_idle.size(),
           ar_refused);
  $display("MEASURED tag_reuse_timeout: a free tag taken within %0d accepted reads (bound %0d)",
           worst, OFFER_PERIOD);

  // The held completions come back late and are dropped
  gen_stop[DEV] = 1;
  foreach (lost[i]) u_host_mem.release_reads(lost[i].addr);
  drain(40000);
endtask

// Error registers and the received TLP and malformed counters after a late completion
// of a VF's read. The register map leaves open whether an unexpected completion is
// logged on its requester function or without one, so the model follows the design.
task automatic expect_late_logged(int func, tlp_hdr_t late);
  logic [31:0] global_status;
  apb_read(DEV, REG_GLOBAL_ERR, global_status);
  ref_model.err[DEV].log_event(global_status[5'(ERR_UNEXPECTED_CPL)] ? -1 : func,
                               ERR_UNEXPECTED_CPL, late, 1);
  $display("late completion logged %s",
           global_status[5'(ERR_UNEXPECTED_CPL)] ? "without a function" : "on its requester");
  err_check(DEV);
endtask

// Waits for the late completion of tag to leave the host, and returns its header
task automatic late_cpl_sent(int tag, int gen, output tlp_hdr_t late);
  int waited;
  waited = 0;
  while (!ref_model.last_cpl[HOST].exists(
      tag
  ) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  if (!ref_model.last_cpl[HOST].exists(tag))
    fail_now($sformatf("no completion for tag %0d after its release", tag));
  late = ref_model.last_cpl[HOST][tag];
  tb_check(
      int'(late.gen) == gen, $sformatf(
      "completion for tag %0d carries generation %0d, the held read had %0d", tag, late.gen, gen));
  $display("cycle %0d: late completion for tag %0d generation %0d sent", cycle, tag, late.gen);
endtask

// Clears the status word of func and the global word, in the design and the model
task automatic status_clear(int func);
  apb_write(DEV, REG_FUNC_ERR + 16'(4 * func), 32'hFFFF_FFFE);
  apb_write(DEV, REG_GLOBAL_ERR, 32'hFFFF_FFFE);
  ref_model.err[DEV].clear_status(func, 32'hFFFF_FFFE);
  ref_model.err[DEV].global_status = '0;
  ref_model.err[DEV].global_maybe  = '0;
endtask

// Completions of timed-out reads released once soon after the timeout, while the tag
// is unused, and once after the tag went to a new read, whose data must arrive intact
task automatic test_late_cpl_released();
  localparam int VF = 2;
  fdl_tb_txn old_read;
  fdl_tb_txn new_read;
  fdl_tb_txn probes[$];
  tlp_hdr_t sent_hdr;
  tlp_hdr_t late;
  int tag;
  int gen;
  int uses;
  int host_tlps;
  logic [31:0] value;

  bring_up(4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  err_check(DEV);

  // Read held at the host until it times out
  old_read = held_read(VF, AXI_ID_W'(15), 1);
  issue(old_read);
  wait_for_memory_read(old_read);
  sent_hdr = ref_model.req_hdr[DEV][old_read.addr];
  tag = int'(sent_hdr.tag);
  gen = int'(sent_hdr.gen);
  uses = link_mon[DEV].tag_uses[tag];
  wait_response(old_read, 4000);
  tb_check(old_read.slverr_beats == old_read.beats, "the held read did not fail on every beat");

  // Release 400 cycles after the timeout, with the link otherwise quiet. Only the
  // first-error log is read before, and the status words with the late completion.
  ref_model.err[DEV].log_event(VF, ERR_CPL_TIMEOUT, '0, 0);
  apb_expect(DEV, REG_FIRST_INFO, ref_model.err[DEV].first_info(), 1'b0);
  first_clear(DEV);
  apb_write(DEV, REG_STAT_TLP_RX, 32'h0);
  apb_write(DEV, REG_STAT_MALFORMED, 32'h0);
  host_tlps = int'(link_mon[HOST].tlps);
  tb_check(longint'(cycle) < old_read.t_resp + 400,
           "the register accesses after the timeout ran past the release point");
  wait_cycles(int'(old_read.t_resp + 400 - longint'(cycle)));
  tb_check(link_mon[DEV].tag_uses[tag] == uses, $sformatf(
           "tag %0d was used again before the release", tag));
  ref_model.last_cpl[HOST].delete(tag);
  $display("cycle %0d: completion of tag %0d released, %0d cycles after the timeout", cycle, tag,
           longint'(cycle) - old_read.t_resp);
  u_host_mem.release_reads(old_read.addr);
  late_cpl_sent(tag, gen, late);
  wait_cycles(2 * u_phy.latency + 200);
  expect_late_logged(VF, late);
  apb_read(DEV, REG_STAT_TLP_RX, value);
  tb_check(
      int'(value) == int'(link_mon[HOST].tlps) - host_tlps, $sformatf(
      "received TLP counter %0d, the host sent %0d", value, int'(link_mon[HOST].tlps) - host_tlps));
  apb_expect(DEV, REG_STAT_MALFORMED, 32'h0, 1'b0);

  // A second read times out, then its tag goes to a new read of the VF. The reads
  // from here on run at the reset value's timeout, so that a new read can be held.
  status_clear(VF);
  first_clear(DEV);
  old_read = held_read(VF, AXI_ID_W'(15), 1);
  issue(old_read);
  wait_for_memory_read(old_read);
  sent_hdr = ref_model.req_hdr[DEV][old_read.addr];
  tag = int'(sent_hdr.tag);
  gen = int'(sent_hdr.gen);
  wait_response(old_read, 4000);
  tb_check(old_read.slverr_beats == old_read.beats, "the second held read did not fail");
  wait_cycles(50);
  ref_model.err[DEV].log_event(VF, ERR_CPL_TIMEOUT, '0, 0);
  err_check(DEV);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h6);
  cfg_wait(10000);
  first_clear(DEV);
  apb_write(DEV, REG_STAT_MALFORMED, 32'h0);

  // Every new read is held until its tag is known. One with another tag is let go at
  // once, before its request can reach the host memory. The first phase covers the
  // tracker's offer period of 1,024 cycles and the 512 cycles that moving the tag past
  // its reserved generation can take, with room for the requests in flight.
  // Probes must never wait for the outstanding budget, or the held ones would time out
  max_outstanding[DEV] = 512;
  new_read = null;
  for (int phase = 0; phase < 2 && new_read == null; phase++) begin
    if (phase == 1) begin
      $display("cycle %0d: tag %0d not reused yet, waiting for the reset value's timeout", cycle,
               tag);
      foreach (probes[p]) u_host_mem.release_reads(probes[p].addr);
      probes.delete();
      wait_cycles(int'(old_read.t_addr + (1 << 16) + 1024 - longint'(cycle)));
    end
    for (int i = 0; i < 3000 && new_read == null; i++) begin
      fdl_tb_txn probe;
      probe = held_read(VF, AXI_ID_W'(i % 15), 0);
      if (probe != null) begin
        issue(probe);
        probes.push_back(probe);
      end
      @(posedge clk);
      for (int p = probes.size() - 1; p >= 0; p--) begin
        if (!read_sent(probes[p])) continue;
        if (int'(ref_model.req_hdr[DEV][probes[p].addr].tag) == tag) new_read = probes[p];
        else u_host_mem.release_reads(probes[p].addr);
        probes.delete(p);
      end
    end
  end
  $display("MEASURED late_cpl_released: tag %0d %s %0d cycles after the timeout", tag,
           new_read != null ? "reused" : "still not reused", longint'(cycle) - old_read.t_resp);
  if (new_read == null) fail_now($sformatf("tag %0d was never given to a new read", tag));
  tb_check(int'(ref_model.req_hdr[DEV][new_read.addr].gen) != gen, $sformatf(
           "tag %0d reused with its old generation %0d", tag, gen));

  // The old completion reaches the device while the new read still waits
  ref_model.last_cpl[HOST].delete(tag);
  u_host_mem.release_reads(old_read.addr);
  late_cpl_sent(tag, gen, late);
  wait_cycles(2 * u_phy.latency + 200);
  tb_check(!new_read.resp_done, "the new read ended before its data was released");
  foreach (probes[p]) u_host_mem.release_reads(probes[p].addr);
  u_host_mem.release_reads(new_read.addr);
  wait_response(new_read, 4000);
  tb_check(new_read.resp == AXI_RESP_OKAY && new_read.slverr_beats == 0, {
           "the read that took the old tag failed: ", new_read.describe()});
  expect_late_logged(VF, late);
  apb_expect(DEV, REG_STAT_MALFORMED, 32'h0, 1'b0);

  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask

// Number of 256-byte pieces of a read
function automatic int read_pieces(fdl_tb_txn txn);
  return int'(((txn.addr + longint'(txn.nbytes) - 1) >> 8) - (txn.addr >> 8)) + 1;
endfunction

// Number of memory writes of a write cut at 512-byte boundaries
function automatic int write_pieces(fdl_tb_txn txn);
  return int'(((txn.addr + longint'(txn.nbytes) - 1) >> 9) - (txn.addr >> 9)) + 1;
endfunction

function automatic tlp_hdr_t xlat_request_of(fdl_tb_txn txn);
  foreach (ats_host.open_reqs[i]) begin
    if (ats_host.open_reqs[i].func == txn.func &&
        ats_host.open_reqs[i].page == (txn.axi_addr & ~64'hFFF))
      return ats_host.open_reqs[i].hdr;
  end
  tb_error({"no translation request open for ", txn.describe()});
  return '0;
endfunction

// One round of the enable rule for reads or writes of func. A request that misses
// (answer held) is followed by one of the same function that hits, which a write
// must wait for, and the enable bit is cleared before the answer comes back.
task automatic enable_round(int func, bit is_write);
  fdl_tb_txn warm;
  fdl_tb_txn miss;
  fdl_tb_txn hit;
  fdl_tb_txn after_read;
  fdl_tb_txn after_write;
  tlp_hdr_t xlat_hdr;
  int hit_requests;
  string kind;
  kind = is_write ? "write" : "read";

  // The hit's page is cached by an earlier write
  cfg_write(DEV, func, fdl_tb_cfg_model::REG_ATS_CTL, 32'd1);
  cfg_wait(10000);
  warm = xlat_txn(1, func, 256, 12);
  if (warm == null) fail_now("no free host page");
  place(warm, 0, 256);
  issue(warm);
  drain(20000);

  miss = xlat_txn(is_write, func, 512, 12);
  if (miss == null) fail_now("no free host page");
  place(miss, 0, 512);
  miss.axi_id = AXI_ID_W'(5);
  miss.expect_slverr = 1;
  ref_model.pages[miss.addr>>12].retired = 1;
  hit = is_write ? page_txn(warm, 1, 1024, 1536) : page_txn(warm, 0, 1152, 1024);
  hit.axi_id = AXI_ID_W'(5);
  ats_host.hold_page[page_key(miss)] = 1;
  hit_requests = page_requests(hit);
  issue(miss);
  issue(hit);
  wait_requests(miss, 1, 4000);
  wait_cycles(300);
  tb_check(page_requests(hit) == hit_requests, $sformatf(
           "the %s on a cached page asked for its translation again", kind));
  // A strict write waits for the earlier write of its function and VC, while a
  // read waits for nothing but its own translation
  if (is_write)
    tb_check(hit.tlps_on_wire == 0 && !hit.resp_done, $sformatf(
             "the %s that hits went out before the miss ahead of it", kind));
  xlat_hdr = xlat_request_of(miss);

  // Bit cleared while the miss waits, then requests accepted after the clear
  first_clear(DEV);
  cfg_write(DEV, func, fdl_tb_cfg_model::REG_ATS_CTL, 32'd0);
  cfg_wait(10000);
  after_read  = make_txn(DEV, 0, func, 0, 0, 0, 1024, 4);
  after_write = make_txn(DEV, 1, func, 0, 0, 0, 1024, 4);
  if (after_read == null || after_write == null) fail_now("no free host page");
  after_read.axi_id  = AXI_ID_W'(6);
  after_write.axi_id = AXI_ID_W'(6);
  issue(after_read);
  issue(after_write);
  wait_cycles(200);
  $display("cycle %0d: translation answer for the %s miss of function %0d released", cycle, kind,
           func);
  ats_host.hold_page.delete(page_key(miss));
  wait_response(miss, 8000);
  wait_response(hit, 8000);
  wait_response(after_read, 8000);
  wait_response(after_write, 8000);
  drain(20000);

  // Translation kept for every piece of the hit, none for the requests after the clear
  tb_check(is_write ? miss.resp == AXI_RESP_SLVERR : miss.slverr_beats == miss.beats, {
           "the request waiting at the clear did not fail: ", miss.describe()});
  tb_check(miss.tlps_on_wire == 0, {"the request waiting at the clear was sent: ", miss.describe()
           });
  tb_check(hit.resp == AXI_RESP_OKAY && hit.slverr_beats == 0 && hit.translated, {
           "the request translated before the clear failed: ", hit.describe()});
  tb_check(hit.tlps_on_wire == (is_write ? write_pieces(hit) : read_pieces(hit)), $sformatf(
           "%0d of %0d pieces of the translated %s sent",
           hit.tlps_on_wire,
           is_write ? write_pieces(
               hit
           ) : read_pieces(
               hit
           ),
           kind
           ));
  tb_check(!after_read.translated && after_read.tlps_on_wire == read_pieces(after_read), {
           "read after the clear: ", after_read.describe()});
  tb_check(!after_write.translated && after_write.tlps_on_wire == write_pieces(after_write), {
           "write after the clear: ", after_write.describe()});
  $display("%s round: miss %s, hit %0d pieces translated, after the clear %0d and %0d untranslated",
           kind, miss.resp == AXI_RESP_SLVERR || miss.slverr_beats > 0 ? "SLVERR" : "OKAY",
           hit.tlps_on_wire, after_read.tlps_on_wire, after_write.tlps_on_wire);

  // One translation fault with the header of a translation request, and no second later.
  // A lookup ended by the clear may have no request of its own, so the logged header
  // carries tag, generation and byte enables 0.
  xlat_hdr.tag = '0;
  xlat_hdr.gen = '0;
  xlat_hdr.first_be = '0;
  xlat_hdr.last_be = '0;
  ref_model.err[DEV].log_event(func, ERR_TRANS_FAULT, xlat_hdr, 1);
  err_check(DEV);
  err_check(HOST);
  status_clear(func);
  first_clear(DEV);
  apb_write(DEV, REG_IRQ_STAT, 32'h7);
  ref_model.err[DEV].clear_irq(3'h7);
  wait_cycles(500);
  err_check(DEV);
endtask

// The DMA bridge decides translation at acceptance and keeps that decision
task automatic test_ats_enable_bridge();
  localparam int F = 1;
  ats_bring_up(4, 2);
  enable_round(F, 0);
  enable_round(F, 1);

  // Traffic of every function goes on
  traffic(DEV, 100, 4, 2048, 1);
  drain(40000);
  ats_finish(20000);
endtask
