// Environment tasks of the top-level testbench

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic fail_now(string msg);
  if (link_mon[DEV] != null) begin
    $display("%s", link_mon[DEV].summary());
    $display("%s", link_mon[HOST].summary());
  end
  tb_error(msg);
  $fatal(1, "TEST FAILED: %s", test_name);
endtask

// Both resets are asserted at time 0 and released on their own clock
task automatic reset_all();
  for (int s = 0; s < 2; s++) begin
    rst_n[s] = 1'b0;
    preset_n[s] = 1'b0;
  end
  wait_cycles(20);
  @(posedge pclk);
  preset_n[DEV]  <= 1'b1;
  preset_n[HOST] <= 1'b1;
  @(posedge clk);
  rst_n[DEV]  <= 1'b1;
  rst_n[HOST] <= 1'b1;
endtask

task automatic wait_link_up(int timeout);
  int waited;
  waited = 0;
  while (!u_phy.is_up()) begin
    @(posedge clk);
    waited++;
    if (waited > timeout) fail_now($sformatf("link not up after %0d cycles", timeout));
  end
  wait_cycles(16);
  ref_model.link_up[DEV]  = 1;
  ref_model.link_up[HOST] = 1;
endtask

// Configuration requests go out of the other instance's message port
task automatic cfg_access(int target, bit is_write, int func, int reg_num, logic [31:0] data,
                          logic [3:0] be, bit check_data);
  fdl_tb_cfg_req req;
  bit accepted;
  bit reset_started;
  logic [31:0] value;
  req = new(is_write, func, reg_num, data, be);
  if (is_write) begin
    accepted = ref_model.cfg[target].write_value(func, reg_num, data, be, reset_started);
  end else begin
    accepted = ref_model.cfg[target].read_value(func, reg_num, value);
    req.check_data = check_data;
    req.exp_data = value;
  end
  req.exp_status = accepted ? CPL_SC : CPL_UR;
  if (target == DEV) u_host_msg.push(req);
  else u_dev_msg.push(req);
endtask

