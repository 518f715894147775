// AXI manager busy bound: a function in reset is never busy here
//
// The manager finishes what it still holds of a function in reset after the reset, so
// the bound is zero cycles and needs nothing from the memory. Every input is free, the
// B and R channels included. The unit is built for all 64 functions, because its busy
// counters do not elaborate with fewer, and the traffic uses functions 0 to 3.

module fdl_axi_mgr_busy_fv
  import fdl_pkg::*;
  import fdl_rx_pkg::*;
#(
    localparam int unsigned NumFunctions = 4,
    localparam int unsigned ReadSlots = 2,
    localparam int unsigned BuiltFunctions = NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 wr_valid_i,
    input mgr_wr_beat_t                         wr_i,
    input logic                                 rd_valid_i,
    input mgr_rd_req_t                          rd_i,
    input logic [NUM_VCS-1:0][TICKET_W-1:0]     p_retired_i,
    input logic [NumFunctions-1:0]              in_reset_i,
    input logic                                 link_down_i,
    input logic                                 awready_i,
    input logic                                 wready_i,
    input logic [AXI_ID_W-1:0]                  bid_i,
    input logic [1:0]                           bresp_i,
    input logic                                 bvalid_i,
    input logic                                 arready_i,
    input logic [AXI_ID_W-1:0]                  rid_i,
    input logic [AXI_DATA_W-1:0]                rdata_i,
    input logic [1:0]                           rresp_i,
    input logic                                 rlast_i,
    input logic                                 rvalid_i,
    input logic                                 cpl_line_ready_i,
    input logic                                 cpl_hdr_ready_i
);

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Traffic and resets of functions 0 to 3
  logic [BuiltFunctions-1:0] in_reset;

  assign in_reset = BuiltFunctions'(in_reset_i);

  always_comb begin
    assume (int'(wr_i.func) < NumFunctions);
    assume (int'(rd_i.func) < NumFunctions);
  end

  logic wr_ready;
  logic rd_ready;
  mgr_retire_t retire;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic [AXI_USER_W-1:0] awuser;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic [AXI_USER_W-1:0] aruser;
  logic arvalid;
  logic rready;
  logic cpl_line_valid;
  logic [LINE_W-1:0] cpl_line;
  logic cpl_hdr_valid;
  txq_desc_t cpl_hdr;
  err_event_t err;
  logic [BuiltFunctions-1:0] busy;

  fdl_axi_mgr #(
      .NUM_FUNCTIONS(BuiltFunctions),
      .READ_SLOTS   (ReadSlots)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (wr_valid_i),
      .wr_i            (wr_i),
      .wr_ready_o      (wr_ready),
      .rd_valid_i      (rd_valid_i),
      .rd_i            (rd_i),
      .rd_ready_o      (rd_ready),
      .retire_o        (retire),
      .p_retired_i     (p_retired_i),
      .func_in_reset_i (in_reset),
      .link_down_i     (link_down_i),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awlock_o  (awlock),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awqos_o   (awqos),
      .m_axi_awuser_o  (awuser),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready_i),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready_i),
      .m_axi_bid_i     (bid_i),
      .m_axi_bresp_i   (bresp_i),
      .m_axi_bvalid_i  (bvalid_i),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arlock_o  (arlock),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arqos_o   (arqos),
      .m_axi_aruser_o  (aruser),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready_i),
      .m_axi_rid_i     (rid_i),
      .m_axi_rdata_i   (rdata_i),
      .m_axi_rresp_i   (rresp_i),
      .m_axi_rlast_i   (rlast_i),
      .m_axi_rvalid_i  (rvalid_i),
      .m_axi_rready_o  (rready),
      .cpl_line_valid_o(cpl_line_valid),
      .cpl_line_o      (cpl_line),
      .cpl_line_ready_i(cpl_line_ready_i),
      .cpl_hdr_valid_o (cpl_hdr_valid),
      .cpl_hdr_o       (cpl_hdr),
      .cpl_hdr_ready_i (cpl_hdr_ready_i),
      .err_o           (err),
      .func_busy_o     (busy)
  );

  // Property
  always_comb begin
    if (!init_q) begin
      assert ((busy & in_reset) == '0);
    end
  end

  // Reachability: function 0 busy with a write whose AW waits on a stalled memory, then
  // quiet in the first cycle of its reset while the AW still waits, and function 1 quiet
  // in reset while the read side still holds it after its AR was taken
  logic [NumFunctions-1:0] in_reset_q;
  logic [NumFunctions-1:0] busy_q;
  logic aw_wait_q;
  logic ar_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '0;
      busy_q <= '0;
      aw_wait_q <= 1'b0;
      ar_taken_q <= 1'b0;
    end else begin
      in_reset_q <= in_reset_i;
      busy_q <= busy[NumFunctions-1:0];
      aw_wait_q <= awvalid && !awready_i && awuser[FUNC_W-1:0] == '0;
      if (arvalid && arready_i && aruser[FUNC_W-1:0] == FUNC_W'(1)) begin
        ar_taken_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (busy_q[0] && aw_wait_q && in_reset_i[0] && !in_reset_q[0] && awvalid &&
             awuser[FUNC_W-1:0] == '0 && !busy[0]);
      cover (in_reset_i[1] && ar_taken_q && u_dut.u_rd.func_busy_o[1] && !busy[1]);
    end
  end

  logic unused;
  assign unused = ^{busy[BuiltFunctions-1:NumFunctions], wr_ready, rd_ready, retire, awid, awaddr, awlen, awsize, awburst, awlock,
                    awcache, awprot, awqos, wdata, wstrb, wlast, wvalid, bready, arid, araddr,
                    arlen, arsize, arburst, arlock, arcache, arprot, arqos, rready,
                    cpl_line_valid, cpl_line, cpl_hdr_valid, cpl_hdr, err};

endmodule
