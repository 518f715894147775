// Translation misses that park write data, and receive and translation state at link down

localparam logic [15:0] REG_PART_P0 = 16'h0024;
localparam logic [15:0] REG_PART_NP0 = 16'h0028;
localparam logic [15:0] REG_PART_CAP = 16'h0034;

// With shared_ids clear, each function keeps to AXI IDs 8 * function to 8 * function + 7.
// With it set, every function draws from IDs 0 to 15.
bit shared_ids = 0;

function automatic logic [AXI_ID_W-1:0] function_id(int func, int count);
  return shared_ids ? AXI_ID_W'(count % 16) : AXI_ID_W'(8 * func + count % 8);
endfunction

// Untranslated requests from every function but skip, in turn
task automatic rotate_others(int side, int skip, int size);
  fdl_tb_txn txn;
  for (int i = 0; !gen_stop[side]; i++) begin
    int func;
    func = (i / 2) % active_funcs;
    if (func == skip) continue;
    txn = (side == DEV) ? make_txn(DEV, i % 2 == 1, func, 0, 0, func, size, 4) :
        make_txn(HOST, i % 2 == 1, 0, 0, 0, func, size, 4);
    if (txn == null) begin
      @(posedge clk);
      continue;
    end
    txn.axi_id = function_id(func, i / (2 * active_funcs) * 2 + i % 2);
    issue(txn);
  end
endtask

// Writes and reads of func, each on a host page it has not used before, so every one
// misses in the translation cache
fdl_tb_txn fresh_writes[$];

task automatic fresh_page_traffic(int func, int gap);
  bit used[longint unsigned];
  fdl_tb_txn txn;
  for (int i = 0; !gen_stop[DEV]; i++) begin
    txn = xlat_txn(i % 2 == 0, func, 256, 12);
    if (txn == null || used.exists(txn.axi_addr >> 12)) begin
      if (txn != null) ref_model.unclaim(txn);
      @(posedge clk);
      continue;
    end
    used[txn.axi_addr>>12] = 1;
    txn.axi_id = function_id(func, i);
    txn.expect_miss = 1;
    txn.budget = 1;
    if (txn.is_write) fresh_writes.push_back(txn);
    issue(txn);
    wait_cycles(gap);
  end
endtask

