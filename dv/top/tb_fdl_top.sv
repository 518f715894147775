// Top-level testbench: two instances back to back through the PHY model
module tb_fdl_top;
  import fdl_pkg::*;
  import fdl_tb_pkg::*;

  localparam longint unsigned DEV_PF_BASE = 64'h0000_00A0_0000_0000;
  localparam longint unsigned DEV_VF_BASE = 64'h0000_00B0_0000_0000;
  localparam longint unsigned HOST_PF_BASE = 64'h0000_0080_0000_0000;
  localparam longint unsigned HOST_VF_BASE = 64'h0000_0090_0000_0000;

  // Clocks and resets
  logic clk;
  logic pclk;
  logic rst_n[2];
  logic preset_n[2];

  initial begin
    clk = 1'b0;
    forever begin
      #1042 clk = 1'b1;
      #1041 clk = 1'b0;
    end
  end

  // APB clock of about 100 MHz, or of 1.5 ns with +apb_fast
  initial begin
    bit apb_fast;
    apb_fast = $test$plusargs("apb_fast");
    pclk = 1'b0;
    forever begin
      if (apb_fast) #750 pclk = ~pclk;
      else #4987 pclk = ~pclk;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Both cores and both APB sides start in reset
  initial begin
    for (int s = 0; s < 2; s++) begin
      rst_n[s] = 1'b0;
      preset_n[s] = 1'b0;
    end
  end

  // PHY nets
  logic phy_tx_ready[2];
  logic phy_tx_valid[2];
  logic [FLIT_W-1:0] phy_tx_flit[2];
  logic phy_retrain[2];
  logic phy_link_up[2];
  logic phy_rx_valid[2];
  logic [FLIT_W-1:0] phy_rx_flit[2];
  logic [2:0] phy_rx_corrected[2];
  logic [2:0] phy_rx_uncorrectable[2];
  logic irq[2];

  fdl_tb_axi_if s_axi_dev ();
  fdl_tb_axi_if m_axi_dev ();
  fdl_tb_axi_if s_axi_host ();
  fdl_tb_axi_if m_axi_host ();
  fdl_tb_msg_if msg_dev ();
  fdl_tb_msg_if msg_host ();
  fdl_tb_apb_if apb_dev ();
  fdl_tb_apb_if apb_host ();

  // Instances
  fdl_tb_dut dev (
      .clk_i(clk),
      .rst_ni(rst_n[DEV]),
      .pclk_i(pclk),
      .preset_ni(preset_n[DEV]),
      .phy_tx_ready_i(phy_tx_ready[DEV]),
      .phy_tx_valid_o(phy_tx_valid[DEV]),
      .phy_tx_flit_o(phy_tx_flit[DEV]),
      .phy_retrain_o(phy_retrain[DEV]),
      .phy_link_up_i(phy_link_up[DEV]),
      .phy_rx_valid_i(phy_rx_valid[DEV]),
      .phy_rx_flit_i(phy_rx_flit[DEV]),
      .phy_rx_fec_corrected_i(phy_rx_corrected[DEV]),
      .phy_rx_fec_uncorrectable_i(phy_rx_uncorrectable[DEV]),
      .irq_o(irq[DEV]),
      .s_axi(s_axi_dev),
      .m_axi(m_axi_dev),
      .msg(msg_dev),
      .apb(apb_dev)
  );

  fdl_tb_dut host (
      .clk_i(clk),
      .rst_ni(rst_n[HOST]),
      .pclk_i(pclk),
      .preset_ni(preset_n[HOST]),
      .phy_tx_ready_i(phy_tx_ready[HOST]),
      .phy_tx_valid_o(phy_tx_valid[HOST]),
      .phy_tx_flit_o(phy_tx_flit[HOST]),
      .phy_retrain_o(phy_retrain[HOST]),
      .phy_link_up_i(phy_link_up[HOST]),
      .phy_rx_valid_i(phy_rx_valid[HOST]),
      .phy_rx_flit_i(phy_rx_flit[HOST]),
      .phy_rx_fec_corrected_i(phy_rx_corrected[HOST]),
      .phy_rx_fec_uncorrectable_i(phy_rx_uncorrectable[HOST]),
      .irq_o(irq[HOST]),
      .s_axi(s_axi_host),
      .m_axi(m_axi_host),
      .msg(msg_host),
      .apb(apb_host)
  );

  fdl_tb_phy u_phy (
      .clk_i(clk),
      .core_rst_ni(rst_n),
      .tx_ready_o(phy_tx_ready),
      .tx_valid_i(phy_tx_valid),
      .tx_flit_i(phy_tx_flit),
      .retrain_i(phy_retrain),
      .link_up_o(phy_link_up),
      .rx_valid_o(phy_rx_valid),
      .rx_flit_o(phy_rx_flit),
      .rx_corrected_o(phy_rx_corrected),
      .rx_uncorrectable_o(phy_rx_uncorrectable)
  );

  // Agents
  fdl_tb_axi_manager #(
    .SIDE(DEV)
  ) u_dev_dma (
      .clk_i(clk),
      .rst_ni(rst_n[DEV]),
      .bus(s_axi_dev)
  );

  fdl_tb_axi_manager #(
    .SIDE(HOST)
  ) u_host_mmio (
      .clk_i(clk),
      .rst_ni(rst_n[HOST]),
      .bus(s_axi_host)
  );

  fdl_tb_axi_memory #(
    .SIDE(DEV)
  ) u_dev_mem (
      .clk_i(clk),
      .rst_ni(rst_n[DEV]),
      .bus(m_axi_dev)
  );

  fdl_tb_axi_memory #(
    .SIDE(HOST)
  ) u_host_mem (
      .clk_i(clk),
      .rst_ni(rst_n[HOST]),
      .bus(m_axi_host)
  );

  fdl_tb_msg_agent #(
    .SIDE(DEV)
  ) u_dev_msg (
      .clk_i(clk),
      .rst_ni(rst_n[DEV]),
      .msg(msg_dev)
  );

  fdl_tb_msg_agent #(
    .SIDE(HOST)
  ) u_host_msg (
      .clk_i(clk),
      .rst_ni(rst_n[HOST]),
      .msg(msg_host)
  );

  fdl_tb_apb_driver u_dev_apb (
      .pclk_i(pclk),
      .preset_ni(preset_n[DEV]),
      .apb(apb_dev)
  );

  fdl_tb_apb_driver u_host_apb (
      .pclk_i(pclk),
      .preset_ni(preset_n[HOST]),
      .apb(apb_host)
  );

  // Test state
  string test_name;
  string test_case;
  longint unsigned seed = 1;
  longint unsigned max_cycles = 200000;
  int active_funcs = 8;
  int max_outstanding[2] = '{32, 32};
  int write_percent = 50;
  int tc_max = 7;
  int relaxed_percent = 20;
  bit gen_stop[2] = '{0, 0};
  fdl_tb_rng rng;
  // Random traffic of each side draws from its own generator, so that the two sides'
  // processes get the same numbers whatever order a simulator wakes them in
  fdl_tb_rng traffic_rng[2];
  bit dev_offer_at_up = 0;
  bit dev_was_up = 0;
  int dev_up_cycles = 0;

  `include "tb_fdl_top_env.svh"
  `include "tb_fdl_top_tests.svh"
  `include "tb_fdl_top_perf_tests.svh"
  `include "tb_fdl_top_replay_tests.svh"
  `include "tb_fdl_top_reconfig_tests.svh"
  `include "tb_fdl_top_ats_tests.svh"
  `include "tb_fdl_top_rx_tests.svh"
  `include "tb_fdl_top_reset_tests.svh"
  `include "tb_fdl_top_park_tests.svh"
  `include "tb_fdl_top_link_tests.svh"
  `include "tb_fdl_top_bridge_tests.svh"
  `include "tb_fdl_top_tag_tests.svh"
  `include "tb_fdl_top_read_tests.svh"
  `include "tb_fdl_top_review_tests.svh"
  `include "tb_fdl_top_order_tests.svh"
  `include "tb_fdl_top_isolation_tests.svh"
  `include "tb_fdl_top_review2_tests.svh"
  `include "tb_fdl_top_share_tests.svh"

  // Each test runs in a process of its own, picked by name. The C++ build of
  // the testbench inlines every task into the process that calls it, so a single
  // dispatching process would become one function too large to compile quickly.
  bit test_go = 1'b0;
  bit test_matched = 1'b0;
  bit test_done = 1'b0;

