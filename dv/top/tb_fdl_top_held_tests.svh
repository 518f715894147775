// Non-posted requests of a stalled function held in the receive buffer

// Completion share of one function in units of one header and one line
localparam int HELD_SHARE = 96;
// Completion units that stalled functions may take together
localparam int HELD_STALL_TOTAL = 64;
localparam int HELD_FUNC = 1;
localparam int HELD_RESET_VF = 3;
localparam int HELD_READS = 60;
localparam int HELD_READ_BYTES = 256;

// Liveness limits for steps whose time the specification leaves open. They are many
// times what the steps take and are not bounds of the design.
localparam int HELD_WATCHDOG = 20000;

// The lines that a read's completion spans, at least one
function automatic int held_units(fdl_tb_txn read);
  return lines_touched(read.addr, read.end_addr() - 1);
endfunction

// Reads of VF 1 carried out while its writes wait. VF 1 is stalled on VC0 by then, so it
// stops at the stalled functions' 64 units, below its own share.
function automatic int held_fit(fdl_tb_txn read);
  return (HELD_STALL_TOTAL < HELD_SHARE ? HELD_STALL_TOTAL : HELD_SHARE) / held_units(read);
endfunction

task automatic held_bring_up(output int read_time);
  room_bring_up(8);
  store_no_shared_pool();
  set_backpressure(0, 2);
  cfg_write(DEV, HELD_RESET_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(ISO_RESET_CODE));
  cfg_wait(10000);
  apb_read_time(DEV, read_time);
  void'(iso_add(DEV, 1, HELD_FUNC, 0, 0, 128, 128, 128, 48, 2, 8));
endtask