// One VF misses on every write and read while the host answers slowly and the other
// functions stream. Returns the lowest ratio of the bytes each other function moved to
// those of an equal window before the VF started, and how many were below 90%. The VF's
// strict writes must land in order.
task automatic slow_vf_run(output real worst, output int slowed);
  localparam int VF = 5;
  localparam int WINDOW = 8000;
  longint first_start;
  longint second_start;
  bring_up(8);
  ats_enable(VF);
  cfg_wait(20000);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 256;
  max_outstanding[HOST] = 256;
  relaxed_percent = 0;
  ats_host.delay_low = 300;
  ats_host.delay_high = 400;
  ref_model.answer_before_response = 1;
  fork
    rotate_others(DEV, VF, 256);
    rotate_others(HOST, VF, 256);
    begin
      wait_cycles(3000);
      first_start = longint'(cycle);
      wait_cycles(WINDOW);
      second_start = longint'(cycle) + 1000;
      fork
        fresh_page_traffic(VF, 8);
      join_none
      wait_cycles(1000 + WINDOW);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  wait fork;
  drain(80000);

  slowed = 0;
  worst  = 2.0;
  for (int f = 0; f < 8; f++) begin
    longint without;
    longint during;
    real ratio;
    if (f == VF) continue;
    without = func_bytes(f, first_start, first_start + longint'(WINDOW));
    during = func_bytes(f, second_start, second_start + longint'(WINDOW));
    ratio  = (without == 0) ? 0.0 : real'(during) / real'(without);
    $display("function %0d: %0d bytes without the VF, %0d with it, ratio %0.3f", f, without, during,
             ratio);
    if (ratio < worst) worst = ratio;
    if (ratio < 0.9) slowed++;
  end
  tb_check(fresh_writes.size() >= 16, $sformatf("only %0d VF writes were issued",
                                                fresh_writes.size()));
  for (int i = 1; i < fresh_writes.size(); i++) begin
    tb_check(!fresh_writes[i].landed || !fresh_writes[i-1].landed ||
                 fresh_writes[i].t_landed >= fresh_writes[i-1].t_landed,
             {"VF write landed ahead of an earlier one: ", fresh_writes[i].describe()});
  end
endtask

// Every function on AXI IDs of its own, so the others must keep 90% of their bytes
task automatic test_ats_slow_vf();
  real worst;
  int  slowed;
  shared_ids = 0;
  slow_vf_run(worst, slowed);
  $display("MEASURED ats_slow_vf: lowest throughput ratio %0.3f, %0d VF writes", worst,
           fresh_writes.size());
  tb_check(slowed == 0, $sformatf("%0d functions moved less than 90%% of their bytes", slowed));
  ats_finish(20000);
endtask

// 32 translation requests outstanding from requests that are all still waiting, with
// more misses behind them, and no slot orphaned by a reset
task automatic test_ats_live_outstanding();
  fdl_tb_txn waiting[$];
  ats_bring_up(48, 48);
  max_outstanding[DEV] = 64;
  ats_host.hold_all = 1;
  for (int i = 0; i < 40; i++) begin
    fdl_tb_txn txn;
    txn = xlat_txn(i % 3 == 0, i, 256, 12);
    if (txn == null) fail_now("no free host page");
    txn.axi_id = AXI_ID_W'(i);
    waiting.push_back(txn);
    issue(txn);
  end
  wait_idle_requests(NUM_ATS_TAGS, 6000);
  wait_cycles(1500);
  $display("MEASURED ats_live_outstanding: %0d translation requests held by the host",
           ats_host.held_count());
  tb_check(ats_host.held_count() == NUM_ATS_TAGS, $sformatf(
           "%0d translation requests outstanding for 40 waiting misses, %0d expected",
           ats_host.held_count(), NUM_ATS_TAGS));
  foreach (waiting[i]) begin
    tb_check(!waiting[i].resp_done, {"request finished without its translation: ",
                                     waiting[i].describe()});
  end
  ats_host.hold_all = 0;
  drain(40000);
  tb_check(ats_host.requests == 40, $sformatf("%0d translation requests for 40 pages",
                                              ats_host.requests));
  ats_finish(20000);
endtask

// Parks writes of func behind held translations, then returns them
task automatic park_writes(int func, int count, ref fdl_tb_txn parked[$]);
  ats_host.hold_all = 1;
  for (int i = 0; i < count; i++) begin
    fdl_tb_txn txn;
    txn = xlat_txn(1, func, 512, 12);
    if (txn == null) fail_now("no free host page");
    txn.axi_id = AXI_ID_W'(i);
    parked.push_back(txn);
    issue(txn);
  end
  wait_idle_requests(count, 6000);
  wait_cycles(200);
  foreach (parked[i]) begin
    tb_check(parked[i].tlps_on_wire == 0 && !parked[i].resp_done,
             {"write not parked: ", parked[i].describe()});
  end
endtask

// A write of another function that does not translate goes by the parked ones
task automatic write_passes(int func);
  fdl_tb_txn txn;
  int waited;
  txn = make_txn(DEV, 1, func, 0, 0, 0, 512, 4);
  issue(txn);
  waited = 0;
  while (!txn.resp_done && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  tb_check(txn.resp_done, "a write of a function without translation waited behind parked writes");
endtask

// The function of parked writes is reset: they end SLVERR and never land
task automatic test_ats_parked_reset();
  localparam int VF = 2;
  fdl_tb_txn parked[$];
  longint start;
  longint finish;
  int read_time;
  // The reset value's timeout (code 6) keeps the held translations from timing out
  ats_bring_up(4, 3);
  apb_read_time(DEV, read_time);
  park_writes(VF, 4, parked);
  write_passes(3);

  foreach (parked[i]) parked[i].expect_slverr = 1;
  func_reset_start(DEV, VF, 4'd6, start);
  func_reset_wait(DEV, VF, read_time, 80000, finish);
  $display("MEASURED ats_parked_reset: reset %0d cycles (bound %0d)", finish - start,
           (1 << 16) + 512);
  tb_check(finish >= 0 && finish - start <= (1 << 16) + 512, $sformatf(
           "VF reset with parked writes took %0d cycles, bound %0d", finish - start,
           (1 << 16) + 512));
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(10000);
  ats_host.hold_all = 0;
  drain(40000);
  foreach (parked[i]) begin
    tb_check(parked[i].resp_done && parked[i].resp == AXI_RESP_SLVERR && parked[i].tlps_on_wire == 0,
             {"parked write of the reset function not dropped: ", parked[i].describe()});
  end
  both_sides(60, 4, 1024, 1);
  drain(40000);
  ats_finish(20000);
endtask

// Link down with parked writes: they end SLVERR and never land
task automatic test_ats_parked_link_down();
  fdl_tb_txn parked[$];
  ats_bring_up(4, 2);
  park_writes(1, 4, parked);

  foreach (parked[i]) parked[i].expect_slverr = 1;
  ref_model.disrupt();
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  ats_host.discard_invalidations(-1);
  u_phy.link_request = 0;
  wait_cycles(200);
  ats_host.hold_all = 0;
  u_phy.link_request = 1;
  wait_link_up(20000);
  wait_cycles(500);
  drain(40000);
  ref_model.disrupted = 0;
  foreach (parked[i]) begin
    tb_check(parked[i].resp_done && parked[i].resp == AXI_RESP_SLVERR && parked[i].tlps_on_wire == 0,
             {"parked write not dropped at link down: ", parked[i].describe()});
  end
  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask

// The host invalidates the page of a parked write while its translation request is out.
// The answer to that request is not used, the write asks again and lands, and the
// invalidation completes.
task automatic test_ats_parked_inv();
  fdl_tb_txn parked[$];
  fdl_tb_inv inv;
  ats_bring_up(4, 2);
  park_writes(0, 1, parked);
  inv_send(0, parked[0].axi_addr & ~64'hFFF, 12, inv);
  wait_cycles(400);
  ats_host.hold_all = 0;
  inv_wait(inv, 20000);
  drain(40000);
  tb_check(parked[0].resp_done && parked[0].resp == AXI_RESP_OKAY && parked[0].landed,
           {"parked write did not land after the invalidation: ", parked[0].describe()});
  tb_check(page_requests(parked[0]) >= 2, $sformatf(
           "%0d translation requests for the parked write, the first answer must not be used",
           page_requests(parked[0])));
  write_passes(3);
  ats_finish(20000);
endtask

// A function reset with one of its reads waiting behind another function's miss on the
// same ARID must still end within its bound
task automatic test_ats_reset_behind_arid();
  localparam int VF = 2;
  fdl_tb_txn held;
  fdl_tb_txn behind;
  longint start;
  longint finish;
  int read_time;
  ats_bring_up(4, 4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  held = xlat_txn(0, 1, 512, 12);
  held.axi_id = AXI_ID_W'(5);
  ats_host.hold_page[page_key(held)] = 1;
  issue(held);
  wait_requests(held, 1, 4000);
  behind = xlat_txn(0, VF, 256, 30);
  behind.axi_id = AXI_ID_W'(5);
  behind.expect_slverr = 1;
  issue(behind);
  wait_cycles(200);

  func_reset_start(DEV, VF, 4'd0, start);
  func_reset_wait(DEV, VF, read_time, 40000, finish);
  $display("MEASURED ats_reset_behind_arid: reset %0d cycles (bound %0d)", finish - start,
           1024 + 512);
  tb_check(finish >= 0 && finish - start <= 1024 + 512, $sformatf(
           "VF reset with a read behind another function's miss took %0d cycles, bound %0d",
           finish - start, 1024 + 512));
  tb_check(!behind.resp_done, "the read returned ahead of an earlier read of its ARID");
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(10000);
  ats_host.hold_page.delete(page_key(held));
  drain(40000);
  tb_check(behind.resp_done && behind.slverr_beats == behind.beats,
           {"read of the reset function not answered SLVERR: ", behind.describe()});
  ats_finish(20000);
endtask

// Host writes of 512 bytes into the dev, each over three flits, cut by link downs at
// spread points. A TLP open in the receive buffer is dropped and logged as malformed,
// and the traffic afterwards goes on.
task automatic test_rx_cut_link_down();
  logic [31:0] status;
  bit malformed;
  bring_up(4);
  set_backpressure(0, 2);
  write_percent = 100;
  max_outstanding[HOST] = 24;
  for (int round = 0; round < 6; round++) begin
    gen_stop[HOST] = 0;
    fork
      traffic(HOST, 100000, 512, 512, 4);
      begin
        wait_cycles(300 + 97 * round);
        gen_stop[HOST] = 1;
        ref_model.disrupt();
        ref_model.link_up[DEV] = 0;
        ref_model.link_up[HOST] = 0;
        u_phy.link_request = 0;
        wait_cycles(200);
        u_phy.link_request = 1;
      end
    join
    wait_link_up(20000);
    wait_cycles(500);
    drain(60000);
    ref_model.disrupted = 0;
  end

  apb_read(DEV, 16'h0048, status);
  malformed = status[5'(ERR_MALFORMED)];
  for (int f = 0; f < 4; f++) begin
    apb_read(DEV, REG_FUNC_ERR + 16'(4 * f), status);
    if (status[5'(ERR_MALFORMED)]) malformed = 1;
  end
  $display("MEASURED rx_cut_link_down: a cut TLP %s logged", malformed ? "was" : "was not");
  tb_check(malformed, "no TLP cut off by a link down was logged as malformed");
  gen_stop[HOST] = 0;
  write_percent = 50;
  both_sides(200, 4, 1024, 1);
  drain(60000);
endtask

// A translation request and an invalidation completion held back by credits when the
// link goes down are never sent in the next session
task automatic test_ats_link_down_pending();
  fdl_tb_txn miss;
  fdl_tb_inv inv;
  fdl_tb_txn first;
  int requests_before;
  int completed_before;
  ats_bring_up(4, 2);

  // The translation of function 1's page is cached, so its invalidation has work to do
  first = xlat_txn(1, 1, 256, 12);
  issue(first);
  drain(20000);

  // The host keeps two posted and two non-posted VC0 headers and lends nothing, then
  // stops taking reads and writes, so both classes run out at the dev
  apb_write(HOST, REG_PART_P0, 32'h0008_0002);
  apb_write(HOST, REG_PART_NP0, 32'h0002_0002);
  apb_write(HOST, REG_PART_CAP, 32'h0000_0000);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  wait_cycles(200);
  u_host_mem.stall_reads = 1;
  u_host_mem.stall_writes = 1;
  tc_max = 0;
  max_outstanding[DEV] = 128;
  fork
    begin
      for (int i = 0; i < 100; i++) begin
        fdl_tb_txn txn;
        txn = make_txn(DEV, i % 2 == 1, 2 + (i / 2) % 2, 0, 0, 0, 64, 64);
        if (txn != null) issue(txn);
      end
    end
  join
  wait_cycles(2000);

  requests_before = ats_host.requests;
  miss = xlat_txn(0, 0, 256, 12);
  miss.expect_slverr = 1;
  issue(miss);
  inv_send(1, first.axi_addr & ~64'hFFF, 12, inv);
  wait_cycles(1500);
  tb_check(ats_host.requests == requests_before,
           "the translation request was sent although the non-posted credits were used up");
  tb_check(!inv.done, "the invalidation completed although the posted credits were used up");

  ref_model.disrupt();
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  ats_host.discard_invalidations(-1);
  requests_before = ats_host.requests;
  completed_before = ats_host.inv_completed;
  u_phy.link_request = 0;
  wait_cycles(200);
  u_host_mem.stall_reads = 0;
  u_host_mem.stall_writes = 0;
  u_phy.link_request = 1;
  wait_link_up(20000);
  wait_cycles(3000);
  $display("MEASURED ats_link_down_pending: %0d translation requests and %0d invalidation completions after link up",
           ats_host.requests - requests_before, ats_host.inv_completed - completed_before);
  tb_check(ats_host.requests == requests_before,
           "a translation request from before the link down was sent after link up");
  tb_check(ats_host.inv_completed == completed_before,
           "an invalidation completion from before the link down was sent after link up");
  drain(40000);
  ref_model.disrupted = 0;

  // Reads held at the host memory across the link down
  $display("MEASURED ats_link_down_pending: %0d far reads accepted after their read ended",
           ref_model.late_ars);
  tb_check(ref_model.late_ars > 0, "no read held on m_axi across the link down was accepted later");
  tb_check(u_host_mem.r_pending.size() == 0 && !u_host_mem.r_busy,
           "host m_axi left read data of a held read untaken");
  apb_write(HOST, REG_PART_P0, 32'h0018_0030);
  apb_write(HOST, REG_PART_NP0, 32'h0008_0030);
  apb_write(HOST, REG_PART_CAP, 32'h00C0_00C0);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  wait_cycles(500);
  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask
