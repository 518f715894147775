// AXI manager port for inbound host requests: write and read channels

`include "fdl_assert.svh"

module fdl_axi_mgr #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned READ_SLOTS    = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Receive buffer
    input  logic                     wr_valid_i,
    input  fdl_rx_pkg::mgr_wr_beat_t wr_i,
    output logic                     wr_ready_o,
    input  logic                     rd_valid_i,
    input  fdl_rx_pkg::mgr_rd_req_t  rd_i,
    output logic                     rd_ready_o,
    output fdl_rx_pkg::mgr_retire_t  retire_o,

    input logic [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_i,
    input logic [   NUM_FUNCTIONS-1:0]                        func_in_reset_i,
    input logic                                               link_down_i,

    // AXI manager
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

    // Completions to the transmit queues
    output logic                                     cpl_line_valid_o,
    output logic               [fdl_pkg::LINE_W-1:0] cpl_line_o,
    input  logic                                     cpl_line_ready_i,
    output logic                                     cpl_hdr_valid_o,
    output fdl_pkg::txq_desc_t                       cpl_hdr_o,
    input  logic                                     cpl_hdr_ready_i,

    // Completion share units of a read that ends without a completion
    output logic                       rd_units_back_o,
    output logic [fdl_pkg::FUNC_W-1:0] rd_units_back_func_o,
    output logic [                1:0] rd_units_back_units_o,

    output fdl_pkg::err_event_t                     err_o,
    output logic                [NUM_FUNCTIONS-1:0] func_busy_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  logic [NUM_FUNCTIONS-1:0] write_busy;
  logic [NUM_FUNCTIONS-1:0] read_busy;
  logic out_of_reset_q;
  logic b_valid;
  logic r_valid;

  // The units take every B and R beat, so both readies only wait for the end
  // of reset, as the FIFOs' input readies do, to avoid a response that the
  // reset would lose.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign m_axi_bready_o = out_of_reset_q;
  assign m_axi_rready_o = out_of_reset_q;
  assign b_valid = m_axi_bvalid_i && out_of_reset_q;
  assign r_valid = m_axi_rvalid_i && out_of_reset_q;

  fdl_axi_mgr_wr #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_wr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_i(wr_i),
      .wr_ready_o(wr_ready_o),
      .func_in_reset_i(func_in_reset_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o(m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awqos_o(m_axi_awqos_o),
      .m_axi_awuser_o(m_axi_awuser_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(b_valid),
      .retire_o(retire_o),
      .err_o(err_o),
      .func_busy_o(write_busy)
  );

  fdl_axi_mgr_rd #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .READ_SLOTS(READ_SLOTS)
  ) u_rd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_valid_i(rd_valid_i),
      .rd_i(rd_i),
      .rd_ready_o(rd_ready_o),
      .p_retired_i(p_retired_i),
      .func_in_reset_i(func_in_reset_i),
      .link_down_i(link_down_i),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o(m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_arqos_o(m_axi_arqos_o),
      .m_axi_aruser_o(m_axi_aruser_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(r_valid),
      .cpl_line_valid_o(cpl_line_valid_o),
      .cpl_line_o(cpl_line_o),
      .cpl_line_ready_i(cpl_line_ready_i),
      .cpl_hdr_valid_o(cpl_hdr_valid_o),
      .cpl_hdr_o(cpl_hdr_o),
      .cpl_hdr_ready_i(cpl_hdr_ready_i),
      .rd_units_back_o(rd_units_back_o),
      .rd_units_back_func_o(rd_units_back_func_o),
      .rd_units_back_units_o(rd_units_back_units_o),
      .func_busy_o(read_busy)
  );

  // A function in reset is never busy here. Its writes are dropped unless their
  // AW was presented, and those go out whole whenever the memory takes them. Its
  // reads are answered UR, without AR unless the AR was issued, whenever the
  // read data of those arrives. Neither depends on the reset lasting, so a
  // stalled memory never holds the reset.
  assign func_busy_o = (write_busy | read_busy) & ~func_in_reset_i;

  `FDL_ASSERT_KNOWN(BusyKnown, func_busy_o)
  `FDL_ASSERT(NoResponseInReset, !out_of_reset_q |-> !m_axi_bready_o && !m_axi_rready_o)

  // Nothing of a function in reset is issued after its reset began, except the
  // rest of a write whose AW was presented before: no new AW in any cycle of
  // the reset, and no new AR after its first cycle (AR is registered, so a read
  // issued in the cycle before the reset may appear in its first cycle). The W
  // channel carries only beats of writes whose AW went out (fdl_axi_mgr_wr).
  logic aw_held_q;
  logic ar_held_q;
  logic [NUM_FUNCTIONS-1:0] func_in_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q       <= 1'b0;
      ar_held_q       <= 1'b0;
      func_in_reset_q <= '0;
    end else begin
      aw_held_q       <= m_axi_awvalid_o && !m_axi_awready_i;
      ar_held_q       <= m_axi_arvalid_o && !m_axi_arready_i;
      func_in_reset_q <= func_in_reset_i;
    end
  end

  `FDL_ASSERT(NoNewWriteInReset,
              m_axi_awvalid_o && !aw_held_q |-> !func_in_reset_i[m_axi_awuser_o[FUNC_W-1:0]])
  `FDL_ASSERT(NoNewReadInReset,
              m_axi_arvalid_o && !ar_held_q |-> !func_in_reset_q[m_axi_aruser_o[FUNC_W-1:0]])
  `FDL_ASSERT(NotBusyInReset, (func_busy_o & func_in_reset_i) == '0)

endmodule