// Some of VF 1's writes must be queued behind the held credits, with none landed in the
// last 500 cycles. Writes that a link down may have dropped do not count.
function automatic void held_check_stopped(string name);
  int queued;
  int recent;
  queued = 0;
  recent = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != DEV || txn.func != HELD_FUNC || !txn.is_write) continue;
    if (txn.resp_done && txn.resp == AXI_RESP_OKAY && !txn.landed && !txn.landing_optional)
      queued++;
    if (txn.landed && txn.t_landed >= longint'(cycle) - 500) recent++;
  end
  $display("MEASURED %s: VF %0d has %0d writes queued, %0d landed in the last 500 cycles", name,
           HELD_FUNC, queued, recent);
  tb_check(queued > 0 && recent == 0, $sformatf(
           "%s: the held posted VC0 credits did not stop the writes of VF %0d (%0d queued, %0d landed in the last 500 cycles)",
           name, HELD_FUNC, queued, recent));
endfunction

function automatic void held_count(fdl_tb_txn reads[$], output int sent, output int at_memory,
                                   output int answered);
  sent = 0;
  at_memory = 0;
  answered = 0;
  foreach (reads[i]) begin
    if (reads[i].tlps_on_wire > 0) sent++;
    if (reads[i].far_ar_seen) at_memory++;
    if (reads[i].resp_done) answered++;
  end
endfunction

// Requests waiting in the dev's receive buffer keep their header credits, so the host must
// see the dev's non-posted VC0 and shared headers short by exactly their number. Every
// counter goes out at least once in 80 flit headers, well inside ISO_BOUND.
task automatic held_check_credits(string name, int waiting);
  logic [31:0] shared;
  logic [31:0] nonposted;
  longint begun;
  int expected;
  int seen;
  apb_read(DEV, REG_PART_SHARED, shared);
  apb_read(DEV, REG_PART_NP0, nonposted);
  expected = int'(nonposted[8:0]) + int'(shared[8:0]) - waiting;
  begun = longint'(cycle);
  do begin
    seen = link_mon[HOST].available(int'(CU_NP_HDR_VC0)) +
        link_mon[HOST].available(int'(CU_SH_HDR));
    if (seen != expected) @(posedge clk);
  end while (seen != expected && longint'(cycle) < begun + longint'(ISO_BOUND));
  $display("MEASURED %s: the host sees %0d non-posted VC0 and shared headers of the dev, %0d with %0d requests waiting",
           name, seen, expected, waiting);
  tb_check(seen == expected, $sformatf(
           "%s: the host sees %0d non-posted VC0 and shared header credits of the dev, expected %0d of its partition less %0d requests waiting in its receive buffer",
           name, seen, int'(nonposted[8:0]) + int'(shared[8:0]), waiting));
endtask

// Holds the posted VC0 credits until VF 1's writes stop, then opens HELD_READS host reads of
// 256 bytes of VF 1's BAR on VC0. Their completions wait behind VF 1's writes, so VF 1
// reaches the stalled functions' 64 units after held_fit reads, and every later read must
// stay in the
// dev's receive buffer and never reach the memory.
task automatic held_fill(string name, ref fdl_tb_txn reads[$]);
  longint issued_at;
  int fit;
  int sent;
  int at_memory;
  int answered;
  room_hold(1);
  wait_cycles(ROOM_HOLD_SETTLE);
  held_check_stopped(name);

  for (int k = 0; k < HELD_READS; k++) begin
    fdl_tb_txn txn;
    txn = make_txn(HOST, 0, 0, k % 4, 0, HELD_FUNC, HELD_READ_BYTES, HELD_READ_BYTES);
    if (txn == null) fail_now($sformatf("no free page of VF %0d for a host read", HELD_FUNC));
    `ROOM_ISSUE(txn, k % 8, reads);
  end
  foreach (reads[i]) begin
    tb_check(held_units(reads[i]) == held_units(reads[0]), $sformatf(
             "%s: host reads of VF %0d of unequal units: %s", name, HELD_FUNC,
             reads[i].describe()));
  end
  fit = held_fit(reads[0]);
  issued_at = longint'(cycle);

  // Every read on the link, and time for any that should wait to reach the memory anyway
  do begin
    @(posedge clk);
    held_count(reads, sent, at_memory, answered);
  end while ((sent < reads.size() || at_memory < fit) &&
             longint'(cycle) < issued_at + longint'(ISO_BOUND));
  wait_cycles(ROOM_HOLD_SETTLE / 4);
  held_count(reads, sent, at_memory, answered);
  $display("MEASURED %s: of %0d host reads of VF %0d, %0d sent, %0d reached its memory, %0d answered",
           name, reads.size(), HELD_FUNC, sent, at_memory, answered);
  tb_check(sent == reads.size(), $sformatf(
           "%s: only %0d of %0d host reads of VF %0d were sent within %0d cycles", name, sent,
           reads.size(), HELD_FUNC, ISO_BOUND));
  tb_check(at_memory == fit, $sformatf(
           "%s: %0d host reads of VF %0d reached its memory while their completions waited behind its writes, expected %0d (%0d units each, stalled total %0d)",
           name, at_memory, HELD_FUNC, fit, held_units(reads[0]), HELD_STALL_TOTAL));
  held_check_credits(name, reads.size() - fit);
endtask

function automatic int held_okay(fdl_tb_txn reads[$]);
  int okay;
  okay = 0;
  foreach (reads[i]) if (reads[i].resp_done && reads[i].slverr_beats == 0) okay++;
  return okay;
endfunction

// A DMA read of VF 1 on VC1 whose data the host memory keeps back, so that VF 1 has a
// request open until the test lets it go
task automatic held_open_read(output fdl_tb_txn read);
  fdl_tb_txn list[$];
  longint issued_at;
  read = make_txn(DEV, 0, HELD_FUNC, 4, 0, 0, 128, 128);
  if (read == null) fail_now("no free host page for the open read");
  u_host_mem.held_reads.push_back('{read.addr & ~64'hFFF, (read.addr & ~64'hFFF) + 4096,
                                    AXI_RESP_OKAY});
  `ROOM_ISSUE(read, 120, list);
  issued_at = longint'(cycle);
  while (!read.far_ar_seen) begin
    @(posedge clk);
    if (longint'(cycle) > issued_at + longint'(ISO_BOUND))
      fail_now({"the open read never reached the host memory: ", read.describe()});
  end
endtask

// The CfgWr that resets an idle function is carried out at once, so its completion must
// reach the host within ISO_BOUND of its arrival, as a read's would, and the reset must
// end within its bound. The poll goes on from the state in seen_at and finish.
task automatic held_check_reset(string name, int func, fdl_tb_cfg_req req, longint start,
                                int read_time, ref longint seen_at, ref longint finish);
  store_poll_reset(func, start + longint'(ISO_RESET_BOUND) + 2 * longint'(read_time), read_time,
                   seen_at, finish);
  while (!req.done && longint'(cycle) <= start + longint'(ISO_BOUND)) @(posedge clk);
  $display("MEASURED %s: CfgWr %s, function %0d %s", name, req.done ? $sformatf(
           "completed %0d cycles after it arrived", req.t_done - start) : "not completed", func,
           seen_at < 0 ? "never seen in reset" : finish < 0 ? "still in reset" : $sformatf(
           "out of reset %0d cycles after the CfgWr", finish - start));
  tb_check(req.done && req.t_done - start <= longint'(ISO_BOUND), $sformatf(
           "%s: the CfgWr of DEVCTL 0x8000 to function %0d that arrived at cycle %0d had no completion within %0d cycles",
           name, func, start, ISO_BOUND));

  // A reset shorter than two APB reads is never seen, and the DEVCTL read after the
  // release confirms that it took place
  if (seen_at < 0 && req.done) finish = start;
  tb_check(finish >= 0 && finish - start <= longint'(ISO_RESET_BOUND), $sformatf(
           "%s: reset of function %0d (code %0d) took %0s cycles from the arrival of its CfgWr, bound %0d",
           name, func, ISO_RESET_CODE, finish >= 0 ? $sformatf("%0d", finish - start) :
                                       $sformatf("more than %0d", longint'(cycle) - start),
           ISO_RESET_BOUND));
endtask

// The partition of the dev, with the reset values of its registers, as seen by the host
task automatic held_check_partition(string name);
  $display("cycle %0d: %s: the host sees %0d non-posted VC0 headers and %0d shared headers of the dev",
           cycle, name, link_mon[HOST].available(int'(CU_NP_HDR_VC0)),
           link_mon[HOST].available(int'(CU_SH_HDR)));
  expect_partition(DEV, 6000);
endtask

// VF 1 at the stalled functions' 64 units with 28 reads held on VC0. A CfgWr of DEVCTL 0x8000 to VF 3 and 16
// reads of the PF and VF 2, all on VC0, arrive behind them and must be carried out at
// once. A read carried out at once must end within ISO_BOUND, the completion timeout at
// code 0, or a requester at that code would time it out. The reset of VF 3 (code 0) must
// end within its bound.
task automatic test_held_vc0_cfg();
  int watched[$];
  int held[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn reads[$];
  fdl_tb_cfg_req reset_req;
  longint issued_at;
  longint start;
  longint seen_at;
  longint finish;
  int read_time;
  int sent;
  int at_memory;
  int answered;
  watched = '{0, 2};
  held = '{HELD_FUNC};
  held_bring_up(read_time);

  fork
    iso_generate(DEV);
    begin
      wait_cycles(1000);
      held_fill("held_vc0_cfg", vf_reads);

      // Reads of the PF and VF 2 from host function 1, then the reset of VF 3
      issued_at = longint'(cycle);
      for (int k = 0; k < 16; k++) begin
        fdl_tb_txn txn;
        txn = make_txn(HOST, 0, 1, k % 4, 0, watched[k%2], 128, 128);
        if (txn == null) fail_now("no free page for a host read of the PF or VF 2");
        `ROOM_ISSUE(txn, 64 + k, reads);
      end
      room_reset_start(HELD_RESET_VF, 0, reset_req, start);
      $display("cycle %0d: reads issued at %0d, CfgWr reached the dev at %0d", cycle, issued_at,
               start);

      // The reads first, since the design's own assertion on the reset bound can end the run
      seen_at = -1;
      finish  = -1;
      store_poll_reset(HELD_RESET_VF, issued_at + longint'(ISO_BOUND), read_time, seen_at, finish);
      while (!room_all_ended(reads) && longint'(cycle) <= issued_at + longint'(ISO_BOUND))
        @(posedge clk);
      room_check_bound("held_vc0_cfg host reads of the PF and VF 2 on VC0", reads);
      held_check_reset("held_vc0_cfg", HELD_RESET_VF, reset_req, start, read_time, seen_at,
                       finish);

      // VF 1 still at the stalled functions' 64 units
      held_count(vf_reads, sent, at_memory, answered);
      tb_check(at_memory == held_fit(vf_reads[0]) && answered == 0, $sformatf(
               "held_vc0_cfg: before the release %0d reads of VF %0d reached its memory and %0d were answered",
               at_memory, HELD_FUNC, answered));

      room_hold(0);
      room_after_reset(HELD_RESET_VF, longint'(cycle) + 60000);
      wait_cycles(1000);
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held("held_vc0_cfg", held);
endtask

// VF 1 at the stalled functions' 64 units with reads held. The host reads VF 1's DEVSTS eight times on VC0, and
// then resets VF 3 (code 0) by a CfgWr on VC0. Each CfgRd needs a unit, so all eight must
// wait while VF 3's CfgWr passes them and its reset ends within its bound. After the
// release they are answered with the DEVSTS that the model gives, bit 0 set because a
// DMA read of VF 1 stays open in the host memory until they are.
task automatic test_held_cfg_polls();
  localparam int POLLS = 8;
  int held[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn open_read;
  fdl_tb_cfg_req polls[$];
  fdl_tb_cfg_req reset_req;
  longint start;
  longint seen_at;
  longint finish;
  longint released;
  int read_time;
  int answered;
  held = '{HELD_FUNC};
  held_bring_up(read_time);

  fork
    iso_generate(DEV);
    begin
      wait_cycles(1000);
      held_open_read(open_read);
      held_fill("held_cfg_polls", vf_reads);

      // DEVSTS polls of VF 1
      for (int p = 0; p < POLLS; p++) begin
        fdl_tb_cfg_req req;
        req = new(0, HELD_FUNC, fdl_tb_cfg_model::REG_DEVSTS, '0, 4'hF);
        req.vc = 0;
        req.exp_status = CPL_SC;
        req.check_data = 1;
        req.exp_data = ref_model.devsts(DEV, HELD_FUNC);
        u_host_msg.push(req);
        polls.push_back(req);
      end
      room_reset_start(HELD_RESET_VF, 0, reset_req, start);
      foreach (polls[p]) begin
        tb_check(polls[p].t_issue > 0 && polls[p].t_issue < reset_req.t_issue, $sformatf(
                 "held_cfg_polls: DEVSTS poll %0d of VF %0d was not sent ahead of the CfgWr to VF %0d",
                 p, HELD_FUNC, HELD_RESET_VF));
      end
      $display("cycle %0d: DEVSTS polls expect %08h, CfgWr reached the dev at %0d", cycle,
               polls[0].exp_data, start);

      seen_at = -1;
      finish  = -1;
      held_check_reset("held_cfg_polls", HELD_RESET_VF, reset_req, start, read_time, seen_at,
                       finish);
      held_check_credits("held_cfg_polls", vf_reads.size() - held_fit(vf_reads[0]) + POLLS);
      answered = 0;
      foreach (polls[p]) if (polls[p].done) answered++;
      $display("MEASURED held_cfg_polls: %0d of %0d DEVSTS polls of VF %0d answered while its share was full",
               answered, POLLS, HELD_FUNC);
      tb_check(answered == 0, $sformatf(
               "held_cfg_polls: %0d DEVSTS reads of VF %0d were answered while its completions held its whole share",
               answered, HELD_FUNC));

      room_hold(0);
      released = longint'(cycle);
      while (answered < POLLS && longint'(cycle) < released + longint'(HELD_WATCHDOG)) begin
        @(posedge clk);
        answered = 0;
        foreach (polls[p]) if (polls[p].done) answered++;
      end
      $display("MEASURED held_cfg_polls: %0d DEVSTS polls answered %0d cycles after the release",
               answered, longint'(cycle) - released);
      tb_check(answered == POLLS, $sformatf(
               "held_cfg_polls: only %0d of %0d DEVSTS reads of VF %0d answered %0d cycles after the release",
               answered, POLLS, HELD_FUNC, HELD_WATCHDOG));
      tb_check(!open_read.resp_done, {
               "held_cfg_polls: the read that keeps VF 1 busy ended before the polls: ",
               open_read.describe()});
      u_host_mem.release_reads(open_read.addr);

      room_after_reset(HELD_RESET_VF, longint'(cycle) + 60000);
      wait_cycles(1000);
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held("held_cfg_polls", held);
endtask

// Requests of several functions in both directions, on both VCs, each stream on AXI IDs of
// its own. Returns the streams so that the caller can stop them.
function automatic void held_mixed_streams(int funcs[$], ref int streams[$]);
  foreach (funcs[i]) begin
    int writes;
    streams.push_back(iso_add(HOST, 0, funcs[i], 0, 7, 4, 256, 4, 3, 12, 96 + 16 * i));
    streams.push_back(iso_add(HOST, 1, funcs[i], 0, 7, 4, 256, 4, 2, 12, 104 + 16 * i));
    writes = iso_add(DEV, 1, funcs[i], 0, 7, 4, 512, 4, 3, 12, 160 + 16 * i);
    iso_streams[writes].until_landed = 1;
    streams.push_back(writes);
    streams.push_back(iso_add(DEV, 0, funcs[i], 0, 7, 64, 512, 4, 3, 12, 168 + 16 * i));
  end
endfunction

// VF 1 at the stalled functions' 64 units with 28 reads held in the dev's receive buffer when the PHY drops the
// link for 200 cycles. Every host read of the old session must end with SLVERR on every
// beat, and the dev must send no completion for any of them in the new session. Once the
// held reads have been dropped, the host must see the dev's whole partition. Then four
// functions run traffic in both directions, and VF 1 fills its share again, which
// takes as many reads as before because the dropped completions gave their units back.
task automatic test_held_link_down();
  localparam int DOWN_CYCLES = 200;
  localparam int TRAFFIC_CYCLES = 3000;
  int funcs[$];
  int streams[$];
  fdl_tb_txn old_reads[$];
  fdl_tb_txn new_reads[$];
  int unsigned old_counts[$];
  longint down_at;
  int read_time;
  int open;
  funcs = '{0, 1, 2, 3};
  held_bring_up(read_time);

  fork
    iso_generate(DEV);
    iso_generate(HOST);
    begin
      wait_cycles(1000);
      held_fill("held_link_down", old_reads);
      iso_stop_func(HELD_FUNC, DEV);
      foreach (old_reads[i]) begin
        int unsigned count;
        count = 0;
        foreach (old_reads[i].mrd_hdrs[h])
          count += ref_model.completions_for(DEV, old_reads[i].mrd_hdrs[h]);
        old_counts.push_back(count);
      end

      // Link down and up
      ref_model.disrupt();
      ref_model.link_up[DEV]  = 0;
      ref_model.link_up[HOST] = 0;
      u_phy.link_request = 0;
      down_at = longint'(cycle);
      room_hold(0);
      wait_cycles(DOWN_CYCLES);
      u_phy.link_request = 1;
      wait_link_up(HELD_WATCHDOG);

      // The host's reads of the old session fail
      do begin
        @(posedge clk);
        open = 0;
        foreach (old_reads[i]) if (!old_reads[i].resp_done) open++;
      end while (open > 0 && longint'(cycle) < down_at + longint'(HELD_WATCHDOG));
      foreach (old_reads[i]) begin
        tb_check(old_reads[i].resp_done && old_reads[i].slverr_beats == old_reads[i].beats,
                 $sformatf(
                 "held_link_down: host read open at the link down ended with %0d of %0d beats SLVERR (%s): %s",
                 old_reads[i].slverr_beats, old_reads[i].beats,
                 old_reads[i].resp_done ? "ended" : "still open", old_reads[i].describe()));
      end
      begin
        longint last;
        last = down_at;
        foreach (old_reads[i]) if (old_reads[i].resp_done && old_reads[i].t_resp > last)
          last = old_reads[i].t_resp;
        $display("MEASURED held_link_down: %0d host reads open at the link down, the last ended %0d cycles after it",
                 old_reads.size(), last - down_at);
      end
      held_check_partition("held_link_down after the link up");

      // Traffic of four functions in the new session
      wait_cycles(500);
      ref_model.disrupted = 0;
      held_mixed_streams(funcs, streams);
      wait_cycles(TRAFFIC_CYCLES);
      foreach (streams[i]) iso_streams[streams[i]].running = 0;
      drain(40000);

      // VF 1 at its share again
      void'(iso_add(DEV, 1, HELD_FUNC, 0, 0, 128, 128, 128, 48, 2, 8));
      wait_cycles(500);
      held_fill("held_link_down in the new session", new_reads);
      room_hold(0);
      wait_cycles(1000);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);

  // No completion of the old session in the new one
  foreach (old_reads[i]) begin
    int unsigned count;
    count = 0;
    foreach (old_reads[i].mrd_hdrs[h])
      count += ref_model.completions_for(DEV, old_reads[i].mrd_hdrs[h]);
    tb_check(count == old_counts[i], $sformatf(
             "held_link_down: the dev sent %0d completions after the link down for a host read of the old session: %s",
             count - old_counts[i], old_reads[i].describe()));
  end
  foreach (new_reads[i]) begin
    tb_check(new_reads[i].resp_done && new_reads[i].resp == AXI_RESP_OKAY, {
             "held_link_down: host read of VF 1 in the new session did not end OKAY: ",
             new_reads[i].describe()});
  end
  held_check_partition("held_link_down at the end");
endtask

// VF 1 at the stalled functions' 64 units with reads held, and the host resets VF 1 by a CfgWr of DEVCTL 0x8000
// on VC0. A write that sets the reset bit passes the share, so the reset must begin at once
// and end within its bound (code 0) of the CfgWr's arrival while the posted VC0 credits
// are still held, because it purges the writes that VF 1's completions wait behind. The
// hold is released once the reset is over or its bound has passed. Every read of VF 1
// must get exactly one completion on the link, good or UR. The PF and VF 2 run DMA writes
// on VC1 throughout and host reads on VC0 from the fill on, and each must end within
// ISO_BOUND.
task automatic test_held_reset();
  int watched[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_cfg_req reset_req;
  longint fill_from;
  longint start;
  longint released;
  longint seen_at;
  longint finish;
  longint window_end;
  int read_time;
  watched = '{0, 2};
  held_bring_up(read_time);
  foreach (watched[i]) begin
    int writes;
    writes = iso_add(DEV, 1, watched[i], 4, 7, 4, 64, 64, 2, 12, 16 * i + 16);
    iso_streams[writes].until_landed = 1;
  end

  fork
    iso_generate(DEV);
    iso_generate(HOST);
    begin
      wait_cycles(1000);
      fill_from = longint'(cycle);
      held_fill("held_reset", vf_reads);
      iso_stop_func(HELD_FUNC, DEV);

      // The host's reads of the PF and VF 2 start only now, because they hold the dev's
      // non-posted credits for a while and so would upset the credit check of the fill
      foreach (watched[i]) void'(iso_add(HOST, 0, watched[i], 0, 3, 4, 256, 4, 3, 12, 16 * i + 16));
      room_reset_start(HELD_FUNC, 0, reset_req, start);

      // The reset under the hold
      seen_at = -1;
      finish  = -1;
      store_poll_reset(HELD_FUNC, start + longint'(ISO_RESET_BOUND) + 2 * longint'(read_time),
                       read_time, seen_at, finish);
      released = longint'(cycle);
      $display("MEASURED held_reset: VF %0d %s with its completions held, CfgWr %s", HELD_FUNC,
               seen_at < 0 ? "never seen in reset" : finish < 0 ? "still in reset" : $sformatf(
               "out of reset %0d cycles after the CfgWr", finish - start), reset_req.done ?
               $sformatf("completed %0d cycles after it arrived", reset_req.t_done - start) :
               "not completed");
      if (seen_at < 0 && reset_req.done) finish = start;
      tb_check(finish >= 0 && finish - start <= longint'(ISO_RESET_BOUND), $sformatf(
               "held_reset: reset of VF %0d (code %0d) with its share full took %0s cycles from the arrival of its CfgWr, bound %0d",
               HELD_FUNC, ISO_RESET_CODE, finish >= 0 ? $sformatf("%0d", finish - start) :
                                          $sformatf("more than %0d", released - start),
               ISO_RESET_BOUND));
      room_hold(0);

      // The CfgWr's completion leaves the dev within the reset and then needs the link
      while (!reset_req.done &&
             longint'(cycle) <= start + longint'(ISO_RESET_BOUND) + longint'(ISO_BOUND))
        @(posedge clk);
      tb_check(reset_req.done, $sformatf(
               "held_reset: the CfgWr of DEVCTL 0x8000 to VF %0d that arrived at cycle %0d had no completion by cycle %0d",
               HELD_FUNC, start, cycle));

      // The PF and VF 2 meanwhile
      window_end = longint'(cycle);
      wait_cycles(ISO_BOUND);
      iso_check_latency("held_reset PF and VF 2", watched, fill_from, window_end);

      room_after_reset(HELD_FUNC, longint'(cycle) + 60000);
      wait_cycles(1000);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);

  // One completion for each read of VF 1
  foreach (vf_reads[i]) begin
    int unsigned count;
    count = 0;
    foreach (vf_reads[i].mrd_hdrs[h])
      count += ref_model.completions_for(DEV, vf_reads[i].mrd_hdrs[h]);
    tb_check(vf_reads[i].resp_done && vf_reads[i].mrd_hdrs.size() == 1 && count == 1, $sformatf(
             "held_reset: host read of VF %0d with %0d requests sent got %0d completions (%s): %s",
             HELD_FUNC, vf_reads[i].mrd_hdrs.size(), count, vf_reads[i].resp_done ?
                 (vf_reads[i].slverr_beats > 0 ? "SLVERR" : "OKAY") : "open",
             vf_reads[i].describe()));
  end
  $display("MEASURED held_reset: of %0d host reads of VF %0d, %0d ended OKAY", vf_reads.size(),
           HELD_FUNC, held_okay(vf_reads));
endtask

`FDL_TOP_TEST(held_vc0_cfg)
`FDL_TOP_TEST(held_cfg_polls)
`FDL_TOP_TEST(held_link_down)
`FDL_TOP_TEST(held_reset)
