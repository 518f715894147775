// Isolation of functions under held credits, silent translations and resets

// Every request of a function that the stress does not touch must get its response within
// this many cycles of being handed to its AXI manager. It is the completion timeout at
// code 0, the shortest a function can set, and several times an idle round trip.
localparam int ISO_BOUND = 1024;
localparam int ISO_RESET_CODE = 0;
localparam int ISO_RESET_BOUND = (1 << (10 + ISO_RESET_CODE)) + 512;

// A shared pool with fewer lines than three picks of each lane (three of the largest
// posted TLPs and three one-line non-posted ones) lends nothing
localparam int ISO_SHARED_USABLE = 3 * MAX_TLP_LINES + 3;

// Counters of the posted VC0 class and of the shared pool
localparam int ISO_HELD_SELS[4] = '{0, 1, 8, 9};

typedef struct {
  int side;
  bit is_write;
  int func;
  int tc_low;
  int tc_high;
  int size_low;
  int size_high;
  int align;
  int limit;
  int gap;
  int id_base;
  bit until_landed;
  bit silent;
  bit running;
} iso_stream_t;

iso_stream_t iso_streams[$];
fdl_tb_txn iso_open[int][$];
longint iso_next[int];
int iso_count[int];
fdl_tb_txn iso_txns[$];
longint iso_issued[int unsigned];

function automatic int iso_add(int side, bit is_write, int func, int tc_low, int tc_high,
                               int size_low, int size_high, int align, int limit, int gap,
                               int id_base);
  iso_stream_t stream;
  stream.side = side;
  stream.is_write = is_write;
  stream.func = func;
  stream.tc_low = tc_low;
  stream.tc_high = tc_high;
  stream.size_low = size_low;
  stream.size_high = size_high;
  stream.align = align;
  stream.limit = limit;
  stream.gap = gap;
  stream.id_base = id_base;
  stream.until_landed = 0;
  stream.silent = 0;
  stream.running = 1;
  iso_streams.push_back(stream);
  iso_open[iso_streams.size()-1] = {};
  iso_next[iso_streams.size()-1] = 0;
  iso_count[iso_streams.size()-1] = 0;
  return iso_streams.size() - 1;
endfunction

// Host streams name the dev function they target
function automatic void iso_stop_func(int func, int side);
  foreach (iso_streams[k]) begin
    if (iso_streams[k].func == func && iso_streams[k].side == side) iso_streams[k].running = 0;
  end
endfunction

// A flood that counts its writes until they land keeps its backlog in the transmit
// queues bounded, while one that counts to B fills them
function automatic bit iso_finished(fdl_tb_txn txn, bit until_landed);
  if (!txn.resp_done) return 0;
  if (!until_landed || !txn.is_write) return 1;
  return txn.landed || txn.resp != AXI_RESP_OKAY || txn.landing_optional;
endfunction

