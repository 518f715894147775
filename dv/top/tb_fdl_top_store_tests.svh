// Transmit store isolation, flit placement and function status

localparam int STORE_WINDOW = 3000;
localparam int STORE_IDLE = 2048;

// Host reads of funcs issued in [from, to): how many there were, how many had their
// completion by the end of the window, and how many took longer than ISO_BOUND
function automatic void store_host_reads(int funcs[$], longint from, longint to,
                                         output int issued, output int answered,
                                         output int late, output fdl_tb_txn oldest);
  issued = 0;
  answered = 0;
  late = 0;
  oldest = null;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    longint sent;
    longint latency;
    txn = iso_txns[i];
    if (txn.side != HOST || txn.is_write || !iso_in(txn.target_func, funcs)) continue;
    sent = iso_issued[txn.uid];
    if (sent < from || sent >= to) continue;
    issued++;
    if (txn.resp_done && txn.t_resp < to) answered++;
    latency = txn.resp_done ? txn.t_resp - sent : longint'(cycle) - sent;
    if (latency > longint'(ISO_BOUND)) begin
      late++;
      if (oldest == null) oldest = txn;
    end
  end
endfunction

// Worst issue to response time of the DMA writes of funcs issued in [from, to)
function automatic longint store_worst_write(int funcs[$], longint from, longint to);
  longint worst;
  worst = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    longint latency;
    txn = iso_txns[i];
    if (txn.side != DEV || !txn.is_write || !iso_in(txn.func, funcs)) continue;
    if (iso_issued[txn.uid] < from || iso_issued[txn.uid] >= to) continue;
    latency = (txn.resp_done ? txn.t_resp : longint'(cycle)) - iso_issued[txn.uid];
    if (latency > worst) worst = latency;
  end
  return worst;
endfunction

// Writes of func taken on s_axi and not landed, and writes of it landed since from
function automatic void store_flood_state(int func, longint from, output int backlog,
                                          output int recent);
  backlog = 0;
  recent  = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != DEV || txn.func != func || !txn.is_write) continue;
    if (txn.addr_done && !txn.landed && (!txn.resp_done || txn.resp == AXI_RESP_OKAY))
      backlog++;
    if (txn.landed && txn.t_landed >= from) recent++;
  end
endfunction

// Polls FUNC_RESET0 until the function has been seen in reset and out of it, or until
// the cycle deadline. The finish is the end of the read that saw the bit clear, less the
// read time.
task automatic store_poll_reset(int func, longint deadline, int read_time, ref longint seen_at,
                                ref longint finish);
  logic [31:0] value;
  while (longint'(cycle) < deadline && finish < 0) begin
    apb_read(DEV, REG_FUNC_RESET0, value);
    if (value[func] && seen_at < 0) seen_at = longint'(cycle);
    if (!value[func] && seen_at >= 0) finish = longint'(cycle) - longint'(read_time);
  end
endtask

// The host takes away its shared pool and keeps the dedicated allotments at their
// reset values (48 headers and 24 lines per posted class, 48 and 8 per non-posted)
task automatic store_no_shared_pool();
  apb_write(HOST, REG_PART_SHARED, 32'h0);
  apb_write(HOST, REG_PART_SHARED + 16'h4, 32'h0018_0030);
  apb_write(HOST, REG_PART_SHARED + 16'h8, 32'h0008_0030);
  apb_write(HOST, REG_PART_SHARED + 16'hC, 32'h0018_0030);
  apb_write(HOST, REG_PART_SHARED + 16'h10, 32'h0008_0030);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  wait_cycles(200);
  expect_partition(HOST, 6000);
endtask

// VF 1 streams strict 128-byte writes on VC0 while the host holds its posted VC0 updates
// and has no shared pool, so those writes back up in the dev. The PF and VF 2 run host
// reads of their BARs and DMA writes, all on VC1. Completions are never credit-checked
// and the order between functions and VCs is free, so the host reads must keep being
// answered within ISO_BOUND. Two thousand cycles into the hold, VF 3 (idle, code 0) is
// reset, and its CfgWr must be completed and its reset must end within ISO_RESET_BOUND.
task automatic test_store_hold_completions();
  localparam int FLOOD = 1;
  localparam int RESET_VF = 3;
  int watched[$];
  fdl_tb_cfg_req reset_req;
  fdl_tb_txn oldest;
  bit reset_started;
  longint hold_start;
  longint start;
  longint sent_before;
  longint seen_at;
  longint finish;
  longint window_end;
  int read_time;
  int writes;
  int issued;
  int answered;
  int late;
  int backlog;
  int recent;
  logic [31:0] value;
  watched = '{0, 2};
  bring_up_wide_host(8);
  store_no_shared_pool();
  set_backpressure(0, 2);
  cfg_write(DEV, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(ISO_RESET_CODE));
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  // Streams
  void'(iso_add(DEV, 1, FLOOD, 0, 0, 128, 128, 128, 48, 2, 8));
  foreach (watched[i]) begin
    writes = iso_add(DEV, 1, watched[i], 4, 7, 4, 64, 64, 2, 12, 16 * i + 16);
    iso_streams[writes].until_landed = 1;
    void'(iso_add(HOST, 0, watched[i], 4, 7, 4, 256, 4, 3, 12, 16 * i + 16));
  end

  fork
    iso_generate(DEV);
    iso_generate(HOST);
    begin
      wait_cycles(2000);
      hold_start = longint'(cycle);
      store_host_reads(watched, 0, hold_start, issued, answered, late, oldest);
      $display("MEASURED store_hold_completions: before the hold %s, %0d of %0d host reads of functions %p late",
               iso_backlog(FLOOD), late, issued, watched);
      u_phy.credit_hold[HOST][int'(CU_P_HDR_VC0)]  = 1;
      u_phy.credit_hold[HOST][int'(CU_P_DATA_VC0)] = 1;
      wait_cycles(2000);

      // VF 1's writes must have stopped leaving for want of credits
      $display("MEASURED store_hold_completions: after 2000 cycles of hold the dev has %0d posted VC0 headers and %0d lines left, %0d updates held",
               link_mon[DEV].available(int'(CU_P_HDR_VC0)),
               link_mon[DEV].available(int'(CU_P_DATA_VC0)), u_phy.held_updates[HOST]);
      $display("MEASURED store_hold_completions: %s", iso_backlog(FLOOD));
      store_flood_state(FLOOD, longint'(cycle) - 500, backlog, recent);
      tb_check(backlog >= 48 && recent == 0, $sformatf(
               "the hold did not stop the writes of VF 1 (%0d taken and not landed, %0d landed in the last 500 cycles)",
               backlog, recent));

      // Reset of VF 3, started like func_reset_start but keeping the request
      ref_model.func_disrupt(DEV, RESET_VF);
      void'(ref_model.cfg[DEV].write_value(RESET_VF, fdl_tb_cfg_model::REG_DEVCTL,
                                           32'h8000 | 32'(ISO_RESET_CODE), 4'hF,
                                           reset_started));
      reset_req = new(1, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h8000 | 32'(ISO_RESET_CODE),
                      4'hF);
      reset_req.exp_status = CPL_SC;
      sent_before = link_mon[HOST].last_cfg_write;
      u_host_msg.push(reset_req);
      while (link_mon[HOST].last_cfg_write == sent_before) begin
        @(posedge clk);
        if (longint'(cycle) - hold_start > 8000)
          fail_now("the CfgWr that resets VF 3 never left the host");
      end
      start = longint'(link_mon[HOST].last_cfg_write) + longint'(u_phy.latency);
      window_end = start + longint'(STORE_WINDOW);
      $display("cycle %0d: hold since %0d, CfgWr reached the dev at %0d", cycle, hold_start,
               start);

      // FUNC_RESET0 is polled for ISO_BOUND cycles first. The host reads and the start of
      // the reset are checked then, ahead of the reset bound, whose assertion in the
      // design can end the run.
      seen_at = -1;
      finish  = -1;
      store_poll_reset(RESET_VF, start + longint'(ISO_BOUND), read_time, seen_at, finish);
      store_host_reads(watched, 0, start, issued, answered, late, oldest);
      tb_check(issued > 0, "no host read of the PF or VF 2 was issued");
      tb_check(late == 0, $sformatf(
               "posted VC0 credits held from cycle %0d: %0d of %0d host reads of functions %p issued by cycle %0d got no completion within %0d cycles, the first: %s",
               hold_start, late, issued, watched, start, ISO_BOUND,
               oldest == null ? "" : oldest.describe()));

      $display("MEASURED store_hold_completions: %0d cycles after the CfgWr, VF 3 %s and the CfgWr %s",
               ISO_BOUND, seen_at < 0 ? "was never seen in reset" :
                   $sformatf("was seen in reset at %0d", seen_at),
               reset_req.done ? "was completed" : "had no completion");

      // A reset too short for FUNC_RESET0 to show has ended, and with it the function's
      // completions have left, so one or the other must be seen by now
      tb_check(seen_at >= 0 || reset_req.done, $sformatf(
               "the reset of VF 3 never started: %0d cycles after its CfgWr (DEVCTL 0x8000) arrived, FUNC_RESET0 had never shown it in reset and the CfgWr had no completion",
               ISO_BOUND));

      // The reset and its CfgWr, by the reset bound and two APB reads
      store_poll_reset(RESET_VF, start + longint'(ISO_RESET_BOUND) + 2 * longint'(read_time), read_time,
                       seen_at, finish);
      $display("MEASURED store_hold_completions: CfgWr %s, VF 3 %s", reset_req.done ?
                   $sformatf("completed %0d cycles after it arrived", reset_req.t_done - start) :
                   "not completed",
               seen_at < 0 ? "never seen in reset" : finish < 0 ? "still in reset" :
                   $sformatf("out of reset %0d cycles after the CfgWr", finish - start));
      tb_check(reset_req.done, $sformatf(
               "the CfgWr of DEVCTL 0x8000 to VF 3 that arrived at cycle %0d had no completion by cycle %0d while posted VC0 credits were held",
               start, cycle));

      // A reset that was never seen counts as ended at once, and the DEVCTL read below
      // then checks that it took place
      if (seen_at < 0 && reset_req.done) finish = start;
      tb_check(finish >= 0 && finish - start <= longint'(ISO_RESET_BOUND), $sformatf(
               "reset of VF 3 (code 0) took %0s cycles, bound %0d",
               finish >= 0 ? $sformatf("%0d", finish - start) :
                             $sformatf("more than %0d", longint'(cycle) - start),
               ISO_RESET_BOUND));

      // Host reads in the rest of the window
      if (longint'(cycle) < window_end) wait_cycles(int'(window_end - longint'(cycle)));
      store_host_reads(watched, start, window_end, issued, answered, late, oldest);
      $display("MEASURED store_hold_completions: in the %0d cycles after the CfgWr %0d of %0d host reads of functions %p were answered",
               STORE_WINDOW, answered, issued, watched);
      $display("MEASURED store_hold_completions: worst DMA write of functions %p took %0d cycles",
               watched, store_worst_write(watched, hold_start, window_end));
      store_host_reads(watched, start, window_end - longint'(ISO_BOUND), issued, answered, late,
                       oldest);
      tb_check(late == 0, $sformatf(
               "posted VC0 credits held from cycle %0d: %0d of %0d host reads of functions %p issued from cycle %0d to %0d got no completion within %0d cycles",
               hold_start, late, issued, watched, start, window_end - longint'(ISO_BOUND),
               ISO_BOUND));

      // Release, then VF 3 must read back its reset values
      u_phy.credit_hold[HOST][int'(CU_P_HDR_VC0)]  = 0;
      u_phy.credit_hold[HOST][int'(CU_P_DATA_VC0)] = 0;
      cfg_wait(20000);
      do begin
        apb_read(DEV, REG_FUNC_RESET0, value);
      end while (value[RESET_VF] && longint'(cycle) < window_end + 60000);
      ref_model.cfg[DEV].reset_function(RESET_VF);
      ref_model.unsure[DEV][RESET_VF] = 0;
      cfg_read(DEV, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL);
      cfg_read(DEV, RESET_VF, fdl_tb_cfg_model::REG_COMMAND);
      cfg_wait(20000);
      wait_cycles(1000);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);
endtask

// Aligned 512-byte writes at full rate, one MWr of 132 DWs each. Such a TLP touches a
// fourth flit when it starts after DW 45, so the packer has to leave the rest of the
// flit to filler or to a shorter TLP.
task automatic test_straddle_write_512();
  int unsigned full_writes;
  bring_up(8);
  set_backpressure(0, 2);
  write_percent = 100;
  relaxed_percent = 0;
  max_outstanding[DEV] = 128;
  budget_by_translation = 1;
  fork
    traffic(DEV, 100000, 512, 512, 512);
    begin
      wait_cycles(6000);
      gen_stop[DEV] = 1;
    end
  join
  drain(60000);
  full_writes = ref_model.writes_landed;
  $display("%s", link_mon[DEV].straddle_summary());
  $display("MEASURED straddle_write_512: %0d writes landed, %0d TLPs over four flits or more",
           full_writes, link_mon[DEV].tlps_by_flits[4]);
  tb_check(link_mon[DEV].tlps_by_flits[3] >= 500, $sformatf(
           "only %0d TLPs over three flits, too few to exercise the placement",
           link_mon[DEV].tlps_by_flits[3]));
  tb_check(link_mon[DEV].straddle_violations == 0, $sformatf(
           "%0d of %0d dev TLPs of aligned 512-byte writes straddle more than three flits",
           link_mon[DEV].straddle_violations, link_mon[DEV].tlps));
endtask

// Reads DEVSTS of func through the host's message port
task automatic devsts_read(int func, output logic [31:0] value);
  fdl_tb_cfg_req req;
  int waited;
  req = new(0, func, fdl_tb_cfg_model::REG_DEVSTS, '0, 4'hF);
  req.exp_status = CPL_SC;
  u_host_msg.push(req);
  waited = 0;
  while (!req.done) begin
    @(posedge clk);
    waited++;
    if (waited > 5000) fail_now($sformatf("DEVSTS read of function %0d never completed", func));
  end
  value = req.rdata;
endtask

// Requests stay within 256 bytes, so no TLP comes near the three-flit limit.
// DEVSTS bit 0 of a quiet function is 0, because the only request of it in the block is
// the CfgRd that reads it. It is 1 while a DMA read of the function waits for the host
// memory, which stalls reads.
task automatic test_devsts_pending();
  localparam int BUSY = 1;
  int funcs[$];
  fdl_tb_txn read;
  logic [31:0] value;
  int waited;
  funcs = '{0, 1, 2};
  bring_up(4);
  write_percent = 50;
  fork
    traffic(DEV, 200, 4, 256, 1);
    traffic(HOST, 200, 4, 256, 1);
  join
  drain(60000);
  wait_cycles(STORE_IDLE);

  // Idle functions
  foreach (funcs[i]) begin
    devsts_read(funcs[i], value);
    $display("cycle %0d: DEVSTS of function %0d reads %08h", cycle, funcs[i], value);
    tb_check(value == 32'h0, $sformatf(
             "DEVSTS of function %0d read %08h after all traffic had ended and %0d quiet cycles, expected 00000000",
             funcs[i], value, STORE_IDLE));
  end

  // A DMA read of VF 1 held in host memory
  u_host_mem.stall_reads = 1;
  read = make_txn(DEV, 0, BUSY, 0, 0, 0, 64, 64);
  if (read == null) fail_now("no free host page for the held read");
  ref_model.req_hdr[DEV].delete(read.addr);
  issue(read);
  waited = 0;
  while (!ref_model.req_hdr[DEV].exists(read.addr)) begin
    @(posedge clk);
    waited++;
    if (waited > 5000) fail_now({"held read never sent: ", read.describe()});
  end
  wait_cycles(u_phy.latency + 200);
  tb_check(!read.resp_done, {"held read answered while host memory stalled reads: ",
                             read.describe()});
  devsts_read(BUSY, value);
  $display("cycle %0d: DEVSTS of function %0d with a read outstanding reads %08h", cycle, BUSY,
           value);
  tb_check(value == 32'h1, $sformatf(
           "DEVSTS of function %0d read %08h while its DMA read waited in host memory, expected 00000001",
           BUSY, value));
  devsts_read(2, value);
  tb_check(value == 32'h0, $sformatf(
           "DEVSTS of idle function 2 read %08h while function %0d had a read outstanding, expected 00000000",
           value, BUSY));
  u_host_mem.stall_reads = 0;
  drain(20000);
endtask

`FDL_TOP_TEST(store_hold_completions)
`FDL_TOP_TEST(straddle_write_512)
`FDL_TOP_TEST(devsts_pending)
