// DMA bridge: the accelerator's AXI subordinate port, AW, W, B and AR
//
// Writes become posted TLPs of at most 512 bytes and reads become 256-byte
// read requests, one completion tracker tag each. R is returned by the
// completion tracker. Requests of functions with translation enabled are
// looked up once before they are split, writes on lookup port 0 and reads on
// port 1, and a translated request that ends without queueing its last TLP
// gives its epoch back on xlat_release_o.

`include "fdl_assert.svh"

module fdl_dma_bridge #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned QueuedW = fdl_dma_pkg::DMA_QUEUED_W
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI subordinate, write channels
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

    // AXI subordinate, read address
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

    input logic               [7:0] tc_vc_map_i,
    input logic                     link_up_i,
    input fdl_pkg::func_vec_t       func_in_reset_i,
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,
    input fdl_pkg::func_vec_t       func_contained_i,
    input fdl_pkg::bar_cfg_t        bar_cfg_i,

    // Translation, port 0 for writes and 1 for reads
    input  fdl_pkg::func_vec_t ats_enable_i,
    output logic               lookup_valid_o[2],
    output fdl_pkg::atc_req_t  lookup_o      [2],
    input  logic               lookup_ready_i[2],
    input  logic               result_valid_i[2],
    input  fdl_pkg::atc_rsp_t  result_i      [2],
    output fdl_pkg::xlat_tag_t xlat_release_o,

    // Transmit queues
    output logic                                     dma_wr_line_valid_o,
    output logic               [fdl_pkg::LINE_W-1:0] dma_wr_line_o,
    input  logic                                     dma_wr_line_ready_i,
    output logic                                     dma_wr_hdr_valid_o,
    output fdl_pkg::txq_desc_t                       dma_wr_hdr_o,
    input  logic                                     dma_wr_hdr_ready_i,
    input  logic               [        QueuedW-1:0] dma_wr_queued_i[2],
    output logic                                     dma_rd_valid_o,
    output fdl_pkg::txq_desc_t                       dma_rd_o,
    input  logic                                     dma_rd_ready_i,
    input  logic                                     np_done_i,
    input  logic               [  fdl_pkg::FUNC_W-1:0] np_done_func_i,

    // Completion tracker tags
    input  logic                                           tag_valid_i,
    input  logic                      [fdl_pkg::TAG_W-1:0] tag_i,
    input  logic                      [fdl_pkg::GEN_W-1:0] tag_gen_i,
    output logic                                           tag_alloc_o,
    output fdl_dma_pkg::dma_tag_req_t                      tag_req_o,

    // Read requests sent, and read tags ended without a request
    output logic                       tag_sent_valid_o,
    output logic [ fdl_pkg::TAG_W-1:0] tag_sent_o,
    output logic [fdl_pkg::FUNC_W-1:0] tag_sent_func_o,
    output logic                       tag_cancel_valid_o,
    output logic [ fdl_pkg::TAG_W-1:0] tag_cancel_o,

    output fdl_pkg::err_event_t err_o,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;

  err_event_t write_err, read_err;
  logic write_err_ready, read_err_ready;
  func_vec_t write_busy, read_busy;
  logic write_release_valid, read_release_valid;
  logic write_release_ready, read_release_ready;
  xlat_tag_t write_release, read_release;
  logic read_last_q;

  // Lock, cache, protection and QoS attributes do not change a TLP. WLAST is
  // not needed because AWLEN counts the beats.
  logic unused_attributes;
  assign unused_attributes = ^{
      s_axi_awlock_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i, s_axi_wlast_i,
      s_axi_arlock_i, s_axi_arcache_i, s_axi_arprot_i, s_axi_arqos_i, s_axi_aruser_i[9],
      bar_cfg_i.pf_bar_base, bar_cfg_i.pf_bar_log2, bar_cfg_i.vf_bar_base,
      bar_cfg_i.vf_bar_log2, bar_cfg_i.num_vfs, bar_cfg_i.vf_enable, bar_cfg_i.mem_enable
  };

  fdl_dma_write #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axi_awid_i       (s_axi_awid_i),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_awlen_i      (s_axi_awlen_i),
      .s_axi_awsize_i     (s_axi_awsize_i),
      .s_axi_awburst_i    (s_axi_awburst_i),
      .s_axi_awuser_i     (s_axi_awuser_i),
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (s_axi_awready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_bid_o        (s_axi_bid_o),
      .s_axi_bresp_o      (s_axi_bresp_o),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .tc_vc_map_i        (tc_vc_map_i),
      .link_up_i          (link_up_i),
      .func_in_reset_i    (func_in_reset_i),
      .func_contained_i   (func_contained_i),
      .bus_master_i       (bar_cfg_i.bus_master),
      .ats_enable_i       (ats_enable_i),
      .lookup_valid_o     (lookup_valid_o[0]),
      .lookup_o           (lookup_o[0]),
      .lookup_ready_i     (lookup_ready_i[0]),
      .result_valid_i     (result_valid_i[0]),
      .result_i           (result_i[0]),
      .release_valid_o    (write_release_valid),
      .release_o          (write_release),
      .release_ready_i    (write_release_ready),
      .dma_wr_line_valid_o(dma_wr_line_valid_o),
      .dma_wr_line_o      (dma_wr_line_o),
      .dma_wr_line_ready_i(dma_wr_line_ready_i),
      .dma_wr_hdr_valid_o (dma_wr_hdr_valid_o),
      .dma_wr_hdr_o       (dma_wr_hdr_o),
      .dma_wr_hdr_ready_i (dma_wr_hdr_ready_i),
      .dma_wr_queued_i    (dma_wr_queued_i),
      .err_o              (write_err),
      .err_ready_i        (write_err_ready),
      .func_busy_o        (write_busy)
  );

  fdl_dma_read #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axi_arid_i    (s_axi_arid_i),
      .s_axi_araddr_i  (s_axi_araddr_i),
      .s_axi_arlen_i   (s_axi_arlen_i),
      .s_axi_arsize_i  (s_axi_arsize_i),
      .s_axi_arburst_i (s_axi_arburst_i),
      .s_axi_aruser_i  (s_axi_aruser_i),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (s_axi_arready_o),
      .tc_vc_map_i     (tc_vc_map_i),
      .link_up_i       (link_up_i),
      .func_in_reset_i (func_in_reset_i),
      .func_contained_i(func_contained_i),
      .bus_master_i    (bar_cfg_i.bus_master),
      .ats_enable_i    (ats_enable_i),
      .posted_stall_i  (posted_stall_i),
      .lookup_valid_o  (lookup_valid_o[1]),
      .lookup_o        (lookup_o[1]),
      .lookup_ready_i  (lookup_ready_i[1]),
      .result_valid_i  (result_valid_i[1]),
      .result_i        (result_i[1]),
      .release_valid_o (read_release_valid),
      .release_o       (read_release),
      .release_ready_i (read_release_ready),
      .dma_rd_valid_o  (dma_rd_valid_o),
      .dma_rd_o        (dma_rd_o),
      .dma_rd_ready_i  (dma_rd_ready_i),
      .np_done_i       (np_done_i),
      .np_done_func_i  (np_done_func_i),
      .tag_valid_i     (tag_valid_i),
      .tag_i           (tag_i),
      .tag_gen_i       (tag_gen_i),
      .tag_alloc_o     (tag_alloc_o),
      .tag_req_o       (tag_req_o),
      .tag_sent_valid_o  (tag_sent_valid_o),
      .tag_sent_o        (tag_sent_o),
      .tag_sent_func_o   (tag_sent_func_o),
      .tag_cancel_valid_o(tag_cancel_valid_o),
      .tag_cancel_o      (tag_cancel_o),
      .err_o           (read_err),
      .err_ready_i     (read_err_ready),
      .func_busy_o     (read_busy)
  );

  // One error event a cycle, writes first
  assign write_err_ready = 1'b1;
  assign read_err_ready  = !write_err.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else if (write_err.valid) begin
      err_o <= write_err;
    end else begin
      err_o <= read_err;
    end
  end

  assign func_busy_o = write_busy | read_busy;

  // One release a cycle, alternating when both sides have one
  assign write_release_ready = write_release_valid && (!read_release_valid || read_last_q);
  assign read_release_ready = read_release_valid && !write_release_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_last_q    <= 1'b0;
      xlat_release_o <= '0;
    end else begin
      if (write_release_ready) begin
        read_last_q <= 1'b0;
      end else if (read_release_ready) begin
        read_last_q <= 1'b1;
      end
      if (write_release_ready) begin
        xlat_release_o <= write_release;
      end else if (read_release_ready) begin
        xlat_release_o <= read_release;
      end else begin
        xlat_release_o <= '0;
      end
    end
  end

  `FDL_ASSERT(TagTakenWhenOffered, tag_alloc_o |-> tag_valid_i)
  `FDL_ASSERT_KNOWN(ErrValidKnown, err_o.valid)
  `FDL_ASSERT_KNOWN(ReleaseKnown, xlat_release_o.valid)
  `FDL_ASSERT(ReleaseValid, write_release_valid |-> write_release.valid)

endmodule
