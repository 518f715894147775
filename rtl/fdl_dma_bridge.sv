// DMA bridge: the accelerator's AXI subordinate port, AW, W, B and AR
//
// Writes become posted TLPs of at most 512 bytes and reads become 256-byte
// read requests, one completion tracker tag each. R is returned by the
// completion tracker. Every request is checked once, when it is taken: an
// unsupported burst, or a function in reset, contained or without bus master
// enable, or a link that is not up, is answered with SLVERR.

`include "fdl_assert.svh"

module fdl_dma_bridge #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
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
    input fdl_pkg::func_vec_t       func_contained_i,
    input fdl_pkg::bar_cfg_t        bar_cfg_i,

    // Transmit queues
    output logic                                     dma_wr_line_valid_o,
    output logic               [fdl_pkg::LINE_W-1:0] dma_wr_line_o,
    input  logic                                     dma_wr_line_ready_i,
    output logic                                     dma_wr_hdr_valid_o,
    output fdl_pkg::txq_desc_t                       dma_wr_hdr_o,
    input  logic                                     dma_wr_hdr_ready_i,
    output logic                                     dma_rd_valid_o,
    output fdl_pkg::txq_desc_t                       dma_rd_o,
    input  logic                                     dma_rd_ready_i,

    // Completion tracker tags
    input  logic                                           tag_valid_i,
    input  logic                      [fdl_pkg::TAG_W-1:0] tag_i,
    input  logic                      [fdl_pkg::GEN_W-1:0] tag_gen_i,
    output logic                                           tag_alloc_o,
    output fdl_dma_pkg::dma_tag_req_t                      tag_req_o,

    output fdl_pkg::err_event_t err_o,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;

  err_event_t write_err, read_err;
  logic write_err_ready, read_err_ready;
  func_vec_t write_busy, read_busy;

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
      .dma_wr_line_valid_o(dma_wr_line_valid_o),
      .dma_wr_line_o      (dma_wr_line_o),
      .dma_wr_line_ready_i(dma_wr_line_ready_i),
      .dma_wr_hdr_valid_o (dma_wr_hdr_valid_o),
      .dma_wr_hdr_o       (dma_wr_hdr_o),
      .dma_wr_hdr_ready_i (dma_wr_hdr_ready_i),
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
      .dma_rd_valid_o  (dma_rd_valid_o),
      .dma_rd_o        (dma_rd_o),
      .dma_rd_ready_i  (dma_rd_ready_i),
      .tag_valid_i     (tag_valid_i),
      .tag_i           (tag_i),
      .tag_gen_i       (tag_gen_i),
      .tag_alloc_o     (tag_alloc_o),
      .tag_req_o       (tag_req_o),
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

  `FDL_ASSERT(TagTakenWhenOffered, tag_alloc_o |-> tag_valid_i)
  `FDL_ASSERT_KNOWN(ErrValidKnown, err_o.valid)

endmodule
