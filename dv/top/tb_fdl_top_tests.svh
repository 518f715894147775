// Top-level tests, selected with +test=NAME

// Both sides at once, count requests each, sizes in bytes
task automatic both_sides(int count, int size_low, int size_high, int align);
  fork
    traffic(DEV, count, size_low, size_high, align);
    traffic(HOST, count, size_low, size_high, align);
  join
endtask

// Link up, then configuration space of both instances read back
task automatic test_link_config();
  reset_all();
  wait_link_up(5000);
  active_funcs = 64;

  // Before VFs exist
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_ID);
  cfg_read(DEV, 1, fdl_tb_cfg_model::REG_ID);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_DEVCTL);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_TOTAL);
  cfg_read(DEV, 0, 'h030);
  cfg_read(HOST, 0, fdl_tb_cfg_model::REG_ID);
  cfg_wait(10000);

  // BAR size probes
  cfg_write(DEV, 0, fdl_tb_cfg_model::REG_BAR0_LO, 32'hFFFF_FFFF);
  cfg_write(DEV, 0, fdl_tb_cfg_model::REG_VF_BAR0_LO, 32'hFFFF_FFFF);
  cfg_wait(10000);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_BAR0_LO);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_VF_BAR0_LO);
  cfg_wait(10000);

  // Eight VFs first, then every VF
  cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF, 32'd8);
  cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_CTL, 32'd1);
  cfg_wait(10000);
  cfg_read(DEV, 8, fdl_tb_cfg_model::REG_ID);
  cfg_read(DEV, 9, fdl_tb_cfg_model::REG_ID);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF);
  cfg_write(DEV, 3, fdl_tb_cfg_model::REG_DEVCTL, 32'h3);
  cfg_access(DEV, 1, 2, fdl_tb_cfg_model::REG_COMMAND, 32'h0000_0602, 4'h1, 0);
  cfg_wait(10000);
  cfg_read(DEV, 3, fdl_tb_cfg_model::REG_DEVCTL);
  cfg_read(DEV, 2, fdl_tb_cfg_model::REG_COMMAND);
  cfg_wait(10000);

  configure(DEV, 64);
  configure(HOST, 64);
  for (int f = 0; f < 64; f++) begin
    cfg_read(DEV, f, fdl_tb_cfg_model::REG_ID);
    cfg_read(DEV, f, fdl_tb_cfg_model::REG_COMMAND);
  end
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_BAR0_LO);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_BAR0_HI);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_VF_BAR0_HI);
  cfg_read(HOST, 0, fdl_tb_cfg_model::REG_BAR0_LO);
  cfg_read(HOST, 63, fdl_tb_cfg_model::REG_ID);
  cfg_wait(40000);

  // Every function moves a little data each way
  for (int f = 0; f < 64; f++) begin
    fdl_tb_txn txn;
    txn = make_txn(DEV, 1, f, 0, 0, 0, 64, 4);
    issue(txn);
    txn = make_txn(HOST, 1, 0, 0, 0, f, 64, 4);
    issue(txn);
  end
  drain(40000);
  write_percent = 0;
  both_sides(64, 4, 256, 1);
  drain(40000);
endtask

// DMA writes and reads of 4 bytes to 4 KB across functions and TCs
task automatic test_dma();
  bring_up(8);
  write_percent = 50;
  traffic(DEV, 400, 4, 4096, 1);
  drain(60000);
endtask

// Host MMIO into the device BARs, with configuration reads mixed in
task automatic test_mmio();
  bring_up(8);
  write_percent = 60;
  fork
    traffic(HOST, 300, 4, 1024, 1);
    begin
      for (int i = 0; i < 40; i++) begin
        cfg_read(DEV, i % 8, fdl_tb_cfg_model::REG_COMMAND);
        cfg_read(DEV, i % 8, fdl_tb_cfg_model::REG_ID);
        wait_cycles(100);
      end
    end
  join
  drain(60000);
endtask

