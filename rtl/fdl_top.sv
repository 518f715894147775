// Fundao-TL port: flit-mode transaction and link layer, one x8 link
module fdl_top #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
    input logic pclk_i,
    input logic preset_ni,

    // PHY transmit
    input  logic                       phy_tx_ready_i,
    output logic                       phy_tx_valid_o,
    output logic [fdl_pkg::FLIT_W-1:0] phy_tx_flit_o,
    output logic                       phy_retrain_o,

    // PHY receive
    input logic                           phy_link_up_i,
    input logic                           phy_rx_valid_i,
    input logic [    fdl_pkg::FLIT_W-1:0] phy_rx_flit_i,
    input logic [fdl_pkg::FEC_GROUPS-1:0] phy_rx_fec_corrected_i,
    input logic [fdl_pkg::FEC_GROUPS-1:0] phy_rx_fec_uncorrectable_i,

    // AXI subordinate, accelerator DMA
    input  logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [fdl_pkg::AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [                    7:0] s_axi_awlen_i,
    input  logic [                    2:0] s_axi_awsize_i,
    input  logic [                    1:0] s_axi_awburst_i,
    input  logic                           s_axi_awlock_i,
    input  logic [                    3:0] s_axi_awcache_i,
    input  logic [                    2:0] s_axi_awprot_i,
    input  logic [                    3:0] s_axi_awqos_i,
    input  logic [fdl_pkg::AXI_USER_W-1:0] s_axi_awuser_i,
    input  logic                           s_axi_awvalid_i,
    output logic                           s_axi_awready_o,
    input  logic [fdl_pkg::AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [fdl_pkg::AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                           s_axi_wlast_i,
    input  logic                           s_axi_wvalid_i,
    output logic                           s_axi_wready_o,
    output logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_bid_o,
    output logic [                    1:0] s_axi_bresp_o,
    output logic                           s_axi_bvalid_o,
    input  logic                           s_axi_bready_i,
    input  logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [fdl_pkg::AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [                    7:0] s_axi_arlen_i,
    input  logic [                    2:0] s_axi_arsize_i,
    input  logic [                    1:0] s_axi_arburst_i,
    input  logic                           s_axi_arlock_i,
    input  logic [                    3:0] s_axi_arcache_i,
    input  logic [                    2:0] s_axi_arprot_i,
    input  logic [                    3:0] s_axi_arqos_i,
    input  logic [fdl_pkg::AXI_USER_W-1:0] s_axi_aruser_i,
    input  logic                           s_axi_arvalid_i,
    output logic                           s_axi_arready_o,
    output logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_rid_o,
    output logic [fdl_pkg::AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [                    1:0] s_axi_rresp_o,
    output logic                           s_axi_rlast_o,
    output logic                           s_axi_rvalid_o,
    input  logic                           s_axi_rready_i,

    // AXI manager, host requests into the accelerator
    output logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_awid_o,
    output logic [fdl_pkg::AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [                    7:0] m_axi_awlen_o,
    output logic [                    2:0] m_axi_awsize_o,
    output logic [                    1:0] m_axi_awburst_o,
    output logic                           m_axi_awlock_o,
    output logic [                    3:0] m_axi_awcache_o,
    output logic [                    2:0] m_axi_awprot_o,
    output logic [                    3:0] m_axi_awqos_o,
    output logic [fdl_pkg::AXI_USER_W-1:0] m_axi_awuser_o,
    output logic                           m_axi_awvalid_o,
    input  logic                           m_axi_awready_i,
    output logic [fdl_pkg::AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [fdl_pkg::AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                           m_axi_wlast_o,
    output logic                           m_axi_wvalid_o,
    input  logic                           m_axi_wready_i,
    input  logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [                    1:0] m_axi_bresp_i,
    input  logic                           m_axi_bvalid_i,
    output logic                           m_axi_bready_o,
    output logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_arid_o,
    output logic [fdl_pkg::AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [                    7:0] m_axi_arlen_o,
    output logic [                    2:0] m_axi_arsize_o,
    output logic [                    1:0] m_axi_arburst_o,
    output logic                           m_axi_arlock_o,
    output logic [                    3:0] m_axi_arcache_o,
    output logic [                    2:0] m_axi_arprot_o,
    output logic [                    3:0] m_axi_arqos_o,
    output logic [fdl_pkg::AXI_USER_W-1:0] m_axi_aruser_o,
    output logic                           m_axi_arvalid_o,
    input  logic                           m_axi_arready_i,
    input  logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [fdl_pkg::AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [                    1:0] m_axi_rresp_i,
    input  logic                           m_axi_rlast_i,
    input  logic                           m_axi_rvalid_i,
    output logic                           m_axi_rready_o,

    // Message port
    input  logic                           msg_tx_valid_i,
    output logic                           msg_tx_ready_o,
    input  logic [ fdl_pkg::TLP_HDR_W-1:0] msg_tx_hdr_i,
    input  logic [fdl_pkg::MSG_DATA_W-1:0] msg_tx_data_i,
    output logic                           msg_rx_valid_o,
    input  logic                           msg_rx_ready_i,
    output logic [ fdl_pkg::TLP_HDR_W-1:0] msg_rx_hdr_o,
    output logic [fdl_pkg::MSG_DATA_W-1:0] msg_rx_data_o,

    // APB registers
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  logic [fdl_pkg::APB_ADDR_W-1:0] paddr_i,
    input  logic [fdl_pkg::APB_DATA_W-1:0] pwdata_i,
    input  logic [                    3:0] pstrb_i,
    input  logic [                    2:0] pprot_i,
    output logic [fdl_pkg::APB_DATA_W-1:0] prdata_o,
    output logic                           pready_o,
    output logic                           pslverr_o,

    // Interrupt
    output logic irq_o
);

  import fdl_pkg::*;

  localparam int unsigned ATC_ERR_BASE = 7;
  localparam int unsigned BARE_ERR_SOURCE = ATC_ERR_BASE + fdl_atc_pkg::ATC_ERR_SOURCES;
  localparam int unsigned NUM_ERR_SOURCES = BARE_ERR_SOURCE + 1;
  localparam int unsigned STAT_INC_W = 4;

  // Link state
  link_state_e link_state;
  logic        link_down;
  logic        link_up;

  assign link_down = (link_state == LINK_DOWN);
  assign link_up   = (link_state == LINK_UP);

  // Function state
  func_vec_t                     func_in_reset;
  func_vec_t                     func_contained;
  func_vec_t                     func_busy;
  func_vec_t                     ats_enable;
  bar_cfg_t                      bar_cfg;
  cto_code_t                     cto_code_list  [NUM_FUNCTIONS];
  cto_code_t [NUM_FUNCTIONS-1:0] cto_code;

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : g_cto
    assign cto_code[f] = cto_code_list[f];
  end

  // Registers
  logic                               sw_link_down;
  logic                               sw_retrain;
  logic              [           7:0] tc_vc_map;
  logic              [           5:0] pf_bar_log2;
  logic              [           5:0] vf_bar_log2;
  credit_partition_t                  partition;
  logic                               partition_commit;

  // Errors and counters
  err_event_t                         err_event        [NUM_ERR_SOURCES];
  stat_vec_t                          stat_framer;
  stat_vec_t                          stat_replay;
  stat_vec_t                          stat_checker;
  stat_vec_t                          stat_unpacker;
  stat_vec_t                          stat_txq;
  stat_vec_t                          stat_all;
  logic              [STAT_INC_W-1:0] stat_inc         [      NUM_STATS];
  logic              [           1:0] tlp_tx_count;

  logic              [fdl_unpacker_pkg::TLP_COUNT_W-1:0] tlp_rx_count;

  assign stat_all = stat_framer | stat_replay | stat_checker | stat_unpacker | stat_txq;

  // Counter increments: one-bit events, the TLPs of both directions, and the
  // link-down drops of both directions, which can fall in one cycle
  always_comb begin
    for (int id = 0; id < NUM_STATS; id++) begin
      stat_inc[id] = STAT_INC_W'(stat_all[id]);
    end
    stat_inc[STAT_TLP_TX] = STAT_INC_W'(tlp_tx_count);
    stat_inc[STAT_TLP_RX] = STAT_INC_W'(tlp_rx_count);
    stat_inc[STAT_DROP_LINKDOWN] = STAT_INC_W'(stat_txq[STAT_DROP_LINKDOWN]) +
        STAT_INC_W'(stat_unpacker[STAT_DROP_LINKDOWN]);
  end

  // DMA bridge to transmit queues
  logic                                   dma_wr_line_valid;
  logic                      [LINE_W-1:0] dma_wr_line;
  logic                                   dma_wr_line_ready;
  logic                                   dma_wr_hdr_valid;
  txq_desc_t                              dma_wr_hdr;
  logic                                   dma_wr_hdr_ready;
  logic [fdl_txq_pkg::POSTED_COUNT_W-1:0] dma_wr_queued    [2];
  logic                                   dma_rd_valid;
  txq_desc_t                              dma_rd;
  logic                                   dma_rd_ready;
  logic                                   np_done;
  logic                      [FUNC_W-1:0] np_done_func;
  logic                                   atc_np_done;

  // Tag allocation
  logic                                   tag_valid;
  logic                      [ TAG_W-1:0] tag;
  logic                      [ GEN_W-1:0] tag_gen;
  logic                                   tag_alloc;
  fdl_dma_pkg::dma_tag_req_t              tag_req;
  logic                                   tag_sent_valid;
  logic                      [ TAG_W-1:0] tag_sent;
  logic                      [FUNC_W-1:0] tag_sent_func;
  logic                                   tag_cancel_valid;
  logic                      [ TAG_W-1:0] tag_cancel;

  // AXI manager completions to transmit queues
  logic                                   cpl_line_valid;
  logic                      [LINE_W-1:0] cpl_line;
  logic                                   cpl_line_ready;
  logic                                   cpl_hdr_valid;
  txq_desc_t                              cpl_hdr;
  logic                                   cpl_hdr_ready;

  // Other TLP sources: configuration, UR, message port, translation
  logic                           [        3:0]               misc_valid;
  txq_desc_t                                                  misc_desc          [4];
  logic                           [ LINE_W-1:0]               misc_line          [4];
  logic                           [        3:0]               misc_ready;

  // Queues to packer
  logic                           [        1:0]               p_valid;
  tx_chunk_t                                                  p_chunk            [2];
  logic                                                       p_ready;
  logic                                                       np_valid;
  tx_np_tlp_t                                                 np_tlp;
  logic                                                       np_ready;
  logic                                                       np_purge_valid;
  logic                           [  TAG_W-1:0]               np_purge_tag;
  xlat_tag_t                                                  txq_xlat_release   [2];

  // Scheduler and credits
  fdl_credit_pkg::tx_credit_ok_t                              tx_ok;
  fdl_credit_pkg::tx_debit_t                                  debit;
  fdl_credit_pkg::tx_debit_pool_t                             debit_pool;
  credit_update_t                                             cu;
  logic                                                       cu_taken;
  logic                                                       credits_ready;
  credit_free_t                                               credit_take        [2];
  credit_free_t                                               credit_free        [2];
  credit_free_t                                               malformed_free;

  // Packer, framer and replay buffer
  logic                                                       flit_full;
  logic                                                       flit_partial;
  logic                                                       flit_take;
  flit_body_t                                                 flit_body;
  logic                                                       new_allowed;
  logic                           [  SEQ_W-1:0]               new_seq;
  logic                                                       new_take;
  logic                                                       replay_due;
  logic                                                       replay_ready;
  logic                           [  SEQ_W-1:0]               replay_seq;
  flit_body_t                                                 replay_body;
  logic                                                       replay_take;
  logic                           [  SEQ_W-1:0]               nop_seq;
  logic                                                       flit_boundary;
  logic                                                       retrain_req;
  logic                                                       rx_retrain_req;

  xlat_tag_t                                                  packer_xlat_release[3];

  // Checker
  ack_info_t                                                  ack_info;
  logic                                                       ack_taken;
  logic                                                       rx_ack_valid;
  ack_info_t                                                  rx_ack;
  logic                                                       rx_cu_valid;
  credit_update_t                                             rx_cu;
  logic                                                       rx_flit_good;
  logic                                                       rx_flit_valid;
  flit_body_t                                                 rx_flit;
  logic                                                       rx_flit_ready;

  // Unpacker
  logic                                                       req0_valid;
  rx_beat_t                                                   req0;
  logic                                                       req0_ready;
  logic                                                       req1_valid;
  rx_beat_t                                                   req1;
  logic                                                       req1_ready;
  logic                                                       cpl_valid;
  rx_cpl_beat_t                                               cpl;
  logic                                                       cpl_bare_valid;
  tlp_hdr_t                                                   cpl_bare;
  logic                                                       ats_cpl_valid;
  rx_beat_t                                                   ats_cpl;
  logic                                                       msg_cpl_valid;
  rx_beat_t                                                   msg_cpl;

  // Receive buffer dispatch
  logic                                                       cfg_valid;
  rx_beat_t                                                   cfg;
  logic                                                       cfg_ready;
  logic                                                       rx_msg_valid;
  rx_beat_t                                                   rx_msg;
  logic                                                       rx_msg_ready;
  logic                                                       inv_valid;
  tlp_hdr_t                                                   inv;
  logic                                                       mgr_wr_valid;
  fdl_rx_pkg::mgr_wr_beat_t                                   mgr_wr;
  logic                                                       mgr_wr_ready;
  logic                                                       mgr_rd_valid;
  fdl_rx_pkg::mgr_rd_req_t                                    mgr_rd;
  logic                                                       mgr_rd_ready;
  fdl_rx_pkg::mgr_retire_t                                    mgr_retire;
  logic                           [NUM_VCS-1:0][TICKET_W-1:0] p_retired;

  // Completion share units given back to the receive buffer
  logic                                                       cpl_share_done;
  logic                           [ FUNC_W-1:0]               cpl_share_done_func;
  logic                           [        1:0]               cpl_share_done_units;
  logic                                                       rd_units_back;
  logic                           [ FUNC_W-1:0]               rd_units_back_func;
  logic                           [        1:0]               rd_units_back_units;

  // Busy vectors
  func_vec_t                                                  busy_dma;
  func_vec_t                                                  busy_tracker;
  func_vec_t                                                  busy_txq;
  func_vec_t                 [                    NUM_VCS-1:0] posted_stall;
  func_vec_t                                                  busy_rxb;
  func_vec_t                                                  busy_mgr;
  func_vec_t                                                  busy_msg;

  func_vec_t                                                  busy_atc;

  assign func_busy = busy_dma | busy_tracker | busy_txq | busy_rxb | busy_mgr | busy_msg | busy_atc;

  // Translation lookups and epoch releases
  logic      atc_lookup_valid [               2];
  atc_req_t  atc_lookup       [               2];
  logic      atc_lookup_ready [               2];
  logic      atc_result_valid [               2];
  atc_rsp_t  atc_result       [               2];
  err_event_t atc_err         [fdl_atc_pkg::ATC_ERR_SOURCES];
  xlat_tag_t dma_xlat_release;
  xlat_tag_t xlat_release     [NUM_XLAT_RELEASE];
  logic      inv_ready;

  assign xlat_release[0] = packer_xlat_release[0];
  assign xlat_release[1] = packer_xlat_release[1];
  assign xlat_release[2] = packer_xlat_release[2];
  assign xlat_release[3] = txq_xlat_release[0];
  assign xlat_release[4] = txq_xlat_release[1];
  assign xlat_release[5] = dma_xlat_release;

  //--------------------------------------------------------------------------
  // Transmit path
  //--------------------------------------------------------------------------

  fdl_dma_bridge #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_dma_bridge (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axi_awid_i       (s_axi_awid_i),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_awlen_i      (s_axi_awlen_i),
      .s_axi_awsize_i     (s_axi_awsize_i),
      .s_axi_awburst_i    (s_axi_awburst_i),
      .s_axi_awlock_i     (s_axi_awlock_i),
      .s_axi_awcache_i    (s_axi_awcache_i),
      .s_axi_awprot_i     (s_axi_awprot_i),
      .s_axi_awqos_i      (s_axi_awqos_i),
      .s_axi_awuser_i     (s_axi_awuser_i),
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (s_axi_awready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_wlast_i      (s_axi_wlast_i),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_bid_o        (s_axi_bid_o),
      .s_axi_bresp_o      (s_axi_bresp_o),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .s_axi_arid_i       (s_axi_arid_i),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_arlen_i      (s_axi_arlen_i),
      .s_axi_arsize_i     (s_axi_arsize_i),
      .s_axi_arburst_i    (s_axi_arburst_i),
      .s_axi_arlock_i     (s_axi_arlock_i),
      .s_axi_arcache_i    (s_axi_arcache_i),
      .s_axi_arprot_i     (s_axi_arprot_i),
      .s_axi_arqos_i      (s_axi_arqos_i),
      .s_axi_aruser_i     (s_axi_aruser_i),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (s_axi_arready_o),
      .tc_vc_map_i        (tc_vc_map),
      .link_up_i          (link_up),
      .func_in_reset_i    (func_in_reset),
      .posted_stall_i     (posted_stall),
      .func_contained_i   (func_contained),
      .bar_cfg_i          (bar_cfg),
      .ats_enable_i       (ats_enable),
      .lookup_valid_o     (atc_lookup_valid),
      .lookup_o           (atc_lookup),
      .lookup_ready_i     (atc_lookup_ready),
      .result_valid_i     (atc_result_valid),
      .result_i           (atc_result),
      .xlat_release_o     (dma_xlat_release),
      .dma_wr_line_valid_o(dma_wr_line_valid),
      .dma_wr_line_o      (dma_wr_line),
      .dma_wr_line_ready_i(dma_wr_line_ready),
      .dma_wr_hdr_valid_o (dma_wr_hdr_valid),
      .dma_wr_hdr_o       (dma_wr_hdr),
      .dma_wr_hdr_ready_i (dma_wr_hdr_ready),
      .dma_wr_queued_i    (dma_wr_queued),
      .dma_rd_valid_o     (dma_rd_valid),
      .dma_rd_o           (dma_rd),
      .dma_rd_ready_i     (dma_rd_ready),
      .np_done_i          (np_done),
      .np_done_func_i     (np_done_func),
      .tag_valid_i        (tag_valid),
      .tag_i              (tag),
      .tag_gen_i          (tag_gen),
      .tag_alloc_o        (tag_alloc),
      .tag_req_o          (tag_req),
      .tag_sent_valid_o   (tag_sent_valid),
      .tag_sent_o         (tag_sent),
      .tag_sent_func_o    (tag_sent_func),
      .tag_cancel_valid_o (tag_cancel_valid),
      .tag_cancel_o       (tag_cancel),
      .err_o              (err_event[0]),
      .func_busy_o        (busy_dma)
  );

  fdl_atc #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_atc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (atc_lookup_valid),
      .lookup_i       (atc_lookup),
      .lookup_ready_o (atc_lookup_ready),
      .result_valid_o (atc_result_valid),
      .result_o       (atc_result),
      .release_i      (xlat_release),
      .misc_valid_o   (misc_valid[MISC_ATC]),
      .misc_desc_o    (misc_desc[MISC_ATC]),
      .misc_line_o    (misc_line[MISC_ATC]),
      .misc_ready_i   (misc_ready[MISC_ATC]),
      .req_done_i     (atc_np_done),
      .req_done_func_i(np_done_func),
      .ats_cpl_valid_i(ats_cpl_valid),
      .ats_cpl_i      (ats_cpl),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv),
      .inv_ready_o    (inv_ready),
      .ats_enable_i   (ats_enable),
      .func_in_reset_i(func_in_reset),
      .posted_stall_i (posted_stall),
      .cto_code_i     (cto_code),
      .link_down_i    (link_down),
      .err_o          (atc_err),
      .func_busy_o    (busy_atc)
  );

  for (genvar source = 0; source < fdl_atc_pkg::ATC_ERR_SOURCES; source++) begin : gen_atc_err
    assign err_event[ATC_ERR_BASE+source] = atc_err[source];
  end

  fdl_tx_queues #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_tx_queues (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dma_wr_line_valid_i(dma_wr_line_valid),
      .dma_wr_line_i      (dma_wr_line),
      .dma_wr_line_ready_o(dma_wr_line_ready),
      .dma_wr_hdr_valid_i (dma_wr_hdr_valid),
      .dma_wr_hdr_i       (dma_wr_hdr),
      .dma_wr_hdr_ready_o (dma_wr_hdr_ready),
      .dma_wr_queued_o    (dma_wr_queued),
      .np_done_o          (np_done),
      .np_done_func_o     (np_done_func),
      .atc_np_done_o      (atc_np_done),
      .dma_rd_valid_i     (dma_rd_valid),
      .dma_rd_i           (dma_rd),
      .dma_rd_ready_o     (dma_rd_ready),
      .cpl_line_valid_i   (cpl_line_valid),
      .cpl_line_i         (cpl_line),
      .cpl_line_ready_o   (cpl_line_ready),
      .cpl_hdr_valid_i    (cpl_hdr_valid),
      .cpl_hdr_i          (cpl_hdr),
      .cpl_hdr_ready_o    (cpl_hdr_ready),
      .cpl_share_done_o   (cpl_share_done),
      .cpl_share_done_func_o(cpl_share_done_func),
      .cpl_share_done_units_o(cpl_share_done_units),
      .misc_valid_i       (misc_valid),
      .misc_desc_i        (misc_desc),
      .misc_line_i        (misc_line),
      .misc_ready_o       (misc_ready),
      .p_valid_o          (p_valid),
      .p_chunk_o          (p_chunk),
      .p_ready_i          (p_ready),
      .np_valid_o         (np_valid),
      .np_tlp_o           (np_tlp),
      .np_ready_i         (np_ready),
      .func_in_reset_i    (func_in_reset),
      .link_down_i        (link_down),
      .np_purge_valid_o   (np_purge_valid),
      .np_purge_tag_o     (np_purge_tag),
      .xlat_release_o     (txq_xlat_release),
      .tx_ok_i            (tx_ok),
      .debit_o            (debit),
      .debit_pool_i       (debit_pool),
      .func_busy_o        (busy_txq),
      .posted_stall_o     (posted_stall),
      .stat_o             (stat_txq)
  );

  // Credits of a malformed TLP the unpacker dropped are taken and freed at once.
  // The peer may reach Up first and send while we are still in Init, so Init
  // returns them too. In Retrain the link down that follows sets them afresh.
  credit_free_t credit_take_all  [3];
  credit_free_t credit_free_all  [3];
  credit_free_t malformed_return;

  always_comb begin
    malformed_return = malformed_free;
    malformed_return.valid = malformed_free.valid && (link_up || link_state == LINK_INIT);
  end

  assign credit_take_all[0] = credit_take[0];
  assign credit_take_all[1] = credit_take[1];
  assign credit_take_all[2] = malformed_return;
  assign credit_free_all[0] = credit_free[0];
  assign credit_free_all[1] = credit_free[1];
  assign credit_free_all[2] = malformed_return;

  fdl_credit_manager #(
      .NUM_CREDIT_PORTS(3)
  ) u_credit_manager (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_state_i      (link_state),
      .flit_boundary_i   (flit_boundary),
      .rx_cu_valid_i     (rx_cu_valid),
      .rx_cu_i           (rx_cu),
      .cu_o              (cu),
      .cu_taken_i        (cu_taken),
      .credit_take_i     (credit_take_all),
      .credit_free_i     (credit_free_all),
      .partition_i       (partition),
      .partition_commit_i(partition_commit),
      .credits_ready_o   (credits_ready),
      .tx_ok_o           (tx_ok),
      .debit_i           (debit),
      .debit_pool_o      (debit_pool)
  );

  fdl_flit_packer u_flit_packer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_state_i  (link_state),
      .p_valid_i     (p_valid),
      .p_chunk_i     (p_chunk),
      .p_ready_o     (p_ready),
      .np_valid_i    (np_valid),
      .np_tlp_i      (np_tlp),
      .np_ready_o    (np_ready),
      .flit_full_o   (flit_full),
      .flit_partial_o(flit_partial),
      .flit_take_i   (flit_take),
      .flit_body_o   (flit_body),
      .xlat_release_o(packer_xlat_release),
      .tlp_count_o   (tlp_tx_count)
  );

  fdl_flit_framer u_flit_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_state_i   (link_state),
      .phy_tx_ready_i (phy_tx_ready_i),
      .phy_tx_valid_o (phy_tx_valid_o),
      .phy_tx_flit_o  (phy_tx_flit_o),
      .flit_full_i    (flit_full),
      .flit_partial_i (flit_partial),
      .flit_take_o    (flit_take),
      .flit_body_i    (flit_body),
      .new_allowed_i  (new_allowed),
      .new_seq_i      (new_seq),
      .new_take_o     (new_take),
      .replay_due_i   (replay_due),
      .replay_ready_i (replay_ready),
      .replay_seq_i   (replay_seq),
      .replay_body_i  (replay_body),
      .replay_take_o  (replay_take),
      .nop_seq_i      (nop_seq),
      .ack_info_i     (ack_info),
      .ack_taken_o    (ack_taken),
      .cu_i           (cu),
      .cu_taken_o     (cu_taken),
      .flit_boundary_o(flit_boundary),
      .stat_o         (stat_framer)
  );

  fdl_replay_buffer u_replay_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_state_i  (link_state),
      .new_allowed_o (new_allowed),
      .new_seq_o     (new_seq),
      .new_take_i    (new_take),
      .store_body_i  (flit_body),
      .replay_due_o  (replay_due),
      .replay_ready_o(replay_ready),
      .replay_seq_o  (replay_seq),
      .replay_body_o (replay_body),
      .replay_take_i (replay_take),
      .nop_seq_o     (nop_seq),
      .rx_ack_valid_i(rx_ack_valid),
      .rx_ack_i      (rx_ack),
      .retrain_req_o (retrain_req),
      .stat_o        (stat_replay)
  );

  fdl_link_ctrl u_link_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phy_link_up_i   (phy_link_up_i),
      .sw_link_down_i  (sw_link_down),
      .sw_retrain_i    (sw_retrain),
      .retrain_req_i   (retrain_req),
      .rx_retrain_req_i(rx_retrain_req),
      .credits_ready_i (credits_ready),
      .rx_flit_good_i  (rx_flit_good),
      .link_state_o    (link_state),
      .phy_retrain_o   (phy_retrain_o)
  );

  //--------------------------------------------------------------------------
  // Receive path
  //--------------------------------------------------------------------------

  fdl_rx_flit_checker u_rx_flit_checker (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .phy_rx_valid_i            (phy_rx_valid_i),
      .phy_rx_flit_i             (phy_rx_flit_i),
      .phy_rx_fec_corrected_i    (phy_rx_fec_corrected_i),
      .phy_rx_fec_uncorrectable_i(phy_rx_fec_uncorrectable_i),
      .link_down_i               (link_down),
      .ack_info_o                (ack_info),
      .ack_taken_i               (ack_taken),
      .rx_ack_valid_o            (rx_ack_valid),
      .rx_ack_o                  (rx_ack),
      .rx_cu_valid_o             (rx_cu_valid),
      .rx_cu_o                   (rx_cu),
      .rx_flit_good_o            (rx_flit_good),
      .flit_valid_o              (rx_flit_valid),
      .flit_o                    (rx_flit),
      .flit_ready_i              (rx_flit_ready),
      .stat_o                    (stat_checker)
  );

  // Both request lanes carry payload lines into the receive buffer
  fdl_tlp_unpacker u_tlp_unpacker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flit_valid_i   (rx_flit_valid),
      .flit_i         (rx_flit),
      .flit_ready_o   (rx_flit_ready),
      .link_down_i    (link_down),
      .req0_valid_o   (req0_valid),
      .req0_o         (req0),
      .req0_ready_i   (req0_ready),
      .req1_valid_o   (req1_valid),
      .req1_o         (req1),
      .req1_ready_i   (req1_ready),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .cpl_bare_valid_o(cpl_bare_valid),
      .cpl_bare_o     (cpl_bare),
      .ats_cpl_valid_o(ats_cpl_valid),
      .ats_cpl_o      (ats_cpl),
      .msg_cpl_valid_o(msg_cpl_valid),
      .msg_cpl_o      (msg_cpl),
      .credit_free_o  (malformed_free),
      .err_o          (err_event[2]),
      .stat_o         (stat_unpacker),
      .tlp_count_o    (tlp_rx_count),
      .retrain_req_o  (rx_retrain_req)
  );

  fdl_cpl_tracker #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_cpl_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tag_valid_o     (tag_valid),
      .tag_o           (tag),
      .tag_gen_o       (tag_gen),
      .tag_alloc_i     (tag_alloc),
      .tag_req_i       (tag_req),
      .sent_valid_i    (tag_sent_valid),
      .sent_tag_i      (tag_sent),
      .sent_func_i     (tag_sent_func),
      .cancel_valid_i  (tag_cancel_valid),
      .cancel_tag_i    (tag_cancel),
      .cpl_valid_i     (cpl_valid),
      .cpl_i           (cpl),
      .cpl_bare_valid_i(cpl_bare_valid),
      .cpl_bare_i      (cpl_bare),
      .p_retired_i     (p_retired),
      .np_purge_valid_i(np_purge_valid),
      .np_purge_tag_i  (np_purge_tag),
      .cto_code_i      (cto_code),
      .func_in_reset_i (func_in_reset),
      .link_down_i     (link_down),
      .s_axi_rid_o     (s_axi_rid_o),
      .s_axi_rdata_o   (s_axi_rdata_o),
      .s_axi_rresp_o   (s_axi_rresp_o),
      .s_axi_rlast_o   (s_axi_rlast_o),
      .s_axi_rvalid_o  (s_axi_rvalid_o),
      .s_axi_rready_i  (s_axi_rready_i),
      .err_o           (err_event[1]),
      .err_bare_o      (err_event[BARE_ERR_SOURCE]),
      .func_busy_o     (busy_tracker)
  );

  fdl_rx_buffer #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_rx_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req0_valid_i    (req0_valid),
      .req0_i          (req0),
      .req0_ready_o    (req0_ready),
      .req1_valid_i    (req1_valid),
      .req1_i          (req1),
      .req1_ready_o    (req1_ready),
      .bar_cfg_i       (bar_cfg),
      .func_in_reset_i (func_in_reset),
      .posted_stall_i  (posted_stall),
      .func_contained_i(func_contained),
      .link_down_i     (link_down),
      .credit_take_o   (credit_take),
      .credit_free_o   (credit_free),
      .cfg_valid_o     (cfg_valid),
      .cfg_o           (cfg),
      .cfg_ready_i     (cfg_ready),
      .msg_valid_o     (rx_msg_valid),
      .msg_o           (rx_msg),
      .msg_ready_i     (rx_msg_ready),
      .inv_valid_o     (inv_valid),
      .inv_o           (inv),
      .inv_ready_i     (inv_ready),
      .misc_valid_o    (misc_valid[MISC_UR]),
      .misc_desc_o     (misc_desc[MISC_UR]),
      .misc_line_o     (misc_line[MISC_UR]),
      .misc_ready_i    (misc_ready[MISC_UR]),
      .mgr_wr_valid_o  (mgr_wr_valid),
      .mgr_wr_o        (mgr_wr),
      .mgr_wr_ready_i  (mgr_wr_ready),
      .mgr_rd_valid_o  (mgr_rd_valid),
      .mgr_rd_o        (mgr_rd),
      .mgr_rd_ready_i  (mgr_rd_ready),
      .mgr_retire_i    (mgr_retire),
      .cpl_share_done_i(cpl_share_done),
      .cpl_share_done_func_i(cpl_share_done_func),
      .cpl_share_done_units_i(cpl_share_done_units),
      .rd_units_back_i (rd_units_back),
      .rd_units_back_func_i(rd_units_back_func),
      .rd_units_back_units_i(rd_units_back_units),
      .p_retired_o     (p_retired),
      .err_o           (err_event[3]),
      .func_busy_o     (busy_rxb)
  );

  fdl_axi_mgr #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_axi_mgr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (mgr_wr_valid),
      .wr_i            (mgr_wr),
      .wr_ready_o      (mgr_wr_ready),
      .rd_valid_i      (mgr_rd_valid),
      .rd_i            (mgr_rd),
      .rd_ready_o      (mgr_rd_ready),
      .retire_o        (mgr_retire),
      .p_retired_i     (p_retired),
      .func_in_reset_i (func_in_reset),
      .link_down_i     (link_down),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
      .m_axi_awuser_o  (m_axi_awuser_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arlock_o  (m_axi_arlock_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arqos_o   (m_axi_arqos_o),
      .m_axi_aruser_o  (m_axi_aruser_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .cpl_line_valid_o(cpl_line_valid),
      .cpl_line_o      (cpl_line),
      .cpl_line_ready_i(cpl_line_ready),
      .cpl_hdr_valid_o (cpl_hdr_valid),
      .cpl_hdr_o       (cpl_hdr),
      .cpl_hdr_ready_i (cpl_hdr_ready),
      .rd_units_back_o (rd_units_back),
      .rd_units_back_func_o(rd_units_back_func),
      .rd_units_back_units_o(rd_units_back_units),
      .err_o           (err_event[4]),
      .func_busy_o     (busy_mgr)
  );

  //--------------------------------------------------------------------------
  // Functions, message port and registers
  //--------------------------------------------------------------------------

  fdl_func_manager #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_func_manager (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
      .cfg_ready_o    (cfg_ready),
      .misc_valid_o   (misc_valid[MISC_CFG]),
      .misc_desc_o    (misc_desc[MISC_CFG]),
      .misc_line_o    (misc_line[MISC_CFG]),
      .misc_ready_i   (misc_ready[MISC_CFG]),
      .flit_boundary_i(flit_boundary),
      .func_busy_i    (func_busy),
      .pf_bar_log2_i  (pf_bar_log2),
      .vf_bar_log2_i  (vf_bar_log2),
      .bar_cfg_o      (bar_cfg),
      .cto_code_o     (cto_code_list),
      .func_in_reset_o(func_in_reset),
      .ats_enable_o   (ats_enable),
      .err_o          (err_event[5])
  );

  fdl_msg_port #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_msg_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .msg_tx_valid_i (msg_tx_valid_i),
      .msg_tx_ready_o (msg_tx_ready_o),
      .msg_tx_hdr_i   (msg_tx_hdr_i),
      .msg_tx_data_i  (msg_tx_data_i),
      .msg_rx_valid_o (msg_rx_valid_o),
      .msg_rx_ready_i (msg_rx_ready_i),
      .msg_rx_hdr_o   (msg_rx_hdr_o),
      .msg_rx_data_o  (msg_rx_data_o),
      .msg_valid_i    (rx_msg_valid),
      .msg_i          (rx_msg),
      .msg_ready_o    (rx_msg_ready),
      .msg_cpl_valid_i(msg_cpl_valid),
      .msg_cpl_i      (msg_cpl),
      .misc_valid_o   (misc_valid[MISC_MSG]),
      .misc_desc_o    (misc_desc[MISC_MSG]),
      .misc_line_o    (misc_line[MISC_MSG]),
      .misc_ready_i   (misc_ready[MISC_MSG]),
      .link_down_i    (link_down),
      .func_in_reset_i(func_in_reset),
      .err_o          (err_event[6]),
      .func_busy_o    (busy_msg)
  );

  fdl_err_unit #(
      .NUM_FUNCTIONS  (NUM_FUNCTIONS),
      .NUM_ERR_SOURCES(NUM_ERR_SOURCES),
      .STAT_INC_W     (STAT_INC_W)
  ) u_err_unit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pclk_i            (pclk_i),
      .preset_ni         (preset_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .err_i             (err_event),
      .stat_inc_i        (stat_inc),
      .link_state_i      (link_state),
      .func_in_reset_i   (func_in_reset),
      .sw_link_down_o    (sw_link_down),
      .sw_retrain_o      (sw_retrain),
      .tc_vc_map_o       (tc_vc_map),
      .pf_bar_log2_o     (pf_bar_log2),
      .vf_bar_log2_o     (vf_bar_log2),
      .partition_o       (partition),
      .partition_commit_o(partition_commit),
      .func_contained_o  (func_contained),
      .irq_o             (irq_o)
  );

endmodule
