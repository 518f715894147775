// Cover points of the test plan, bound into each instance of the top-level testbench
module fdl_tb_cover
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic pclk_i,
    input logic preset_ni,

    // Credits
    input logic                credit_up_i,
    input logic [CREDIT_W-1:0] posted_data_vc0_i,
    input logic [CREDIT_W-1:0] posted_data_vc1_i,
    input logic [CREDIT_W-1:0] posted_hdr_vc0_i,
    input logic [CREDIT_W-1:0] posted_hdr_vc1_i,
    input logic                shared_p_i,
    input logic                shared_np_i,

    // Receive flit checker
    input logic       check_valid_i,
    input logic       check_bad_i,
    input logic       check_crc_error_i,
    input logic       in_corrected_i,
    input logic       stage2_uncorrectable_i,
    input logic [1:0] rx_mode_i,
    input logic [1:0] rx_mode_next_i,
    input logic       new_snak_i,
    input logic       new_gbn_i,

    // Configuration completions and held read data
    input logic      cfg_cpl_valid_i,
    input logic      cfg_cpl_ready_i,
    input txq_desc_t cfg_cpl_i,
    input logic      cpl_waits_for_write_i,

    // Subordinate AXI port, APB and link
    input logic              awvalid_i,
    input logic              arvalid_i,
    input logic              bvalid_i,
    input logic              bready_i,
    input logic        [1:0] bresp_i,
    input logic              rvalid_i,
    input logic              rready_i,
    input logic        [1:0] rresp_i,
    input logic              m_awvalid_i,
    input logic              m_awready_i,
    input logic        [7:0] m_awid_i,
    input logic        [AXI_ADDR_W-1:0] m_awaddr_i,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pready_i,
    input logic              pslverr_i,
    input link_state_e       link_state_i,
    input func_vec_t         func_contained_i,

    // Translation
    input logic         atc_ok_i,
    input logic         inv_full_i,
    input logic         inv_closed_i,
    input logic         inv_head_drained_i,
    input logic         answer_valid_i,
    input atc_outcome_e answer_outcome_i
);

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] ModeAcking = 2'd0;
  localparam logic [1:0] ModeSelective = 2'd1;

  // The checker judges a flit four cycles after it arrives
  logic corrected_at_check;
  logic [2:0] corrected_pipe_q;
  logic uncorrectable_at_check_q;
  logic core_reset_past_q, apb_reset_past_q, link_up_past_q;
  logic apb_open_q;

  always_ff @(posedge clk_i) begin
    corrected_pipe_q <= {corrected_pipe_q[1:0], in_corrected_i};
    uncorrectable_at_check_q <= stage2_uncorrectable_i;
    core_reset_past_q <= !rst_ni;
    link_up_past_q <= (link_state_i == LINK_UP);
  end

  always_ff @(posedge pclk_i) begin
    apb_reset_past_q <= !preset_ni;
    apb_open_q <= psel_i && !(penable_i && pready_i);
  end

  // Line of the last write burst of each AWID on m_axi. Posted writes of one function
  // and VC share an AWID, so a match is a later write of the same stream to that line.
  logic [AXI_ADDR_W-1:7] last_line_q[256];
  logic last_valid_q[256];
  logic same_line_write;
  func_vec_t contained_past_q;

  assign same_line_write = m_awvalid_i && m_awready_i && last_valid_q[m_awid_i] &&
      last_line_q[m_awid_i] == m_awaddr_i[AXI_ADDR_W-1:7];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < 256; i++) last_valid_q[i] <= 1'b0;
    end else if (m_awvalid_i && m_awready_i) begin
      last_valid_q[m_awid_i] <= 1'b1;
      last_line_q[m_awid_i]  <= m_awaddr_i[AXI_ADDR_W-1:7];
    end
    contained_past_q <= func_contained_i;
  end

  assign corrected_at_check = corrected_pipe_q[2];

  info_cpl_t cfg_cpl_info;
  assign cfg_cpl_info = info_cpl_t'(cfg_cpl_i.hdr.info);

  // Credits
  DedicatedPostedLow :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      credit_up_i && (posted_data_vc0_i < CREDIT_W'(MAX_TLP_LINES) || posted_hdr_vc0_i == '0 ||
                      posted_data_vc1_i < CREDIT_W'(MAX_TLP_LINES) || posted_hdr_vc1_i == '0));
  SharedTlpSent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shared_p_i || shared_np_i);

  // Replay
  CorrectedNoNak :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i && !check_bad_i && corrected_at_check && !new_snak_i && !new_gbn_i);
  SelectiveReplaced :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i && !check_bad_i && rx_mode_i == ModeSelective &&
      rx_mode_next_i == ModeAcking);
  SecondBadInWindow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) new_gbn_i && rx_mode_i == ModeSelective);
  MiscorrectCaught :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i && check_crc_error_i && !uncorrectable_at_check_q);

  // Errors and ordering
  ConfigUr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_cpl_valid_i && cfg_cpl_ready_i && cfg_cpl_info.status == CPL_UR);
  WriteSlverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid_i && bready_i && bresp_i == RespSlverr);
  ReadSlverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid_i && rready_i && rresp_i == RespSlverr);
  CompletionHeldForWrite :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_waits_for_write_i);
  WriteAfterWriteSameLine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_line_write);

  // Resets and link up
  ApbErrorInCoreReset :
  cover property (@(posedge pclk_i) psel_i && penable_i && pready_i && pslverr_i && !rst_ni);
  AccessAfterCoreReset :
  cover property (@(posedge clk_i) rst_ni && core_reset_past_q && (awvalid_i || arvalid_i));
  AccessAfterApbReset :
  cover property (@(posedge pclk_i) preset_ni && apb_reset_past_q && psel_i);
  ApbAbandonedByReset :
  cover property (@(posedge pclk_i) !preset_ni && !apb_reset_past_q && apb_open_q);
  AccessAfterLinkUp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      link_state_i == LINK_UP && !link_up_past_q && (awvalid_i || arvalid_i));

  // Containment
  FunctionContained :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (func_contained_i & ~contained_past_q) != '0);
  ContainmentReleased :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (contained_past_q & ~func_contained_i) != '0);

  // Translation
  TranslationHit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) atc_ok_i);
  StaleUseHoldsCompletion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inv_closed_i && !inv_head_drained_i);
  StaleUseAtFullQueue :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      inv_full_i && inv_closed_i && !inv_head_drained_i);
  OvertakenAnswerDiscarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_i && answer_outcome_i == OUTCOME_DISCARD);