task automatic cfg_write(int target, int func, int reg_num, logic [31:0] data);
  cfg_access(target, 1, func, reg_num, data, 4'hF, 0);
endtask

task automatic cfg_read(int target, int func, int reg_num);
  cfg_access(target, 0, func, reg_num, '0, 4'hF, 1);
endtask

task automatic cfg_wait(int timeout);
  int waited;
  waited = 0;
  while (u_dev_msg.pending() != 0 || u_host_msg.pending() != 0) begin
    @(posedge clk);
    waited++;
    if (waited > timeout) fail_now("configuration requests not completed");
  end
endtask

// Base of the host's PF BAR, which a test may move before the bring-up
longint unsigned host_pf_base = HOST_PF_BASE;

task automatic configure(int target, int funcs);
  longint unsigned pf_base;
  longint unsigned vf_base;
  pf_base = (target == DEV) ? DEV_PF_BASE : host_pf_base;
  vf_base = (target == DEV) ? DEV_VF_BASE : HOST_VF_BASE;
  cfg_write(target, 0, fdl_tb_cfg_model::REG_BAR0_LO, pf_base[31:0]);
  cfg_write(target, 0, fdl_tb_cfg_model::REG_BAR0_HI, pf_base[63:32]);
  cfg_write(target, 0, fdl_tb_cfg_model::REG_VF_BAR0_LO, vf_base[31:0]);
  cfg_write(target, 0, fdl_tb_cfg_model::REG_VF_BAR0_HI, vf_base[63:32]);
  if (funcs > 1) begin
    cfg_write(target, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF, 32'(funcs - 1));
    cfg_write(target, 0, fdl_tb_cfg_model::REG_SRIOV_CTL, 32'd1);
  end
  cfg_write(target, 0, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(20000);
  for (int f = 1; f < funcs; f++) cfg_write(target, f, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(40000);
  ref_model.build_pools(target);
endtask

task automatic bring_up(int funcs);
  active_funcs = funcs;
  reset_all();
  wait_link_up(5000);
  configure(DEV, funcs);
  configure(HOST, funcs);
  ats_setup();
endtask

// Core reset of one side in the middle of whatever runs
task automatic core_reset_begin(int side);
  @(posedge clk);
  #500;
  ref_model.disrupt();
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  rst_n[side] = 1'b0;
  ref_model.abort_side(side);
  ref_model.cfg[side].reset_all();
  if (side == DEV) begin
    u_dev_dma.flush();
    u_dev_mem.flush();
    u_dev_msg.flush();
  end else begin
    u_host_mmio.flush();
    u_host_mem.flush();
    u_host_msg.flush();
  end
endtask

function automatic int mgr_inflight(int side);
  return (side == DEV) ? u_dev_dma.inflight() : u_host_mmio.inflight();
endfunction

function automatic int mgr_inflight_in(int side, int budget);
  return (side == DEV) ? u_dev_dma.inflight_in(budget) : u_host_mmio.inflight_in(budget);
endfunction

// Budget of a generated request. By default every request of a side counts against
// one budget of max_outstanding. With budget_by_kind, reads count apart from writes,
// and with budget_by_translation, requests of functions without translation count
// apart from those of translated ones, each against a budget of its own size.
bit budget_by_kind = 0;
bit budget_by_translation = 0;

function automatic int budget_of(fdl_tb_txn txn);
  int budget;
  budget = 0;
  if (budget_by_kind && !txn.is_write) budget += 1;
  if (budget_by_translation && !(txn.side == DEV && ref_model.cfg[DEV].ats_enable[txn.func]))
    budget += 2;
  return budget;
endfunction

// Builds one request on a free page of the target; null when none is free
function automatic fdl_tb_txn make_txn(int side, bit is_write, int func, int tc, bit relaxed,
                                       int target_func, int size, int align);
  fdl_tb_txn txn;
  longint page;
  int offset;
  if (side == DEV && ref_model.cfg[DEV].ats_enable[func]) target_func = 0;
  page = ref_model.alloc_page(1 - side, target_func, traffic_rng[side]);
  if (page < 0) return null;
  txn = new(side, is_write);
  offset = traffic_rng[side].range(0, 4096 - size);
  offset = offset & ~(align - 1);
  if (is_write) begin
    txn.set_write_range((longint'(page) << 12) + longint'(offset), size);
    txn.wdata = new[size];
    foreach (txn.wdata[i]) txn.wdata[i] = 8'(traffic_rng[side].next32());
  end else begin
    txn.set_read_range((longint'(page) << 12) + longint'(offset), size);
  end
  txn.axi_id = AXI_ID_W'(traffic_rng[side].range(0, 15));
  txn.func = func;
  txn.tc = tc;
  txn.relaxed = relaxed;
  if (side == DEV && ref_model.cfg[DEV].ats_enable[func]) reach_through_table(txn);
  return txn;
endfunction

task automatic issue(fdl_tb_txn txn);
  while (mgr_inflight_in(txn.side, txn.budget) >= max_outstanding[txn.side]) @(posedge clk);
  ref_model.register(txn);
  if (txn.side == DEV) u_dev_dma.push(txn);
  else u_host_mmio.push(txn);
endtask

task automatic random_request(int side, int size_low, int size_high, int align,
                              output fdl_tb_txn txn);
  int func;
  int target_func;
  bit is_write;
  int size;
  int draws;
  is_write = traffic_rng[side].chance(write_percent);
  size = traffic_rng[side].range(size_low, size_high);
  txn = null;
  draws = 0;
  while (txn == null) begin
    func = traffic_rng[side].range(0, active_funcs - 1);
    target_func = traffic_rng[side].range(0, active_funcs - 1);
    txn = make_txn(
        side,
        is_write,
        func,
        traffic_rng[side].range(
            0, tc_max
        ),
        is_write && traffic_rng[side].chance(
            relaxed_percent
        ),
        target_func,
        size,
        align
    );
    // A target whose pages are all held is drawn again in the same cycle. A wait per miss
    // would starve the link once the small VF BARs fill, and the traffic would no longer
    // saturate it.
    draws++;
    if (txn == null && draws % (4 * active_funcs) == 0) @(posedge clk);
    if (gen_stop[side]) begin
      if (txn != null) ref_model.unclaim(txn);
      txn = null;
      return;
    end
  end
endtask

task automatic traffic(int side, int count, int size_low, int size_high, int align);
  fdl_tb_txn txn;
  for (int i = 0; i < count && !gen_stop[side]; i++) begin
    random_request(side, size_low, size_high, align, txn);
    if (txn == null) break;

    // A core reset flushes the agent and clears its count, which would let a request
    // that waited here in behind the flush
    txn.budget = budget_of(txn);
    while (mgr_inflight_in(side, txn.budget) >= max_outstanding[side]) @(posedge clk);
    if (gen_stop[side]) begin
      ref_model.unclaim(txn);
      break;
    end
    issue(txn);
  end
endtask

task automatic drain(int timeout);
  int waited;
  waited = 0;
  while (!ref_model.quiet() || u_dev_msg.pending() != 0 || u_host_msg.pending() != 0) begin
    wait_cycles(16);
    waited += 16;
    if (waited > timeout) begin
      ref_model.final_check();
      fail_now($sformatf(
               "traffic not drained after %0d cycles (%0d dev and %0d host requests open)",
               timeout,
               ref_model.outstanding(
                   DEV
               ),
               ref_model.outstanding(
                   HOST
               )
               ));
    end
  end
endtask

task automatic set_backpressure(int percent, int delay);
  u_dev_dma.aw_gap = percent;
  u_dev_dma.w_gap = percent;
  u_dev_dma.ar_gap = percent;
  u_dev_dma.b_stall = percent;
  u_dev_dma.r_stall = percent;
  u_host_mmio.aw_gap = percent;
  u_host_mmio.w_gap = percent;
  u_host_mmio.ar_gap = percent;
  u_host_mmio.b_stall = percent;
  u_host_mmio.r_stall = percent;
  u_dev_mem.aw_ready = 100 - percent;
  u_dev_mem.w_ready = 100 - percent;
  u_dev_mem.ar_ready = 100 - percent;
  u_dev_mem.r_gap = percent;
  u_dev_mem.b_delay_max = delay;
  u_dev_mem.r_delay_max = delay;
  u_host_mem.aw_ready = 100 - percent;
  u_host_mem.w_ready = 100 - percent;
  u_host_mem.ar_ready = 100 - percent;
  u_host_mem.r_gap = percent;
  u_host_mem.b_delay_max = delay;
  u_host_mem.r_delay_max = delay;
  u_dev_msg.rx_stall = percent;
  u_host_msg.rx_stall = percent;
endtask

// APB accesses; the register map values come from the register specification
localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_CTRL = 16'h0008;
localparam logic [15:0] REG_STAT = 16'h0080;
localparam logic [15:0] REG_FUNC_ERR = 16'h0400;
localparam logic [31:0] BLOCK_ID = 32'h0F10_1DF0;

task automatic apb_access(int side, bit write, logic [15:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output logic slverr);
  bit completed;
  if (side == DEV) u_dev_apb.access(write, addr, wdata, rdata, slverr, completed);
  else u_host_apb.access(write, addr, wdata, rdata, slverr, completed);
  tb_check(completed, $sformatf("%s APB access to %04h never completed", side_name(side), addr));
endtask

task automatic apb_expect(int side, logic [15:0] addr, logic [31:0] expected, logic exp_err);
  logic [31:0] rdata;
  logic slverr;
  apb_access(side, 0, addr, '0, rdata, slverr);
  tb_check(slverr === exp_err && rdata === expected, $sformatf(
           "%s APB read of %04h gave %08h (error %b), expected %08h (error %b)",
           side_name(
               side
           ),
           addr,
           rdata,
           slverr,
           expected,
           exp_err
           ));
endtask

task automatic apb_write(int side, logic [15:0] addr, logic [31:0] data);
  logic [31:0] rdata;
  logic slverr;
  apb_access(side, 1, addr, data, rdata, slverr);
  tb_check(!slverr, $sformatf("%s APB write of %04h ended with an error", side_name(side), addr));
endtask

task automatic apb_read(int side, logic [15:0] addr, output logic [31:0] data);
  logic slverr;
  apb_access(side, 0, addr, '0, data, slverr);
  tb_check(!slverr, $sformatf("%s APB read of %04h ended with an error", side_name(side), addr));
endtask

// Holds both links down by software, so the event counters stand still, and
// compares them with what the PHY model saw
task automatic check_counters(bit exact_tlps, bit crc_only);
  logic [31:0] value;
  for (int s = 0; s < 2; s++) for (int k = 0; k < 3; k++) u_phy.rate[s][k] = 0;
  wait_cycles(2 * u_phy.latency + 64);
  apb_write(DEV, REG_CTRL, 32'h1);
  apb_write(HOST, REG_CTRL, 32'h1);
  wait_cycles(300);
  for (int s = 0; s < 2; s++) begin
    apb_read(s, REG_STAT + 16'(4 * STAT_FLIT_TX), value);
    tb_check(value == link_mon[s].flits, $sformatf(
             "%s flits sent counter %0d, %0d seen", side_name(s), value, link_mon[s].flits));
    apb_read(s, REG_STAT + 16'(4 * STAT_NOP_TX), value);
    tb_check(value == link_mon[s].nop_flits, $sformatf(
             "%s NOP flits counter %0d, %0d seen", side_name(s), value, link_mon[s].nop_flits));
    apb_read(s, REG_STAT + 16'(4 * STAT_REPLAY_TX), value);
    tb_check(
        value == link_mon[s].replay_flits, $sformatf(
        "%s replayed flits counter %0d, %0d seen", side_name(s), value, link_mon[s].replay_flits));
    apb_read(s, REG_STAT + 16'(4 * STAT_FLIT_BAD), value);
    tb_check(
        value == u_phy.delivered_bad[1-s], $sformatf(
        "%s bad flits counter %0d, %0d delivered", side_name(s), value, u_phy.delivered_bad[1-s]));
    apb_read(s, REG_STAT + 16'(4 * STAT_FEC_CORRECTED), value);
    tb_check(value == u_phy.delivered_corrected[1-s], $sformatf(
             "%s corrected counter %0d, %0d delivered",
             side_name(
                 s
             ),
             value,
             u_phy.delivered_corrected[1-s]
             ));
    if (crc_only) begin
      apb_read(s, REG_STAT + 16'(4 * STAT_CRC_ERROR), value);
      tb_check(
          value == u_phy.delivered_bad[1-s], $sformatf(
          "%s CRC error counter %0d, %0d delivered", side_name(s), value, u_phy.delivered_bad[1-s]
          ));
    end
    if (exact_tlps) begin
      apb_read(s, REG_STAT + 16'(4 * STAT_TLP_TX), value);
      tb_check(value == link_mon[s].tlps, $sformatf(
               "%s TLPs sent counter %0d, %0d seen", side_name(s), value, link_mon[s].tlps));
    end
  end
endtask

task automatic finish_test();
  ref_model.final_check();
  if (ats_host.translated_dma > 0 || ats_host.requests > 0) $display("%s", ats_host.summary());
  tb_check(u_dev_msg.pending() == 0 && u_host_msg.pending() == 0,
           "configuration requests still outstanding");
  $display("%s", link_mon[DEV].summary());
  $display("%s", link_mon[HOST].summary());
  $display("injected dev->host: %0d corrected, %0d uncorrectable, %0d miscorrected",
           u_phy.injected[DEV][0], u_phy.injected[DEV][1], u_phy.injected[DEV][2]);
  $display("injected host->dev: %0d corrected, %0d uncorrectable, %0d miscorrected",
           u_phy.injected[HOST][0], u_phy.injected[HOST][1], u_phy.injected[HOST][2]);
  $display(
      "%0d writes landed, %0d reads checked, %0d bytes compared, %0d SLVERR, %0d checks, %0d cycles",
      ref_model.writes_landed, ref_model.reads_checked, ref_model.bytes_checked,
      ref_model.slverr_seen, check_count, cycle);
  if (error_count == 0) begin
    $display("TEST PASSED: %s", test_name);
    $finish;
  end else begin
    $fatal(1, "TEST FAILED: %s with %0d errors", test_name, error_count);
  end
endtask
