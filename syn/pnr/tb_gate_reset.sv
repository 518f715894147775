// Gate-level reset check of fdl_top: every control output known after reset from X
module tb_gate_reset;
  timeunit 1ps;
  timeprecision 1ps;

  import fdl_pkg::*;

  localparam time CorePeriod = 2083ps;
  localparam time ApbPeriod = 10000ps;
  localparam int unsigned ResetCycles = 32;
  localparam int unsigned WatchCycles = 200;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic preset_n = 1'b0;

  always #(CorePeriod / 2) clk = ~clk;
  always #(ApbPeriod / 2) pclk = ~pclk;

  // Control outputs
  logic phy_tx_valid;
  logic phy_retrain;
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic msg_tx_ready;
  logic msg_rx_valid;
  logic pready;
  logic pslverr;
  logic irq;

  // Data outputs, not checked
  logic [FLIT_W-1:0] phy_tx_flit;
  logic [AXI_ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic [AXI_ID_W-1:0] s_rid;
  logic [AXI_DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic [AXI_ID_W-1:0] m_awid;
  logic [AXI_ADDR_W-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [3:0] m_awqos;
  logic [AXI_USER_W-1:0] m_awuser;
  logic [AXI_DATA_W-1:0] m_wdata;
  logic [AXI_STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic [AXI_ID_W-1:0] m_arid;
  logic [AXI_ADDR_W-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arlock;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [3:0] m_arqos;
  logic [AXI_USER_W-1:0] m_aruser;
  logic [TLP_HDR_W-1:0] msg_rx_hdr;
  logic [MSG_DATA_W-1:0] msg_rx_data;
  logic [APB_DATA_W-1:0] prdata;

  // Every input is held at zero, so the block sees an idle link and idle ports
  fdl_top u_top (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pclk_i(pclk),
      .preset_ni(preset_n),
      .phy_tx_ready_i(1'b0),
      .phy_tx_valid_o(phy_tx_valid),
      .phy_tx_flit_o(phy_tx_flit),
      .phy_retrain_o(phy_retrain),
      .phy_link_up_i(1'b0),
      .phy_rx_valid_i(1'b0),
      .phy_rx_flit_i('0),
      .phy_rx_fec_corrected_i('0),
      .phy_rx_fec_uncorrectable_i('0),
      .s_axi_awid_i('0),
      .s_axi_awaddr_i('0),
      .s_axi_awlen_i('0),
      .s_axi_awsize_i('0),
      .s_axi_awburst_i('0),
      .s_axi_awlock_i(1'b0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i('0),
      .s_axi_awqos_i('0),
      .s_axi_awuser_i('0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_awready),
      .s_axi_wdata_i('0),
      .s_axi_wstrb_i('0),
      .s_axi_wlast_i(1'b0),
      .s_axi_wvalid_i(1'b0),
      .s_axi_wready_o(s_wready),
      .s_axi_bid_o(s_bid),
      .s_axi_bresp_o(s_bresp),
      .s_axi_bvalid_o(s_bvalid),
      .s_axi_bready_i(1'b0),
      .s_axi_arid_i('0),
      .s_axi_araddr_i('0),
      .s_axi_arlen_i('0),
      .s_axi_arsize_i('0),
      .s_axi_arburst_i('0),
      .s_axi_arlock_i(1'b0),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i('0),
      .s_axi_arqos_i('0),
      .s_axi_aruser_i('0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_arready),
      .s_axi_rid_o(s_rid),
      .s_axi_rdata_o(s_rdata),
      .s_axi_rresp_o(s_rresp),
      .s_axi_rlast_o(s_rlast),
      .s_axi_rvalid_o(s_rvalid),
      .s_axi_rready_i(1'b0),
      .m_axi_awid_o(m_awid),
      .m_axi_awaddr_o(m_awaddr),
      .m_axi_awlen_o(m_awlen),
      .m_axi_awsize_o(m_awsize),
      .m_axi_awburst_o(m_awburst),
      .m_axi_awlock_o(m_awlock),
      .m_axi_awcache_o(m_awcache),
      .m_axi_awprot_o(m_awprot),
      .m_axi_awqos_o(m_awqos),
      .m_axi_awuser_o(m_awuser),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o(m_wdata),
      .m_axi_wstrb_o(m_wstrb),
      .m_axi_wlast_o(m_wlast),
      .m_axi_wvalid_o(m_wvalid),
      .m_axi_wready_i(1'b0),
      .m_axi_bid_i('0),
      .m_axi_bresp_i('0),
      .m_axi_bvalid_i(1'b0),
      .m_axi_bready_o(m_bready),
      .m_axi_arid_o(m_arid),
      .m_axi_araddr_o(m_araddr),
      .m_axi_arlen_o(m_arlen),
      .m_axi_arsize_o(m_arsize),
      .m_axi_arburst_o(m_arburst),
      .m_axi_arlock_o(m_arlock),
      .m_axi_arcache_o(m_arcache),
      .m_axi_arprot_o(m_arprot),
      .m_axi_arqos_o(m_arqos),
      .m_axi_aruser_o(m_aruser),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i('0),
      .m_axi_rdata_i('0),
      .m_axi_rresp_i('0),
      .m_axi_rlast_i(1'b0),
      .m_axi_rvalid_i(1'b0),
      .m_axi_rready_o(m_rready),
      .msg_tx_valid_i(1'b0),
      .msg_tx_ready_o(msg_tx_ready),
      .msg_tx_hdr_i('0),
      .msg_tx_data_i('0),
      .msg_rx_valid_o(msg_rx_valid),
      .msg_rx_ready_i(1'b0),
      .msg_rx_hdr_o(msg_rx_hdr),
      .msg_rx_data_o(msg_rx_data),
      .psel_i(1'b0),
      .penable_i(1'b0),
      .pwrite_i(1'b0),
      .paddr_i('0),
      .pwdata_i('0),
      .pstrb_i('0),
      .pprot_i('0),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  logic [16:0] controls;
  assign controls = {
    phy_tx_valid,
    phy_retrain,
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    msg_tx_ready,
    msg_rx_valid,
    pready,
    pslverr,
    irq
  };

  localparam string ControlNames[17] = '{
      "phy_tx_valid_o",
      "phy_retrain_o",
      "s_axi_awready_o",
      "s_axi_wready_o",
      "s_axi_bvalid_o",
      "s_axi_arready_o",
      "s_axi_rvalid_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_bready_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "msg_tx_ready_o",
      "msg_rx_valid_o",
      "pready_o",
      "pslverr_o",
      "irq_o"
  };

  int unsigned unknown_count = 0;

  task automatic check_controls(input string when);
    for (int index = 0; index < 17; index++) begin
      if ($isunknown(controls[16-index])) begin
        unknown_count++;
        $error("%s is unknown %s", ControlNames[index], when);
      end
    end
  endtask

  initial begin
    // Both resets asserted from time zero, released on their own clock
    repeat (ResetCycles) @(posedge pclk);
    @(negedge pclk);
    preset_n = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    @(negedge clk);
    check_controls("in the first cycle after reset");
    for (int cycle = 0; cycle < WatchCycles; cycle++) begin
      @(negedge clk);
      check_controls($sformatf("%0d cycles after reset", cycle + 2));
      if (unknown_count > 0) break;
    end

    if (unknown_count == 0) $display("TEST PASSED: gate_reset");
    $finish;
  end
endmodule