endmodule

bind fdl_tb_dut fdl_tb_cover u_cover (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .pclk_i                (pclk_i),
    .preset_ni             (preset_ni),
    .credit_up_i           (u_top.u_credit_manager.u_tx.up_i),
    .posted_data_vc0_i     (u_top.u_credit_manager.u_tx.avail[1][0]),
    .posted_data_vc1_i     (u_top.u_credit_manager.u_tx.avail[1][2]),
    .posted_hdr_vc0_i      (u_top.u_credit_manager.u_tx.avail[0][0]),
    .posted_hdr_vc1_i      (u_top.u_credit_manager.u_tx.avail[0][2]),
    .shared_p_i            (u_top.u_credit_manager.u_tx.p_shared),
    .shared_np_i           (u_top.u_credit_manager.u_tx.np_shared),
    .check_valid_i         (u_top.u_rx_flit_checker.check_valid_q),
    .check_bad_i           (u_top.u_rx_flit_checker.check_bad_q),
    .check_crc_error_i     (u_top.u_rx_flit_checker.check_crc_error_q),
    .in_corrected_i        (u_top.u_rx_flit_checker.in_corrected_q),
    .stage2_uncorrectable_i(u_top.u_rx_flit_checker.stage2_uncorrectable_q),
    .rx_mode_i             (u_top.u_rx_flit_checker.mode_q),
    .rx_mode_next_i        (u_top.u_rx_flit_checker.mode_d),
    .new_snak_i            (u_top.u_rx_flit_checker.new_snak),
    .new_gbn_i             (u_top.u_rx_flit_checker.new_gbn),
    .cfg_cpl_valid_i       (u_top.u_func_manager.misc_valid_o),
    .cfg_cpl_ready_i       (u_top.u_func_manager.misc_ready_i),
    .cfg_cpl_i             (u_top.u_func_manager.misc_desc_o),
    .cpl_waits_for_write_i (u_top.u_cpl_tracker.cpl1_waiting),
    .awvalid_i             (s_axi.awvalid),
    .arvalid_i             (s_axi.arvalid),
    .bvalid_i              (s_axi.bvalid),
    .bready_i              (s_axi.bready),
    .bresp_i               (s_axi.bresp),
    .rvalid_i              (s_axi.rvalid),
    .rready_i              (s_axi.rready),
    .rresp_i               (s_axi.rresp),
    .m_awvalid_i           (m_axi.awvalid),
    .m_awready_i           (m_axi.awready),
    .m_awid_i              (8'(m_axi.awid)),
    .m_awaddr_i            (m_axi.awaddr),
    .psel_i                (apb.psel),
    .penable_i             (apb.penable),
    .pready_i              (apb.pready),
    .pslverr_i             (apb.pslverr),
    .link_state_i          (u_top.u_link_ctrl.link_state_o),
    .func_contained_i      (u_top.u_err_unit.func_contained_o),
    .atc_ok_i              (u_top.u_atc.ok),
    .inv_full_i            (u_top.u_atc.u_inval.full),
    .inv_closed_i          (u_top.u_atc.u_inval.closed_fill_q != '0),
    .inv_head_drained_i    (u_top.u_atc.u_inval.head_drained),
    .answer_valid_i        (u_top.u_atc.u_slots.answer_valid_o),
    .answer_outcome_i      (u_top.u_atc.u_slots.answer_outcome_o)
);