`define FDL_TOP_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_case == `"name`") begin \
      test_matched = 1'b1; \
      test_``name(); \
      test_done = 1'b1; \
    end \
  end

  `FDL_TOP_TEST(link_config)
  `FDL_TOP_TEST(dma)
  `FDL_TOP_TEST(mmio)
  `FDL_TOP_TEST(ordering)
  `FDL_TOP_TEST(credit_stall)
  `FDL_TOP_TEST(shared_pool)
  `FDL_TOP_TEST(backpressure)
  `FDL_TOP_TEST(fec_correctable)
  `FDL_TOP_TEST(fec_uncorrectable)
  `FDL_TOP_TEST(fec_miscorrect)
  `FDL_TOP_TEST(replay_gap)
  `FDL_TOP_TEST(efficiency)
  `FDL_TOP_TEST(sustained_write)
  `FDL_TOP_TEST(dma_errors)
  `FDL_TOP_TEST(reset_dev_core)
  `FDL_TOP_TEST(reset_host_core)
  `FDL_TOP_TEST(reset_apb)
  `FDL_TOP_TEST(link_down)
  `FDL_TOP_TEST(link_up_first_cycle)
  `FDL_TOP_TEST(func_reset)
  `FDL_TOP_TEST(apb_regs)
  `FDL_TOP_TEST(single_write)
  `FDL_TOP_TEST(single_read)
  `FDL_TOP_TEST(replay_middle_flit)
  `FDL_TOP_TEST(replay_seq_wrap)
  `FDL_TOP_TEST(replay_two_errors)
  `FDL_TOP_TEST(replay_lost_replacement)
  `FDL_TOP_TEST(replay_timer_retrain)
  `FDL_TOP_TEST(replay_cex1_back_to_back)
  `FDL_TOP_TEST(replay_cex2_lost_nak)
  `FDL_TOP_TEST(replay_cex4_lost_tail)
  `FDL_TOP_TEST(replay_cex6_bad_then_lost)
  `FDL_TOP_TEST(replay_cex7_idle_replay)
  `FDL_TOP_TEST(func_reset_target)
  `FDL_TOP_TEST(func_reset_shared)
  `FDL_TOP_TEST(link_down_phy)
  `FDL_TOP_TEST(link_down_software)
  `FDL_TOP_TEST(link_down_retrain)
  `FDL_TOP_TEST(partition_full)
  `FDL_TOP_TEST(partition_idle_shrink)
  `FDL_TOP_TEST(late_cpl_timeout)
  `FDL_TOP_TEST(late_cpl_reset)
  `FDL_TOP_TEST(late_cpl_early)
  `FDL_TOP_TEST(vf_count)
  `FDL_TOP_TEST(error_irq)
  `FDL_TOP_TEST(reset_first_cycle_dev)
  `FDL_TOP_TEST(reset_first_cycle_host)
  `FDL_TOP_TEST(link_down_func_reset)
  `FDL_TOP_TEST(link_down_partition)
  `FDL_TOP_TEST(ats_hits)
  `FDL_TOP_TEST(ats_outstanding)
  `FDL_TOP_TEST(ats_faults)
  `FDL_TOP_TEST(ats_inv_traffic)
  `FDL_TOP_TEST(ats_inv_race)
  `FDL_TOP_TEST(ats_inv_overtake)
  `FDL_TOP_TEST(ats_inv_burst)
  `FDL_TOP_TEST(ats_inv_walk)
  `FDL_TOP_TEST(ats_vf_reset)
  `FDL_TOP_TEST(ats_shared_arid)
  `FDL_TOP_TEST(rx_dense)
  `FDL_TOP_TEST(reset_dev_apb)
  `FDL_TOP_TEST(reset_host_apb)
  `FDL_TOP_TEST(containment)
  `FDL_TOP_TEST(ats_slow_vf)
  `FDL_TOP_TEST(ats_live_outstanding)
  `FDL_TOP_TEST(ats_parked_reset)
  `FDL_TOP_TEST(ats_parked_link_down)
  `FDL_TOP_TEST(ats_parked_inv)
  `FDL_TOP_TEST(ats_reset_behind_arid)
  `FDL_TOP_TEST(rx_cut_link_down)
  `FDL_TOP_TEST(ats_link_down_pending)
  `FDL_TOP_TEST(link_down_posted)
  `FDL_TOP_TEST(rx_too_many_starts)
  `FDL_TOP_TEST(link_down_cut_off)
  `FDL_TOP_TEST(rx_count_dense)
  `FDL_TOP_TEST(ats_slow_vf_shared_ids)
  `FDL_TOP_TEST(dma_function_limits)
  `FDL_TOP_TEST(ats_strict_behind_miss)
  `FDL_TOP_TEST(ats_read_miss_arid)
  `FDL_TOP_TEST(tag_reuse_timeout)
  `FDL_TOP_TEST(late_cpl_released)
  `FDL_TOP_TEST(ats_enable_bridge)
  `FDL_TOP_TEST(ats_read_timeout_from_send)
  `FDL_TOP_TEST(retrain_held_credits)
  `FDL_TOP_TEST(ats_short_writes_behind_miss)
  `FDL_TOP_TEST(ats_one_page_misses)
  `FDL_TOP_TEST(malformed_in_init)
  `FDL_TOP_TEST(func_reset_held_inbound)
  `FDL_TOP_TEST(ats_marked_lookup_link_down)
  `FDL_TOP_TEST(order_write_read)
  `FDL_TOP_TEST(order_write_read_replay)
  `FDL_TOP_TEST(order_completions)
  `FDL_TOP_TEST(iso_posted_hold)
  `FDL_TOP_TEST(iso_silent_ats)
  `FDL_TOP_TEST(iso_shared_reset)
  `FDL_TOP_TEST(partition_commit_down)
  `FDL_TOP_TEST(reclaim_opening_turn)
  `FDL_TOP_TEST(inv_cpl_func_reset)
  `FDL_TOP_TEST(reclaim_in_init)
  `FDL_TOP_TEST(func_reset_share)

  // Tests that name their own processes
  `include "tb_fdl_top_session_tests.svh"
  `include "tb_fdl_top_store_tests.svh"
  `include "tb_fdl_top_msg_tests.svh"
  `include "tb_fdl_top_room_tests.svh"
  `include "tb_fdl_top_held_tests.svh"
  `include "tb_fdl_top_share_np_tests.svh"
  `include "tb_fdl_top_stall_tests.svh"
  `include "tb_fdl_top_held_order_tests.svh"
  `include "tb_fdl_top_reserve_tests.svh"
  `include "tb_fdl_top_reserve_dma_tests.svh"
  `include "tb_fdl_top_reserve_atc_tests.svh"

`undef FDL_TOP_TEST

  // The dev block's own link state, sampled at each edge like the cover properties