// Write then read of the same page, strict chains to one address, and
// completions racing host writes of their completer
task automatic test_ordering();
  bring_up(4);
  u_dev_mem.b_delay_max  = 200;
  u_host_mem.b_delay_max = 60;
  for (int round = 0; round < 60; round++) begin
    fdl_tb_txn first;
    fdl_tb_txn second;
    fdl_tb_txn read;
    int func;
    int tc;
    int size;
    func = rng.range(0, 3);
    tc = rng.range(0, 1);
    size = rng.range(4, 1024);
    first = make_txn(DEV, 1, func, tc, 0, 0, size, 1);
    if (first == null) begin
      drain(40000);
      continue;
    end
    issue(first);

    // A second strict write over the same bytes must land after the first
    second = new(DEV, 1);
    second.set_write_range(first.addr, first.nbytes);
    second.wdata = new[first.nbytes];
    foreach (second.wdata[i]) second.wdata[i] = 8'(rng.next32());
    second.axi_id = AXI_ID_W'(rng.range(0, 15));
    second.func = func;
    second.tc = tc;
    issue(second);

    // The read goes out once both writes have their B response
    fork
      begin
        int waited;
        waited = 0;
        while (!(first.resp_done && second.resp_done) && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        read = new(DEV, 0);
        read.set_read_range(first.addr, first.nbytes);
        read.axi_id = AXI_ID_W'(rng.range(0, 15));
        read.func = func;
        read.tc = tc;
        issue(read);
      end
      begin
        fdl_tb_txn mmio;
        mmio = make_txn(HOST, 1, 0, tc, 0, func, rng.range(64, 512), 4);
        if (mmio != null) issue(mmio);
      end
    join
    if (round % 8 == 7) drain(40000);
  end
  drain(60000);
endtask

// The host stops taking writes until the device runs out of credits
task automatic test_credit_stall();
  bring_up(4);
  write_percent = 100;
  relaxed_percent = 0;
  max_outstanding[DEV] = 64;
  u_host_mem.stall_writes = 1;
  fork
    traffic(DEV, 200, 256, 512, 128);
    begin
      wait_cycles(4000);
      tb_check(link_mon[DEV].dedicated_exhausted, "posted credits never ran out during the stall");
      tb_check(u_host_mem.writes_done == 0, "host memory took writes while stalled");
      u_host_mem.stall_writes = 0;
    end
  join
  drain(80000);
endtask

// As above, with reads in the mix, until the shared pool is borrowed
task automatic test_shared_pool();
  bring_up(4);
  write_percent = 80;
  max_outstanding[DEV] = 64;

  // With translation on, writes that wait for a translation would use up a shared
  // budget, and too few TLPs would reach the stalled host to need the pool
  budget_by_translation = 1;
  u_host_mem.stall_writes = 1;
  u_host_mem.stall_reads = 1;
  fork
    traffic(DEV, 200, 128, 512, 4);
    begin
      wait_cycles(4000);
      tb_check(link_mon[DEV].shared_limit_max > 0, "the host advertised no shared credits");
      tb_check(link_mon[DEV].shared_used, "no TLP borrowed from the shared pool");
      u_host_mem.stall_writes = 0;
      u_host_mem.stall_reads  = 0;
    end
  join
  drain(80000);
endtask

// Random stalls on every port
task automatic test_backpressure();
  bring_up(4);
  set_backpressure(50, 60);
  write_percent = 50;
  fork
    both_sides(150, 4, 2048, 1);
    begin
      for (int i = 0; i < 20; i++) begin
        cfg_read(DEV, i % 4, fdl_tb_cfg_model::REG_ID);
        cfg_read(HOST, i % 4, fdl_tb_cfg_model::REG_COMMAND);
        wait_cycles(200);
      end
    end
  join
  drain(100000);
endtask

// Flagged but intact groups are only counted
task automatic test_fec_correctable();
  bring_up(4);
  u_phy.rate[DEV][0]  = 500;
  u_phy.rate[HOST][0] = 500;
  for (int i = 0; i < 4; i++) begin
    u_phy.inject(DEV, 0, i % 3, 20);
    u_phy.inject(HOST, 0, i % 3, 20);
  end
  both_sides(150, 4, 1024, 1);
  drain(60000);
  tb_check(u_phy.injected[DEV][0] > 0 && u_phy.injected[HOST][0] > 0,
           "no corrected groups injected");
  tb_check(link_mon[DEV].replay_flits == 0 && link_mon[HOST].replay_flits == 0,
           "corrected groups caused replay");
  tb_check(
      link_mon[DEV].snak_count + link_mon[DEV].gbn_count + link_mon[HOST].snak_count +
           link_mon[HOST].gbn_count == 0,
      "corrected groups caused a nak");
  check_counters(1, 0);
endtask

task automatic check_gaps(int from_side, int expected);
  int bound;
  bound = 2 * u_phy.latency + 40;
  tb_check(u_phy.gaps[from_side].size() == expected, $sformatf(
           "%0d replacements of bad %s flits seen, %0d expected",
           u_phy.gaps[from_side].size(),
           side_name(
               from_side
           ),
           expected
           ));
  for (int i = 0; i < u_phy.gaps[from_side].size(); i++) begin
    tb_check(u_phy.gaps[from_side][i] <= bound, $sformatf(
             "receive gap %0d cycles after a bad %s flit, bound %0d",
             u_phy.gaps[from_side][i],
             side_name(
                 from_side
             ),
             bound
             ));
  end
endtask

// Bad flits, one kind at a time, each replaced before the next; then two in
// one window
task automatic fec_bad_flits(int kind);
  bring_up(4);
  for (int i = 0; i < 3; i++) begin
    u_phy.inject(DEV, kind, i % 3, 150);
    u_phy.inject(HOST, kind, (i + 1) % 3, 150);
  end
  both_sides(300, 256, 2048, 1);
  drain(60000);
  tb_check(u_phy.injected[DEV][kind] == 3 && u_phy.injected[HOST][kind] == 3,
           "not every planned bad flit was injected");
  check_gaps(DEV, 3);
  check_gaps(HOST, 3);
  tb_check(link_mon[HOST].snak_count >= 3 && link_mon[DEV].snak_count >= 3,
           "a bad flit caused no selective nak");
  tb_check(link_mon[HOST].gbn_count == 0 && link_mon[DEV].gbn_count == 0,
           "a single bad flit caused go-back-N");

  // Two bad flits in one window fall back to go-back-N without a retrain
  u_phy.inject(DEV, kind, 0, 10);
  u_phy.inject(DEV, kind, 1, 1);
  both_sides(100, 64, 1024, 1);
  drain(60000);
  tb_check(u_phy.retrains == 0, "bad flits led to a retrain");
  check_counters(0, kind == 2);
endtask

task automatic test_fec_uncorrectable();
  fec_bad_flits(1);
endtask

task automatic test_fec_miscorrect();
  fec_bad_flits(2);
endtask

// One bad flit under sustained writes
task automatic test_replay_gap();
  bring_up(8);
  set_backpressure(0, 2);
  write_percent = 100;
  relaxed_percent = 0;
  tc_max = 0;
  max_outstanding[DEV] = 64;
  u_phy.inject(DEV, 1, 1, 400);
  traffic(DEV, 600, 512, 512, 512);
  drain(60000);
  check_gaps(DEV, 1);
  if (u_phy.gaps[DEV].size() > 0) begin
    $display("MEASURED replay_gap: %0d cycles (bound %0d)", u_phy.gaps[DEV][0],
             2 * u_phy.latency + 40);
  end
  tb_check(link_mon[DEV].replay_flits == 1, $sformatf(
           "%0d flits replayed for one bad flit", link_mon[DEV].replay_flits));
  tb_check(link_mon[HOST].gbn_count == 0, "one bad flit caused go-back-N");
endtask

// Saturating random writes and reads of 64 to 512 bytes from both sides
task automatic test_efficiency();
  bring_up(8);
  set_backpressure(0, 2);
  write_percent = 50;
  max_outstanding[DEV] = 256;
  max_outstanding[HOST] = 256;

  // Requests that wait for a translation must not hold the budget of the others
  budget_by_translation = 1;
  link_mon[DEV].filler_check = 1;
  link_mon[HOST].filler_check = 1;
  fork
    both_sides(100000, 64, 512, 4);
    begin
      wait_cycles(3000);
      link_mon[DEV].start_window();
      link_mon[HOST].start_window();
      wait_cycles(8000);
      link_mon[DEV].measuring = 0;
      link_mon[HOST].measuring = 0;
      gen_stop[DEV] = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(60000);
  for (int s = 0; s < 2; s++) begin
    $display("%s", link_mon[s].filler_summary());
    $display("MEASURED efficiency %s->%s: %0.2f%% of TLP space over %0d slots (%0d NOP flits)",
             side_name(s), side_name(1 - s), 100.0 * link_mon[s].efficiency(),
             link_mon[s].window_slots, link_mon[s].window_nop);
    tb_check(
        link_mon[s].efficiency() >= 0.97, $sformatf(
        "%s TLP-space efficiency %0.2f%% below 97%%", side_name(s), 100.0 * link_mon[s].efficiency()
        ));
  end
endtask

// 512-byte writes for 20,000 cycles
task automatic test_sustained_write();
  bring_up(8);
  set_backpressure(0, 2);
  write_percent = 100;
  relaxed_percent = 0;
  max_outstanding[DEV] = 128;
  budget_by_translation = 1;
  link_mon[DEV].filler_check = 1;
  fork
    traffic(DEV, 100000, 512, 512, 512);
    begin
      wait_cycles(2000);
      link_mon[DEV].start_window();
      u_dev_dma.measuring = 1;
      wait_cycles(20000);
      link_mon[DEV].measuring = 0;
      u_dev_dma.measuring = 0;
      gen_stop[DEV] = 1;
    end
  join
  drain(60000);
  $display("%s", link_mon[DEV].filler_summary());
  $display("dev s_axi took W on %0d of %0d cycles with WVALID high", u_dev_dma.w_taken,
           u_dev_dma.w_offered);
  $display("MEASURED sustained 512-byte writes: %0.2f%% of TLP space over %0d slots",
           100.0 * link_mon[DEV].efficiency(), link_mon[DEV].window_slots);
  tb_check(link_mon[DEV].efficiency() >= 0.95, $sformatf(
           "sustained write efficiency %0.2f%% below 95%%", 100.0 * link_mon[DEV].efficiency()));
endtask

// Unsupported bursts, a function without bus master, and memory errors
task automatic test_dma_errors();
  fdl_tb_txn txn;
  longint unsigned error_page;
  bring_up(4);

  txn = make_txn(DEV, 1, 0, 0, 0, 0, 256, 128);
  txn.burst = 2'b00;
  issue(txn);
  txn = make_txn(DEV, 0, 1, 0, 0, 0, 256, 128);
  txn.burst = 2'b10;
  issue(txn);
  txn = make_txn(DEV, 0, 1, 0, 0, 0, 256, 128);
  txn.size = 3'd6;
  issue(txn);
  txn = make_txn(DEV, 1, 2, 0, 0, 0, 256, 128);
  txn.strb_override.push_back({{64{1'b1}}, {32{1'b0}}, {32{1'b1}}});
  txn.strb_override.push_back({128{1'b1}});
  issue(txn);
  txn = make_txn(DEV, 1, 2, 0, 0, 0, 64, 1);
  txn.set_write_range((txn.addr & ~64'hFFF) + 4096 - 64, 192);
  txn.wdata = new[192];
  issue(txn);
  txn = make_txn(DEV, 1, 6, 0, 0, 0, 64, 4);
  issue(txn);
  txn = make_txn(DEV, 0, 7, 0, 0, 0, 64, 4);
  issue(txn);
  drain(20000);

  // Host memory answers SLVERR on one page and DECERR on another
  for (int kind = 0; kind < 2; kind++) begin
    txn = make_txn(DEV, 0, 1, 0, 0, 0, 512, 256);
    error_page = txn.addr & ~64'hFFF;
    ref_model.pages[error_page>>12].retired = 1;
    u_host_mem.error_regions.push_back('{error_page, error_page + 4096,
                                       kind == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
    txn.must_err_beat = new[txn.beats];
    foreach (txn.must_err_beat[b]) txn.must_err_beat[b] = 1;
    issue(txn);
  end
  drain(20000);
  txn = make_txn(DEV, 1, 3, 0, 0, 0, 300, 4);
  ref_model.pages[txn.addr>>12].retired = 1;
  u_host_mem.error_regions.push_back('{txn.addr & ~64'hFFF, (txn.addr & ~64'hFFF) + 4096,
                                     AXI_RESP_SLVERR});
  issue(txn);
  traffic(DEV, 50, 4, 1024, 1);
  drain(40000);

  // Each failure is logged on its function
  begin
    logic [31:0] status;
    apb_read(DEV, REG_FUNC_ERR + 16'd0, status);
    tb_check(status[5'(ERR_AXI_SUB_BURST)], "FIXED burst not logged on dev function 0");
    apb_read(DEV, REG_FUNC_ERR + 16'd4, status);
    tb_check(status[5'(ERR_AXI_SUB_BURST)], "WRAP or narrow burst not logged on dev function 1");
    tb_check(status[5'(ERR_CPL_STATUS)], "error completion not logged on dev function 1");
    apb_read(DEV, REG_FUNC_ERR + 16'd8, status);
    tb_check(status[5'(ERR_AXI_SUB_BURST)], "sparse strobes not logged on dev function 2");
    apb_read(HOST, REG_FUNC_ERR + 16'd0, status);
    tb_check(status[5'(ERR_AXI_MGR_RESP)], "host memory errors not logged on host function 0");
  end
endtask

// Core reset of one side under traffic, then an access on every port in its first cycle
task automatic core_reset_test(int side);
  fdl_tb_cfg_req request;
  logic [31:0] rdata;
  logic slverr;
  bit completed;
  bring_up(4);
  fork
    both_sides(150, 4, 1024, 1);
    begin
      wait_cycles(1500);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
      core_reset_begin(side);
      wait_cycles(20);
      if (side == DEV) u_dev_apb.access(0, 16'h0000, '0, rdata, slverr, completed);
      else u_host_apb.access(0, 16'h0000, '0, rdata, slverr, completed);
      tb_check(completed && slverr && rdata == 0,
               "APB access during core reset did not end with PSLVERR and zero data");
      core_reset_release(side, request);
    end
  join
  cfg_wait(20000);
  wait_link_up(20000);
  wait_cycles(500);
  ref_model.disrupted = 0;
  configure(side, 4);
  gen_stop[DEV]  = 0;
  gen_stop[HOST] = 0;
  both_sides(100, 4, 1024, 1);
  drain(60000);
endtask

task automatic test_reset_dev_core();
  core_reset_test(DEV);
endtask

task automatic test_reset_host_core();
  core_reset_test(HOST);
endtask

// APB reset alone leaves the core and its traffic untouched
task automatic test_reset_apb();
  logic [31:0] rdata;
  logic slverr;
  bit completed;
  bring_up(4);
  fork
    both_sides(150, 4, 1024, 1);
    for (int side = 0; side < 2; side++) begin
      wait_cycles(600);
      @(posedge pclk);
      #700;
      preset_n[side] = 1'b0;
      repeat (10) @(posedge pclk);
      preset_n[side] <= 1'b1;
      if (side == DEV) u_dev_apb.access(0, REG_ID, '0, rdata, slverr, completed);
      else u_host_apb.access(0, REG_ID, '0, rdata, slverr, completed);
      tb_check(completed && !slverr && rdata == BLOCK_ID,
               "APB access in the first cycle after APB reset did not read the ID");
    end
  join
  drain(60000);
endtask

// Link down and up under traffic; configuration survives
task automatic test_link_down();
  fdl_tb_txn first;
  bring_up(4);
  fork
    both_sides(150, 4, 1024, 1);
    begin
      wait_cycles(1500);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
      ref_model.disrupt();
      ref_model.link_up[DEV] = 0;
      ref_model.link_up[HOST] = 0;
      u_phy.link_request = 0;
      wait_cycles(200);
      u_phy.link_request = 1;
      while (phy_link_up[DEV] !== 1'b1) @(posedge clk);
      first = make_txn(DEV, 1, 1, 0, 0, 0, 128, 4);
      first.expect_slverr = !ref_model.checked_after_translation(first);
      ref_model.register(first);
      first.slverr_ok = !first.expect_slverr;
      first.landing_optional = 0;
      u_dev_dma.push(first);
    end
  join
  wait_link_up(20000);
  wait_cycles(500);
  ref_model.disrupted = 0;
  gen_stop[DEV] = 0;
  gen_stop[HOST] = 0;
  both_sides(100, 4, 1024, 1);
  drain(60000);
  for (int s = 0; s < 2; s++) begin
    for (int f = 0; f < 4; f++) cfg_read(s, f, fdl_tb_cfg_model::REG_COMMAND);
  end
  cfg_wait(20000);
endtask

// Link down, then small dev writes offered back to back from before the PHY reports
// the link up until well after credit initialization, so that s_axi sees a request in
// the first cycle of the block's own link state Up. Requests around link up may end
// either way, and those offered afterwards are checked in full.
task automatic test_link_up_first_cycle();
  fdl_tb_txn txn;
  bring_up(4);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 256;
  both_sides(100, 4, 1024, 1);
  drain(60000);

  ref_model.disrupt();
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  u_phy.link_request = 0;
  wait_cycles(200);
  u_phy.link_request = 1;

  // Every request around link up retires its page, so the offers start only once credit
  // initialization has begun, and go to the PF, whose BAR has the most pages
`ifndef FDL_GATE_LEVEL
  while (dev.u_top.u_link_ctrl.link_state_o != LINK_INIT) @(posedge clk);
`else
  fail_now("link_up_first_cycle reads the link state inside the block, which the netlist does not keep");
`endif
  dev_offer_at_up = 0;
  dev_up_cycles = 0;
  while (dev_up_cycles < 16) begin
    if (u_dev_dma.aw_queue.size() < 2) begin
      txn = make_txn(DEV, 1, traffic_rng[DEV].range(0, 3), 0, 0, 0, 64, 64);
      if (txn != null) issue(txn);
    end
    @(posedge clk);
  end
  tb_check(dev_offer_at_up, "no request on s_axi in the first cycle of link up");
  wait_link_up(20000);
  drain(60000);
  ref_model.disrupted = 0;
  both_sides(100, 4, 1024, 1);
  drain(60000);
endtask

// Function reset of one VF under traffic from the others
task automatic test_func_reset();
  localparam int VF = 2;
  fdl_tb_cfg_req poll;
  fdl_tb_txn txn;
  longint start;
  longint finish;
  int bound;
  bring_up(4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  fork
    both_sides(200, 4, 1024, 1);
    begin
      wait_cycles(1500);
      ref_model.func_disrupt(DEV, VF);
      start = longint'(cycle);
      cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h8000);
      cfg_wait(10000);

      // Requests to a function in reset are answered UR until it ends
      finish = -1;
      while (finish < 0 && longint'(cycle) - start < 20000) begin
        poll = new(0, VF, fdl_tb_cfg_model::REG_ID, '0, 4'hF);
        poll.status_any = 1;
        u_host_msg.push(poll);
        while (!poll.done) @(posedge clk);
        if (poll.status == CPL_SC) finish = longint'(cycle);
        else wait_cycles(32);
      end
      bound = 1024 + 512 + 600;
      $display("MEASURED function reset: %0d cycles from request to first answer", finish - start);
      tb_check(finish >= 0 && finish - start <= longint'(bound), $sformatf(
               "VF reset took %0d cycles, bound %0d", finish - start, bound));
      ref_model.cfg[DEV].reset_function(VF);
      ref_model.unsure[DEV][VF] = 0;
    end
  join
  drain(60000);

  // The VF is back at its reset values
  cfg_read(DEV, VF, fdl_tb_cfg_model::REG_COMMAND);
  cfg_read(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL);
  cfg_wait(10000);
  txn = make_txn(DEV, 1, VF, 0, 0, 0, 256, 4);
  issue(txn);
  txn = make_txn(DEV, 0, VF, 0, 0, 0, 256, 4);
  issue(txn);
  txn = make_txn(HOST, 0, 0, 0, 0, VF, 256, 4);
  issue(txn);
  drain(20000);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(10000);
  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask

// Register reset values and access rules, then the event counters
task automatic test_apb_regs();
  bring_up(4);
  for (int s = 0; s < 2; s++) begin
    apb_expect(s, REG_ID, BLOCK_ID, 1'b0);
    apb_expect(s, 16'h0004, 32'h0000_0100, 1'b0);
    apb_expect(s, 16'h000C, 32'h0000_0002, 1'b0);
    apb_expect(s, 16'h0010, 32'h0000_00F0, 1'b0);
    apb_expect(s, 16'h0014, 32'h0000_1014, 1'b0);
    apb_expect(s, 16'h0020, 32'h00C0_00C0, 1'b0);
    apb_expect(s, 16'h0024, 32'h0018_0030, 1'b0);
    apb_expect(s, 16'h0028, 32'h0008_0030, 1'b0);
    apb_expect(s, 16'h002C, 32'h0018_0030, 1'b0);
    apb_expect(s, 16'h0030, 32'h0008_0030, 1'b0);
    apb_expect(s, 16'h0034, 32'h00C0_00C0, 1'b0);
    apb_expect(s, 16'h0110, 32'h0, 1'b0);
    apb_expect(s, 16'h0108, 32'h0, 1'b0);
    apb_expect(s, 16'h0200, 32'h0, 1'b1);
    apb_expect(s, 16'h0002, 32'h0, 1'b1);
    apb_write(s, REG_ID, 32'h1234_5678);
    apb_expect(s, REG_ID, BLOCK_ID, 1'b0);
    apb_write(s, 16'h0044, 32'h5);
    apb_expect(s, 16'h0044, 32'h5, 1'b0);
    apb_write(s, 16'h0044, 32'h0);
  end
  both_sides(80, 4, 1024, 1);
  drain(40000);
  check_counters(1, 0);
endtask