// A request through a 4 KB mapping of func whose translation the host never answers
function automatic fdl_tb_txn iso_silent_txn(int func, bit is_write, int size);
  fdl_tb_txn txn;
  fdl_tb_xlat_map entry;
  longint page;
  longint unsigned key;
  page = ref_model.alloc_page(HOST, 0, traffic_rng[DEV]);
  if (page < 0) return null;
  ref_model.retire_page(longint'(page));
  key = fdl_tb_ats_host::key(func, 12, longint'(page) << 12);
  if (!ats_host.reverse.exists(key)) return null;
  entry = ats_host.reverse[key];
  entry.answer = XLAT_NO_ANSWER;
  txn = new(DEV, is_write);
  txn.func = func;
  txn.tc = 0;
  if (is_write) begin
    txn.set_write_range(entry.translated, size);
    txn.wdata = new[size];
    foreach (txn.wdata[i]) txn.wdata[i] = 8'(traffic_rng[DEV].next32());
  end else begin
    txn.set_read_range(entry.translated, size);
  end
  txn.axi_addr = entry.untranslated;
  txn.expect_miss = 1;
  return txn;
endfunction

// The streams of one side take their turns in a fixed order each cycle, so the pages and
// random values they draw do not depend on the order in which processes wake
task automatic iso_generate(int side);
  while (!gen_stop[side]) begin
    foreach (iso_streams[k]) begin
      fdl_tb_txn txn;
      int dma_func;
      int target;
      if (iso_streams[k].side != side || !iso_streams[k].running) continue;
      for (int i = iso_open[k].size() - 1; i >= 0; i--) begin
        if (iso_finished(iso_open[k][i], iso_streams[k].until_landed)) iso_open[k].delete(i);
      end
      if (iso_open[k].size() >= iso_streams[k].limit || longint'(cycle) < iso_next[k]) continue;

      dma_func = (side == DEV) ? iso_streams[k].func : 0;
      target = (side == DEV) ? 0 : iso_streams[k].func;
      if (iso_streams[k].silent) begin
        txn = iso_silent_txn(iso_streams[k].func, iso_streams[k].is_write,
                             traffic_rng[side].range(iso_streams[k].size_low,
                                                     iso_streams[k].size_high));
      end else begin
        txn = make_txn(side, iso_streams[k].is_write, dma_func,
                       traffic_rng[side].range(iso_streams[k].tc_low, iso_streams[k].tc_high), 0,
                       target, traffic_rng[side].range(iso_streams[k].size_low,
                                                       iso_streams[k].size_high),
                       iso_streams[k].align);
      end
      if (txn == null) continue;

      txn.axi_id = AXI_ID_W'(iso_streams[k].id_base + iso_count[k] % 8);
      iso_count[k]++;
      iso_issued[txn.uid] = longint'(cycle);
      iso_txns.push_back(txn);
      iso_open[k].push_back(txn);
      ref_model.register(txn);
      if (side == DEV) u_dev_dma.push(txn);
      else u_host_mmio.push(txn);
      iso_next[k] = longint'(cycle) + longint'(traffic_rng[side].range(1, iso_streams[k].gap));
    end
    @(posedge clk);
  end
endtask

// Reads, VC1 writes and host requests to func, each stream on AXI IDs of its own. A write
// gets its B once it is queued, so the writes count as open until they land, which keeps
// them within what the dedicated posted VC1 credits carry. With the shared pool gone they
// get nothing else, and the function's later reads on VC1 would wait behind its queued
// writes. The host's reads use VC0, so their completions never wait behind the function's
// own writes.
function automatic void iso_protected_streams(int func, int id_base);
  int writes;
  writes = iso_add(DEV, 1, func, 4, 7, 4, 64, 64, 2, 12, id_base);
  iso_streams[writes].until_landed = 1;
  void'(iso_add(DEV, 0, func, 0, 7, 64, 512, 4, 4, 12, id_base + 8));
  void'(iso_add(HOST, 0, func, 0, 3, 4, 256, 4, 3, 12, id_base));
  void'(iso_add(HOST, 1, func, 0, 7, 4, 256, 4, 2, 12, id_base + 8));
endfunction

function automatic bit iso_in(int func, int funcs[$]);
  foreach (funcs[i]) if (funcs[i] == func) return 1;
  return 0;
endfunction

function automatic string iso_kind(fdl_tb_txn txn);
  if (txn.side == DEV) return txn.is_write ? "DMA write" : "DMA read";
  return txn.is_write ? "host write" : "host read";
endfunction

// Every request of funcs issued in [from, to) must end OKAY within ISO_BOUND cycles
function automatic void iso_check_latency(string name, int funcs[$], longint from, longint to);
  int checked;
  int late;
  int failed;
  int late_by_kind[string];
  string kinds;
  longint worst;
  fdl_tb_txn worst_txn;
  checked = 0;
  late = 0;
  failed = 0;
  worst = 0;
  worst_txn = null;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    longint issued;
    longint latency;
    txn = iso_txns[i];
    if (!iso_in(txn.side == DEV ? txn.func : txn.target_func, funcs)) continue;
    issued = iso_issued[txn.uid];
    if (issued < from || issued >= to) continue;
    checked++;
    latency = txn.resp_done ? txn.t_resp - issued : longint'(cycle) - issued;
    if (latency > worst) begin
      worst = latency;
      worst_txn = txn;
    end
    if (latency > longint'(ISO_BOUND)) begin
      late++;
      if (late <= 4) begin
        $display("  late: %s issued %0d, accepted %0d, first R %0d, response %0d", txn.describe(),
                 issued, txn.t_addr, txn.t_first_r, txn.resp_done ? txn.t_resp : -1);
      end
      late_by_kind[iso_kind(txn)] = late_by_kind.exists(iso_kind(txn)) ?
          late_by_kind[iso_kind(txn)] + 1 : 1;
    end
    if (txn.resp_done && (txn.resp != AXI_RESP_OKAY || txn.slverr_beats != 0)) failed++;
  end
  kinds = "";
  foreach (late_by_kind[kind]) kinds = {kinds, $sformatf(" %0d %ss", late_by_kind[kind], kind)};
  $display("MEASURED %s: %0d requests of functions %p, worst %0d cycles from issue to response (bound %0d), %0d late%s, %0d failed",
           name, checked, funcs, worst, ISO_BOUND, late, kinds, failed);
  if (worst_txn != null) $display("  slowest: %s (issued at %0d)", worst_txn.describe(),
                                  iso_issued[worst_txn.uid]);
  tb_check(checked > 0, {name, ": no request of the watched functions was issued"});
  tb_check(late == 0, $sformatf(
           "%s: %0d of %0d requests took more than %0d cycles, the worst %0d: %s", name, late,
           checked, ISO_BOUND, worst, worst_txn == null ? "" : worst_txn.describe()));
  tb_check(failed == 0, $sformatf("%s: %0d requests of the watched functions failed", name,
                                  failed));
endfunction

// Requests of func issued in [from, to), and how many of them got a response and landed
// in the window
function automatic string iso_progress(int func, longint from, longint to);
  int issued;
  int answered;
  int landed;
  issued = 0;
  answered = 0;
  landed = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != DEV || txn.func != func) continue;
    if (iso_issued[txn.uid] >= from && iso_issued[txn.uid] < to) issued++;
    if (txn.resp_done && txn.t_resp >= from && txn.t_resp < to) answered++;
    if (txn.landed && txn.t_landed >= from && txn.t_landed < to) landed++;
  end
  return $sformatf("function %0d issued %0d requests, got %0d responses and landed %0d writes",
                   func, issued, answered, landed);
endfunction

// Writes of func taken on s_axi: answered but not landed, which sit in the transmit queues
// or on their way, and not yet answered
function automatic string iso_backlog(int func);
  int queued;
  int waiting;
  queued = 0;
  waiting = 0;
  foreach (iso_txns[i]) begin
    if (iso_txns[i].side != DEV || iso_txns[i].func != func || !iso_txns[i].is_write) continue;
    if (iso_txns[i].resp_done && iso_txns[i].resp == AXI_RESP_OKAY && !iso_txns[i].landed)
      queued++;
    if (iso_txns[i].addr_done && !iso_txns[i].resp_done) waiting++;
  end
  return $sformatf("function %0d has %0d writes answered and not landed and %0d taken and not answered",
                   func, queued, waiting);
endfunction

// Holds or releases the posted VC0 and shared updates that the host sends the dev
function automatic void iso_hold(bit on);
  foreach (ISO_HELD_SELS[i]) u_phy.credit_hold[HOST][ISO_HELD_SELS[i]] = on;
endfunction

// Polls FUNC_RESET0 until every function of funcs has been seen in reset and then out of
// it, or until limit cycles after start. A finish entry starts at -2, is -1 once the
// function is seen in reset, and is then the end of the read that saw the bit clear, less
// the read time. A function not seen in reset for 1,000 cycles of polling had a reset
// shorter than two reads, which the caller confirms through configuration space, and
// its finish is taken as start.
task automatic iso_reset_poll(int funcs[$], longint start, int read_time, int limit,
                              ref longint finish[$]);
  logic [31:0] value;
  bit open;
  longint begun;
  begun = longint'(cycle);
  do begin
    apb_read(DEV, REG_FUNC_RESET0, value);
    open = 0;
    foreach (funcs[i]) begin
      if (finish[i] >= 0) continue;
      if (value[funcs[i]]) begin
        finish[i] = -1;
      end else if (finish[i] == -1) begin
        finish[i] = longint'(cycle) - longint'(read_time);
      end else if (longint'(cycle) - begun > 1000) begin
        $display("cycle %0d: function %0d never seen in reset, so its reset was shorter than two APB reads",
                 cycle, funcs[i]);
        finish[i] = start;
      end
      if (finish[i] < 0) open = 1;
    end
  end while (open && longint'(cycle) < start + longint'(limit));
endtask

function automatic void iso_check_reset(string name, int func, longint start, longint finish);
  if (finish >= 0) begin
    $display("MEASURED %s: reset of function %0d took %0d cycles (bound %0d)", name, func,
             finish - start, ISO_RESET_BOUND);
  end else begin
    $display("MEASURED %s: function %0d still in reset %0d cycles after it began (bound %0d)",
             name, func, longint'(cycle) - start, ISO_RESET_BOUND);
  end
  tb_check(finish >= 0 && finish - start <= longint'(ISO_RESET_BOUND), $sformatf(
           "%s: reset of function %0d took %0s cycles, bound %0d", name, func,
           finish >= 0 ? $sformatf("%0d", finish - start) :
                         $sformatf("more than %0d", longint'(cycle) - start), ISO_RESET_BOUND));
endfunction

// VF 1 floods strict writes of 64 to 128 bytes on VC0 while the host's posted VC0 and shared
// updates are held for 12,000 cycles, so its writes fill the transmit queues. The PF and VF 2 run
// reads, VC1 writes and host requests (whose completions the dev sends) throughout, and VF
// 3 is reset 3,000 cycles into the hold. Completions are never held by credits and VF 1's
// writes are not ordered against the others, so every request of the PF and VF 2 must end
// within ISO_BOUND and the reset within its bound.
task automatic test_iso_posted_hold();
  localparam int FLOOD = 1;
  localparam int RESET_VF = 3;
  localparam int HOLD_CYCLES = 12000;
  int protected_funcs[$];
  int reset_funcs[$];
  longint finish[$];
  longint hold_start;
  longint hold_end;
  longint start;
  int read_time;
  protected_funcs = '{0, 2};
  reset_funcs = '{RESET_VF};
  bring_up_wide_host(8);
  set_backpressure(0, 2);
  max_outstanding[DEV]  = 256;
  max_outstanding[HOST] = 256;
  cfg_write(DEV, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(ISO_RESET_CODE));
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  // The flood stays within its function's bridge limits, so AW never waits on it
  void'(iso_add(DEV, 1, FLOOD, 0, 0, 64, 128, 64, 48, 1, 8));
  iso_protected_streams(0, 16);
  iso_protected_streams(2, 32);
  void'(iso_add(DEV, 0, RESET_VF, 0, 7, 64, 256, 4, 2, 24, 48));
  void'(iso_add(HOST, 0, RESET_VF, 0, 7, 4, 128, 4, 2, 24, 48));

  fork
    iso_generate(DEV);
    iso_generate(HOST);
    begin
      wait_cycles(3000);
      hold_start = longint'(cycle);
      iso_hold(1);

      // The reset VF's own reads stop here, because at code 0 a read that the full queues
      // hold would time out before the reset
      iso_stop_func(RESET_VF, DEV);
      wait_cycles(3000);
      $display("MEASURED iso_posted_hold: after 3000 cycles of hold the dev has %0d posted VC0 lines and %0d shared lines left, %0d updates held",
               link_mon[DEV].available(int'(CU_P_DATA_VC0)),
               link_mon[DEV].available(int'(CU_SH_DATA)), u_phy.held_updates[HOST]);
      $display("MEASURED iso_posted_hold: %s", iso_backlog(FLOOD));
      tb_check(!link_mon[DEV].dedicated_fits(0, MAX_TLP_LINES) &&
                   link_mon[DEV].available(int'(CU_SH_DATA)) < ISO_SHARED_USABLE,
               "the flood did not use up posted VC0 and shared credits");

      // Requests that are already past the bound are reported before the reset, whose
      // own assertion can end the run
      iso_check_latency("iso_posted_hold first 3000 cycles of the hold", protected_funcs,
                        hold_start, longint'(cycle) - longint'(ISO_BOUND));
      iso_stop_func(RESET_VF, HOST);
      finish.push_back(-2);
      func_reset_start(DEV, RESET_VF, 4'(ISO_RESET_CODE), start);
      iso_reset_poll(reset_funcs, start, read_time, 4 * ISO_RESET_BOUND, finish);
      iso_check_reset("iso_posted_hold", RESET_VF, start, finish[0]);
      wait_cycles(int'(hold_start + longint'(HOLD_CYCLES) - longint'(cycle)));

      hold_end = longint'(cycle);
      iso_hold(0);
      iso_reset_poll(reset_funcs, start, read_time, 60000, finish);
      $display("MEASURED iso_posted_hold: during the hold %s",
               iso_progress(FLOOD, hold_start, hold_end));
      cfg_wait(20000);
      ref_model.cfg[DEV].reset_function(RESET_VF);
      ref_model.unsure[DEV][RESET_VF] = 0;
      cfg_read(DEV, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL);
      cfg_wait(20000);
      wait_cycles(2000);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);
  iso_check_latency("iso_posted_hold before the hold", protected_funcs, 0, hold_start);
  iso_check_latency("iso_posted_hold during the hold", protected_funcs, hold_start, hold_end);
  iso_check_latency("iso_posted_hold after the hold", protected_funcs, hold_end, longint'(cycle));

  // The reset VF serves requests again
  gen_stop[DEV]  = 0;
  gen_stop[HOST] = 0;
  cfg_write(DEV, RESET_VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(10000);
  host_to_funcs(20, 4);
  traffic(DEV, 40, 4, 1024, 1);
  drain(40000);
endtask

// VF 3 translates, and the host never answers any of its requests, so each of them ends at
// its completion timeout (code 2, 4,096 cycles) while it holds up to 16 translation
// slots. Functions 0, 1, 2, 4 and 5 translate through a host that answers at once, and 6
// and 7 do not translate. Their requests must end OKAY within ISO_BOUND, and every request
// of VF 3 must end with SLVERR and send nothing.
task automatic test_iso_silent_ats();
  localparam int SILENT = 3;
  localparam logic [3:0] SILENT_CODE = 4'd2;
  int other_funcs[$];
  longint silent_start;
  int silent_count;
  int silent_failed;
  longint silent_worst;
  int silent_requests;
  other_funcs = '{0, 1, 2, 4, 5, 6, 7};
  ats_bring_up(8, 6);
  set_backpressure(0, 2);
  max_outstanding[DEV]  = 256;
  max_outstanding[HOST] = 256;
  cfg_write(DEV, SILENT, fdl_tb_cfg_model::REG_DEVCTL, 32'(SILENT_CODE));
  cfg_wait(10000);

  foreach (other_funcs[i]) begin
    void'(iso_add(DEV, 1, other_funcs[i], 0, 7, 64, 512, 4, 2, 16, 8 * other_funcs[i]));
    void'(iso_add(DEV, 0, other_funcs[i], 0, 7, 64, 512, 4, 2, 16, 8 * other_funcs[i] + 64));
  end
  void'(iso_add(HOST, 0, 0, 0, 7, 4, 256, 4, 3, 16, 0));
  void'(iso_add(HOST, 1, 1, 0, 7, 4, 256, 4, 3, 16, 8));
  void'(iso_add(HOST, 0, 6, 0, 7, 4, 256, 4, 3, 16, 16));

  fork
    iso_generate(DEV);
    iso_generate(HOST);
    begin
      int silent_write;
      int silent_read;
      wait_cycles(3000);

      // 24 misses at a time, within the function's 16 write and 24 read lookup ids
      silent_start = longint'(cycle);
      silent_write = iso_add(DEV, 1, SILENT, 0, 0, 64, 512, 4, 12, 8, 8 * SILENT);
      silent_read = iso_add(DEV, 0, SILENT, 0, 0, 64, 512, 4, 12, 8, 8 * SILENT + 64);
      iso_streams[silent_write].silent = 1;
      iso_streams[silent_read].silent = 1;
      wait_cycles(14000);
      iso_streams[silent_write].running = 0;
      iso_streams[silent_read].running = 0;
      wait_cycles(2000);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);
  iso_check_latency("iso_silent_ats before the silent function", other_funcs, 0, silent_start);
  iso_check_latency("iso_silent_ats with the silent function", other_funcs, silent_start,
                    longint'(cycle));

  silent_count = 0;
  silent_failed = 0;
  silent_worst = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != DEV || txn.func != SILENT) continue;
    silent_count++;
    if (txn.resp_done && txn.resp == AXI_RESP_SLVERR && txn.tlps_on_wire == 0) silent_failed++;
    if (txn.resp_done && txn.t_resp - iso_issued[txn.uid] > silent_worst)
      silent_worst = txn.t_resp - iso_issued[txn.uid];
  end
  silent_requests = 0;
  foreach (ats_host.requests_per_page[key]) begin
    if (int'(key >> 58) == SILENT) silent_requests += ats_host.requests_per_page[key];
  end
  $display("MEASURED iso_silent_ats: %0d requests of function %0d, %0d ended SLVERR with nothing sent, the longest after %0d cycles, %0d translation requests of it reached the host",
           silent_count, SILENT, silent_failed, silent_worst, silent_requests);
  tb_check(silent_requests > FUNC_XLAT_REQUESTS, $sformatf(
           "the host saw only %0d translation requests of the silent function", silent_requests));
  tb_check(silent_failed == silent_count, $sformatf(
           "%0d of %0d requests of the silent function did not end SLVERR without a TLP",
           silent_count - silent_failed, silent_count));
  ats_finish(20000);
endtask

// VF 6 floods strict writes of 64 to 128 bytes on VC0 while the host's posted VC0 and shared
// updates are held, until it holds the whole shared pool. It keeps at most 64 writes open
// until they land, so once the pool is gone at most 64 of them (128 of the 512 payload
// lines) wait in the transmit queues. With the pool used up, VF 2 is reset and the VF count
// drops from 7 to 4, which resets VFs 5 to 7 and so VF 6 itself. The PF and VFs 1, 3 and 4
// run reads, VC1 writes and host requests throughout. Each reset must end within its bound,
// every request of the others within ISO_BOUND, and once the hold ends both pools must be
// advertised whole.
task automatic test_iso_shared_reset();
  localparam int HOG = 6;
  localparam int RESET_VF = 2;
  int protected_funcs[$];
  int reset_funcs[$];
  longint finish[$];
  longint start;
  longint count_start;
  longint hold_start;
  longint sent_before;
  int read_time;
  int hog;
  protected_funcs = '{0, 1, 3, 4};
  reset_funcs = '{RESET_VF, 5, 6, 7};
  bring_up_wide_host(8);
  set_backpressure(0, 2);
  max_outstanding[DEV]  = 256;
  max_outstanding[HOST] = 256;
  foreach (reset_funcs[i]) begin
    cfg_write(DEV, reset_funcs[i], fdl_tb_cfg_model::REG_DEVCTL, 32'(ISO_RESET_CODE));
  end
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  foreach (protected_funcs[i]) iso_protected_streams(protected_funcs[i], 16 * i + 16);
  void'(iso_add(DEV, 0, RESET_VF, 0, 7, 64, 256, 4, 2, 24, 80));
  void'(iso_add(DEV, 0, 5, 0, 7, 64, 256, 4, 2, 24, 88));
  void'(iso_add(HOST, 0, 7, 0, 7, 4, 128, 4, 2, 24, 88));

  fork
    iso_generate(DEV);
    iso_generate(HOST);
    begin
      wait_cycles(2000);
      hold_start = longint'(cycle);
      iso_hold(1);
      hog = iso_add(DEV, 1, HOG, 0, 0, 64, 128, 64, 64, 1, 8);
      iso_streams[hog].until_landed = 1;
      wait_cycles(3000);
      $display("MEASURED iso_shared_reset: the dev has %0d shared headers and %0d shared lines left, %0d posted VC0 lines, %0d updates held",
               link_mon[DEV].available(int'(CU_SH_HDR)),
               link_mon[DEV].available(int'(CU_SH_DATA)),
               link_mon[DEV].available(int'(CU_P_DATA_VC0)), u_phy.held_updates[HOST]);
      $display("MEASURED iso_shared_reset: %s", iso_backlog(HOG));
      tb_check(link_mon[DEV].shared_used &&
                   link_mon[DEV].available(int'(CU_SH_DATA)) < ISO_SHARED_USABLE,
               "the flood did not use up the shared pool");

      // A function reset and a VF count change a few hundred cycles apart
      iso_stop_func(RESET_VF, DEV);
      for (int f = 5; f < 8; f++) begin
        iso_stop_func(f, DEV);
        iso_stop_func(f, HOST);
      end
      foreach (reset_funcs[i]) finish.push_back(-2);
      func_reset_start(DEV, RESET_VF, 4'(ISO_RESET_CODE), start);
      wait_cycles(200);
      vf_settle(5, 7, 1);
      sent_before = link_mon[HOST].last_cfg_write;
      cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF, 32'd4);
      while (link_mon[HOST].last_cfg_write == sent_before) @(posedge clk);
      count_start = longint'(link_mon[HOST].last_cfg_write) + longint'(u_phy.latency);
      $display("cycle %0d: hold since %0d, reset of function %0d began at %0d, VF count change at %0d",
               cycle, hold_start, RESET_VF, start, count_start);
      iso_reset_poll(reset_funcs, start, read_time, 200 + 4 * ISO_RESET_BOUND, finish);
      iso_check_reset("iso_shared_reset", RESET_VF, start, finish[0]);
      for (int i = 1; i < reset_funcs.size(); i++) begin
        iso_check_reset("iso_shared_reset VF count", reset_funcs[i], count_start,
                        finish[i] == start ? count_start : finish[i]);
      end
      cfg_wait(20000);
      ref_model.cfg[DEV].reset_function(RESET_VF);
      ref_model.unsure[DEV][RESET_VF] = 0;
      vf_settle(5, 7, 0);
      cfg_read(DEV, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL);
      for (int f = 5; f < 8; f++) cfg_read(DEV, f, fdl_tb_cfg_model::REG_ID);
      cfg_wait(20000);

      wait_cycles(1000);
      iso_hold(0);
      wait_cycles(2000);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);
  iso_check_latency("iso_shared_reset", protected_funcs, 0, longint'(cycle));
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);

  // The VFs come back and serve requests again
  gen_stop[DEV]  = 0;
  gen_stop[HOST] = 0;
  vf_settle(5, 7, 1);
  cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF, 32'd7);
  cfg_wait(20000);
  for (int f = 5; f < 8; f++) cfg_write(DEV, f, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_write(DEV, RESET_VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(20000);
  wait_cycles(500);
  vf_settle(5, 7, 0);
  host_to_funcs(40, 8);
  traffic(DEV, 60, 4, 1024, 1);
  drain(40000);
endtask
