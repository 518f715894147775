// Completion and non-posted room of the transmit stores under held posted credits

localparam int ROOM_HOLD_SETTLE = 2000;

// Bring-up with a 4 MB host PF BAR and 1 MB dev VF BARs, so that the host can keep 256
// reads of one VF open, each on a page of its own
task automatic room_bring_up(int funcs);
  localparam int HOST_PF_LOG2 = 22;
  localparam int DEV_VF_LOG2 = 20;
  active_funcs = funcs;
  reset_all();
  wait_link_up(5000);
  apb_write(HOST, REG_BAR_SIZE, 32'h0000_1000 | 32'(HOST_PF_LOG2));
  ref_model.cfg[HOST].pf_bar_log2 = HOST_PF_LOG2;
  apb_write(DEV, REG_BAR_SIZE, (32'(DEV_VF_LOG2) << 8) | 32'd20);
  ref_model.cfg[DEV].vf_bar_log2 = DEV_VF_LOG2;
  configure(DEV, funcs);
  configure(HOST, funcs);
endtask

// The PHY model keeps the host's posted VC0 updates at the last value delivered, as a host
// whose memory stalls may, so the dev gets no posted VC0 credits back
function automatic void room_hold(bit on);
  u_phy.credit_hold[HOST][int'(CU_P_HDR_VC0)]  = on;
  u_phy.credit_hold[HOST][int'(CU_P_DATA_VC0)] = on;
endfunction

// Writes of func answered and not landed, which wait in the transmit queues
function automatic int room_queued(int func);
  int queued;
  queued = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side == DEV && txn.func == func && txn.is_write && txn.resp_done &&
        txn.resp == AXI_RESP_OKAY && !txn.landed)
      queued++;
  end
  return queued;
endfunction

// Each function's writes must have stopped on the held credits with some of them queued
task automatic room_check_stopped(string name, int funcs[$]);
  foreach (funcs[i]) begin
    int backlog;
    int recent;
    store_flood_state(funcs[i], longint'(cycle) - 500, backlog, recent);
    $display("MEASURED %s: function %0d has %0d writes queued, %s", name, funcs[i],
             room_queued(funcs[i]), iso_backlog(funcs[i]));
    if (room_queued(funcs[i]) == 0 || recent != 0)
      fail_now($sformatf(
               "%s: the held posted VC0 credits did not stop the writes of function %0d (%0d queued, %0d landed in the last 500 cycles)",
               name, funcs[i], room_queued(funcs[i]), recent));
  end
endtask

// A request of the test's own, followed like those of the streams. It is a macro because
// with many callers a function would not be inlined, and the simulator refuses a function
// that is not inlined and touches the testbench's own variables.
`define ROOM_ISSUE(TXN, AXI_ID, LIST) \
  begin \
    (TXN).axi_id = AXI_ID_W'(AXI_ID); \
    iso_issued[(TXN).uid] = longint'(cycle); \
    iso_txns.push_back(TXN); \
    LIST.push_back(TXN); \
    ref_model.register(TXN); \
    if ((TXN).side == DEV) u_dev_dma.push(TXN); \
    else u_host_mmio.push(TXN); \
  end

function automatic bit room_all_ended(fdl_tb_txn list[$]);
  foreach (list[i]) if (!list[i].resp_done) return 0;
  return 1;
endfunction

// Every request in list must have ended OKAY within ISO_BOUND of its issue
function automatic void room_check_bound(string name, fdl_tb_txn list[$]);
  int late;
  longint worst;
  late = 0;
  worst = 0;
  foreach (list[i]) begin
    fdl_tb_txn txn;
    longint latency;
    txn = list[i];
    latency = (txn.resp_done ? txn.t_resp : longint'(cycle)) - iso_issued[txn.uid];
    if (latency > worst) worst = latency;
    if (!txn.resp_done || txn.resp != AXI_RESP_OKAY || latency > longint'(ISO_BOUND)) begin
      late++;
      if (late <= 4)
        $display("  %s: issued %0d, accepted %0d, %0d requests sent, %s", txn.describe(),
                 iso_issued[txn.uid], txn.addr_done ? txn.t_addr : -1, txn.tlps_on_wire,
                 txn.resp_done ? $sformatf("ended %s at %0d", txn.resp == AXI_RESP_OKAY ?
                                           "OKAY" : "SLVERR", txn.t_resp) : "open");
    end
  end
  $display("MEASURED %s: %0d requests, worst %0d cycles from issue to response (bound %0d), %0d late or failed",
           name, list.size(), worst, ISO_BOUND, late);
  tb_check(list.size() > 0, {name, ": no request was issued"});
  tb_check(late == 0, $sformatf("%s: %0d of %0d requests did not end OKAY within %0d cycles",
                                name, late, list.size(), ISO_BOUND));
endfunction

// Every request of funcs (DMA of them, host requests to them) must have ended OKAY, and a
// write must have landed
function automatic void room_check_held(string name, int funcs[$]);
  int total;
  int failed;
  total = 0;
  failed = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (!iso_in(txn.side == DEV ? txn.func : txn.target_func, funcs)) continue;
    total++;
    if (!txn.resp_done || txn.resp != AXI_RESP_OKAY || txn.slverr_beats != 0 ||
        (txn.is_write && !txn.landed)) begin
      failed++;
      if (failed <= 4) $display("  did not end well: %s", txn.describe());
    end
  end
  $display("MEASURED %s: %0d requests of functions %p held by the credits, %0d did not end OKAY",
           name, total, funcs, failed);
  tb_check(failed == 0, $sformatf("%s: %0d of %0d requests of functions %p did not end OKAY after the hold",
                                  name, failed, total, funcs));
endfunction

// Starts a reset of a dev function (code ISO_RESET_CODE) by a CfgWr on vc and returns the
// request and the cycle it reached the dev's PHY input
task automatic room_reset_start(int func, bit vc, output fdl_tb_cfg_req req,
                                output longint start);
  bit reset_started;
  longint sent_before;
  longint pushed;
  ref_model.func_disrupt(DEV, func);
  void'(ref_model.cfg[DEV].write_value(func, fdl_tb_cfg_model::REG_DEVCTL,
                                       32'h8000 | 32'(ISO_RESET_CODE), 4'hF, reset_started));
  req = new(1, func, fdl_tb_cfg_model::REG_DEVCTL, 32'h8000 | 32'(ISO_RESET_CODE), 4'hF);
  req.vc = vc;
  req.exp_status = CPL_SC;
  sent_before = link_mon[HOST].last_cfg_write;
  pushed = longint'(cycle);
  u_host_msg.push(req);
  while (link_mon[HOST].last_cfg_write == sent_before) begin
    @(posedge clk);
    if (longint'(cycle) - pushed > 4000)
      fail_now($sformatf("the CfgWr that resets function %0d never left the host", func));
  end
  start = longint'(link_mon[HOST].last_cfg_write) + longint'(u_phy.latency);
endtask

// The reset begun by req must have been seen, its CfgWr completed, and the reset ended
// within ISO_RESET_BOUND of the CfgWr's arrival. The poll goes on from the state that an
// earlier poll left in seen_at and finish. A reset shorter than two APB reads
// is never seen, and then counts as ended at once once its CfgWr is completed. The
// DEVCTL read after the hold confirms that it took place.
task automatic room_check_reset(string name, int func, fdl_tb_cfg_req req, longint start,
                                int read_time, ref longint seen_at, ref longint finish);
  store_poll_reset(func, start + longint'(ISO_RESET_BOUND) + 2 * longint'(read_time), read_time,
                   seen_at, finish);
  $display("MEASURED %s: CfgWr %s, function %0d %s", name, req.done ?
               $sformatf("completed %0d cycles after it arrived", req.t_done - start) :
               "not completed", func,
           seen_at < 0 ? "never seen in reset" : finish < 0 ? "still in reset" :
               $sformatf("out of reset %0d cycles after the CfgWr", finish - start));
  tb_check(req.done, $sformatf(
           "%s: the CfgWr of DEVCTL 0x8000 to function %0d that arrived at cycle %0d had no completion by cycle %0d",
           name, func, start, cycle));
  if (seen_at < 0 && req.done) finish = start;
  tb_check(finish >= 0 && finish - start <= longint'(ISO_RESET_BOUND), $sformatf(
           "%s: reset of function %0d (code %0d) took %0s cycles from the arrival of its CfgWr, bound %0d",
           name, func, ISO_RESET_CODE, finish >= 0 ? $sformatf("%0d", finish - start) :
                                       $sformatf("more than %0d", longint'(cycle) - start),
           ISO_RESET_BOUND));
endtask

// After the hold the reset function must read back its reset values
task automatic room_after_reset(int func, longint deadline);
  logic [31:0] value;
  cfg_wait(20000);
  do begin
    apb_read(DEV, REG_FUNC_RESET0, value);
  end while (value[func] && longint'(cycle) < deadline);
  ref_model.cfg[DEV].reset_function(func);
  ref_model.unsure[DEV][func] = 0;
  cfg_read(DEV, func, fdl_tb_cfg_model::REG_DEVCTL);
  cfg_wait(20000);
endtask

// VF 1 streams strict 128-byte writes on VC0 until the held posted VC0 credits stop them
// (no shared pool). From 800 cycles into the hold the host keeps up to 256 reads of 256
// bytes of VF 1's BAR open on VC0 for 1,500 cycles, whose completions rightly wait behind
// VF 1's writes. Then the host resets VF 3 (idle, code 0) and reads the BARs of the PF and
// VF 2 on VC1. Completions are never credit-checked and the order between functions and
// VCs is free, so those reads must end within ISO_BOUND, and the reset within its bound.
// The CfgWr goes on VC1, because whether a CfgWr may wait in the dev's receive buffer behind
// VF 1's reads on VC0 is left open.
task automatic test_store_completion_room();
  localparam int FLOOD = 1;
  localparam int RESET_VF = 3;
  localparam int HOST_READ_CYCLES = 1500;
  int watched[$];
  int held[$];
  fdl_tb_txn reads[$];
  fdl_tb_cfg_req reset_req;
  longint hold_start;
  longint issued_at;
  longint start;
  longint seen_at;
  longint finish;
  int read_time;
  int flood_reads;
  watched = '{0, 2};
  held = '{FLOOD};
  room_bring_up(8);
  store_no_shared_pool();
  set_backpressure(0, 2);
  cfg_write(DEV, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(ISO_RESET_CODE));
  cfg_wait(10000);
  apb_read_time(DEV, read_time);
  void'(iso_add(DEV, 1, FLOOD, 0, 0, 128, 128, 128, 48, 2, 8));

  fork
    iso_generate(DEV);
    iso_generate(HOST);
    begin
      wait_cycles(1000);
      hold_start = longint'(cycle);
      room_hold(1);
      wait_cycles(800);
      flood_reads = iso_add(HOST, 0, FLOOD, 0, 3, 256, 256, 256, 256, 1, 0);
      wait_cycles(HOST_READ_CYCLES);
      iso_streams[flood_reads].running = 0;
      @(posedge clk);
      $display("MEASURED store_completion_room: %s",
               iso_progress(FLOOD, hold_start, longint'(cycle)));
      begin
        int issued;
        int answered;
        int late;
        fdl_tb_txn oldest;
        store_host_reads(held, hold_start, longint'(cycle), issued, answered, late, oldest);
        $display("MEASURED store_completion_room: the host issued %0d reads of VF %0d in %0d cycles, %0d answered",
                 issued, FLOOD, HOST_READ_CYCLES, answered);
        tb_check(issued >= 256, $sformatf(
                 "only %0d host reads of VF %0d were issued, too few to fill the completion room",
                 issued, FLOOD));
      end
      room_check_stopped("store_completion_room", held);

      // Host reads of the PF and VF 2 on VC1, from a host function of their own
      issued_at = longint'(cycle);
      for (int k = 0; k < 16; k++) begin
        fdl_tb_txn txn;
        txn = make_txn(HOST, 0, 1, 4 + k % 4, 0, watched[k%2], 128, 128);
        if (txn == null) fail_now("no free page for a host read of the PF or VF 2");
        `ROOM_ISSUE(txn, 64 + k, reads);
      end
      room_reset_start(RESET_VF, 1, reset_req, start);
      $display("cycle %0d: hold since %0d, reads issued at %0d, CfgWr reached the dev at %0d",
               cycle, hold_start, issued_at, start);

      // The reads are checked first, ahead of the reset bound, whose assertion in the
      // design can end the run
      seen_at = -1;
      finish  = -1;
      store_poll_reset(RESET_VF, issued_at + longint'(ISO_BOUND), read_time, seen_at, finish);
      while (!room_all_ended(reads) && longint'(cycle) <= issued_at + longint'(ISO_BOUND))
        @(posedge clk);
      room_check_bound("store_completion_room host reads of the PF and VF 2 on VC1", reads);
      room_check_reset("store_completion_room", RESET_VF, reset_req, start, read_time, seen_at,
                       finish);

      room_hold(0);
      room_after_reset(RESET_VF, longint'(cycle) + 60000);
      wait_cycles(1000);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);
  room_check_held("store_completion_room", held);
endtask

// VF 1 and VF 2 stream strict 128-byte writes on VC0 until the held credits stop them, and
// then each issues 28 reads of 2 KB on TC 0 (224 requests each), which rightly wait
// behind their function's writes. The PF, with no posted TLP queued, then issues 16
// reads of 512 bytes, half on TC 0 and half on TC 4. A read waits for nothing but its own
// translation, so the PF's reads must send their requests and end within ISO_BOUND.
task automatic test_store_nonposted_room();
  localparam int READS_PER_FUNC = 28;
  int holders[$];
  fdl_tb_txn held_reads[$];
  fdl_tb_txn pf_reads[$];
  longint issued_at;
  holders = '{1, 2};
  room_bring_up(8);
  store_no_shared_pool();
  set_backpressure(0, 2);
  foreach (holders[i]) void'(iso_add(DEV, 1, holders[i], 0, 0, 128, 128, 128, 48, 2, 8 + 8 * i));

  fork
    iso_generate(DEV);
    begin
      bit open;
      int sent;
      wait_cycles(1000);
      room_hold(1);
      wait_cycles(ROOM_HOLD_SETTLE);
      room_check_stopped("store_nonposted_room", holders);
      foreach (holders[i]) iso_stop_func(holders[i], DEV);
      @(posedge clk);

      // Reads behind the held writes
      foreach (holders[i]) begin
        for (int k = 0; k < READS_PER_FUNC; k++) begin
          fdl_tb_txn txn;
          txn = make_txn(DEV, 0, holders[i], 0, 0, 0, 2048, 2048);
          if (txn == null) fail_now("no free host page for a read");
          `ROOM_ISSUE(txn, 32 + 8 * i + k % 8, held_reads);
        end
      end
      issued_at = longint'(cycle);
      do begin
        @(posedge clk);
        open = 0;
        foreach (held_reads[i]) if (!held_reads[i].addr_done) open = 1;
      end while (open && longint'(cycle) < issued_at + longint'(ISO_BOUND));
      wait_cycles(300);
      sent = 0;
      foreach (held_reads[i]) sent += held_reads[i].tlps_on_wire;
      $display("MEASURED store_nonposted_room: %0d reads of functions %p issued, %0d of their %0d requests sent",
               held_reads.size(), holders, sent, 8 * held_reads.size());

      // Reads of the PF on both VCs
      for (int k = 0; k < 16; k++) begin
        fdl_tb_txn txn;
        txn = make_txn(DEV, 0, 0, (k < 8) ? 0 : 4, 0, 0, 512, 512);
        if (txn == null) fail_now("no free host page for a read of the PF");
        `ROOM_ISSUE(txn, 64 + k, pf_reads);
      end
      issued_at = longint'(cycle);
      do begin
        @(posedge clk);
        open = 0;
        foreach (pf_reads[i]) if (!pf_reads[i].resp_done) open = 1;
      end while (open && longint'(cycle) <= issued_at + longint'(ISO_BOUND));
      begin
        int accepted;
        int requests;
        accepted = 0;
        requests = 0;
        foreach (pf_reads[i]) begin
          if (pf_reads[i].addr_done) accepted++;
          requests += pf_reads[i].tlps_on_wire;
        end
        $display("MEASURED store_nonposted_room: s_axi accepted %0d of the %0d PF reads, %0d of their %0d requests sent",
                 accepted, pf_reads.size(), requests, 2 * pf_reads.size());
      end
      room_check_bound("store_nonposted_room reads of the PF", pf_reads);

      room_hold(0);
      wait_cycles(1000);
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held("store_nonposted_room", holders);
endtask

// Fourteen VFs stream strict 128-byte writes on VC0 until the held credits stop them, and
// then each issues four reads of 2 KB on TC 0, 448 requests in all, which wait behind
// their function's writes. The dev's message port then sends a CfgRd of the PF to the
// host, and the host resets VF 3 (idle, code 0), whose CfgWr completion the dev sends
// through the same message and completion path. The PF has nothing queued, so its CfgRd
// must be answered within ISO_BOUND of being taken, and the reset must end within its
// bound.
task automatic test_store_cfg_behind_read();
  localparam int RESET_VF = 3;
  localparam int READS_PER_FUNC = 4;
  int holders[$];
  fdl_tb_txn held_reads[$];
  fdl_tb_cfg_req probe;
  fdl_tb_cfg_req reset_req;
  longint start;
  longint seen_at;
  longint finish;
  int read_time;
  logic [31:0] value;
  for (int f = 1; f < 16; f++) if (f != RESET_VF) holders.push_back(f);
  room_bring_up(16);
  store_no_shared_pool();
  set_backpressure(0, 2);
  cfg_write(DEV, RESET_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(ISO_RESET_CODE));
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  fork
    iso_generate(DEV);
    begin
      bit open;
      int sent;
      longint issued_at;
      wait_cycles(200);
      room_hold(1);

      // Six writes open per VF keeps the bridge's write entries and parking blocks
      // short of their totals, so AW never waits on them
      foreach (holders[i]) void'(iso_add(DEV, 1, holders[i], 0, 0, 128, 128, 128, 6, 4, 8 * i));
      wait_cycles(ROOM_HOLD_SETTLE);
      room_check_stopped("store_cfg_behind_read", holders);
      foreach (holders[i]) iso_stop_func(holders[i], DEV);
      @(posedge clk);

      // Reads behind the held writes
      foreach (holders[i]) begin
        for (int k = 0; k < READS_PER_FUNC; k++) begin
          fdl_tb_txn txn;
          txn = make_txn(DEV, 0, holders[i], 0, 0, 0, 2048, 2048);
          if (txn == null) fail_now("no free host page for a read");
          `ROOM_ISSUE(txn, 128 + 8 * i + k, held_reads);
        end
      end
      issued_at = longint'(cycle);
      do begin
        @(posedge clk);
        open = 0;
        foreach (held_reads[i]) if (!held_reads[i].addr_done) open = 1;
      end while (open && longint'(cycle) < issued_at + longint'(ISO_BOUND));
      wait_cycles(300);
      sent = 0;
      foreach (held_reads[i]) sent += held_reads[i].tlps_on_wire;
      $display("MEASURED store_cfg_behind_read: %0d reads of %0d functions issued, %0d of their %0d requests sent",
               held_reads.size(), holders.size(), sent, 8 * held_reads.size());

      // A CfgRd of the PF from the dev's message port, then the reset of VF 3
      probe = new(0, 0, fdl_tb_cfg_model::REG_ID, '0, 4'hF);
      void'(ref_model.cfg[HOST].read_value(0, fdl_tb_cfg_model::REG_ID, value));
      probe.check_data = 1;
      probe.exp_data = value;
      probe.exp_status = CPL_SC;
      u_dev_msg.push(probe);
      issued_at = longint'(cycle);
      while (probe.t_issue <= 0 && longint'(cycle) < issued_at + longint'(ISO_BOUND))
        @(posedge clk);
      tb_check(probe.t_issue > 0, $sformatf(
               "store_cfg_behind_read: the dev's message port did not take a CfgRd within %0d cycles",
               ISO_BOUND));
      wait_cycles(100);
      room_reset_start(RESET_VF, 0, reset_req, start);
      $display("cycle %0d: CfgRd taken on the dev's msg_tx at %0d, CfgWr reached the dev at %0d",
               cycle, probe.t_issue, start);

      seen_at = -1;
      finish  = -1;
      store_poll_reset(RESET_VF, probe.t_issue + longint'(ISO_BOUND), read_time, seen_at, finish);
      while (!probe.done && longint'(cycle) <= probe.t_issue + longint'(ISO_BOUND)) @(posedge clk);
      $display("MEASURED store_cfg_behind_read: the dev's CfgRd %s", probe.done ?
                   $sformatf("was completed %0d cycles after it was taken",
                             probe.t_done - probe.t_issue) : "had no completion");
      tb_check(probe.done && probe.t_done - probe.t_issue <= longint'(ISO_BOUND), $sformatf(
               "store_cfg_behind_read: the dev's CfgRd of the PF taken on msg_tx at cycle %0d had no completion within %0d cycles",
               probe.t_issue, ISO_BOUND));
      room_check_reset("store_cfg_behind_read", RESET_VF, reset_req, start, read_time, seen_at,
                       finish);

      room_hold(0);
      room_after_reset(RESET_VF, longint'(cycle) + 60000);
      wait_cycles(1000);
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held("store_cfg_behind_read", holders);
endtask

`FDL_TOP_TEST(store_completion_room)
`FDL_TOP_TEST(store_nonposted_room)
`FDL_TOP_TEST(store_cfg_behind_read)