`ifndef FDL_GATE_LEVEL
  always @(posedge clk) begin
    if (dev.u_top.u_link_ctrl.link_state_o == LINK_UP) begin
      if (!dev_was_up && (s_axi_dev.awvalid || s_axi_dev.arvalid)) dev_offer_at_up = 1;
      dev_up_cycles++;
    end
    dev_was_up = dev.u_top.u_link_ctrl.link_state_o == LINK_UP;
  end
`endif

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    forever begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        tb_error($sformatf("watchdog: %s still running after %0d cycles", test_name, max_cycles));
        $fatal(1, "TEST FAILED: %s (watchdog)", test_name);
      end
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "top_link_config";
    if (!$value$plusargs("test=%s", test_case)) begin
      test_case = (test_name.substr(0, 3) == "top_") ? test_name.substr(4, test_name.len() - 1) :
          test_name;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    for (int s = 0; s < 2; s++) traffic_rng[s] = new(seed * 4 + 64'(s) + 1);
    env_build();

    // The agents have no generator until this call, so none can draw from a default seed
    // in a simulator that runs their initial blocks after this one
    ats_host.seed(seed);
    u_dev_dma.seed(seed);
    u_host_mmio.seed(seed);
    u_dev_mem.seed(seed);
    u_host_mem.seed(seed);
    u_dev_msg.seed(seed);
    u_host_msg.seed(seed);
    u_phy.seed(seed);
    $display("test %s (%s) seed %0d", test_name, test_case, seed);
    @(posedge clk);
    test_go = 1'b1;
    @(posedge clk);
    if (!test_matched) fail_now({"unknown test ", test_case});
    wait (test_done);
    finish_test();
  end
endmodule
