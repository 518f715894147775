// One instance of the block with its port checks
module fdl_tb_dut
  import fdl_pkg::*;
  import fdl_tb_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      pclk_i,
  input  logic                      preset_ni,
  input  logic                      phy_tx_ready_i,
  output logic                      phy_tx_valid_o,
  output logic         [FLIT_W-1:0] phy_tx_flit_o,
  output logic                      phy_retrain_o,
  input  logic                      phy_link_up_i,
  input  logic                      phy_rx_valid_i,
  input  logic         [FLIT_W-1:0] phy_rx_flit_i,
  input  logic         [       2:0] phy_rx_fec_corrected_i,
  input  logic         [       2:0] phy_rx_fec_uncorrectable_i,
  output logic                      irq_o,
         fdl_tb_axi_if              s_axi,
         fdl_tb_axi_if              m_axi,
         fdl_tb_msg_if              msg,
         fdl_tb_apb_if              apb
);

  fdl_top u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pclk_i(pclk_i),
      .preset_ni(preset_ni),
      .phy_tx_ready_i(phy_tx_ready_i),
      .phy_tx_valid_o(phy_tx_valid_o),
      .phy_tx_flit_o(phy_tx_flit_o),
      .phy_retrain_o(phy_retrain_o),
      .phy_link_up_i(phy_link_up_i),
      .phy_rx_valid_i(phy_rx_valid_i),
      .phy_rx_flit_i(phy_rx_flit_i),
      .phy_rx_fec_corrected_i(phy_rx_fec_corrected_i),
      .phy_rx_fec_uncorrectable_i(phy_rx_fec_uncorrectable_i),
      .s_axi_awid_i(s_axi.awid),
      .s_axi_awaddr_i(s_axi.awaddr),
      .s_axi_awlen_i(s_axi.awlen),
      .s_axi_awsize_i(s_axi.awsize),
      .s_axi_awburst_i(s_axi.awburst),
      .s_axi_awlock_i(s_axi.awlock),
      .s_axi_awcache_i(s_axi.awcache),
      .s_axi_awprot_i(s_axi.awprot),
      .s_axi_awqos_i(s_axi.awqos),
      .s_axi_awuser_i(s_axi.awuser),
      .s_axi_awvalid_i(s_axi.awvalid),
      .s_axi_awready_o(s_axi.awready),
      .s_axi_wdata_i(s_axi.wdata),
      .s_axi_wstrb_i(s_axi.wstrb),
      .s_axi_wlast_i(s_axi.wlast),
      .s_axi_wvalid_i(s_axi.wvalid),
      .s_axi_wready_o(s_axi.wready),
      .s_axi_bid_o(s_axi.bid),
      .s_axi_bresp_o(s_axi.bresp),
      .s_axi_bvalid_o(s_axi.bvalid),
      .s_axi_bready_i(s_axi.bready),
      .s_axi_arid_i(s_axi.arid),
      .s_axi_araddr_i(s_axi.araddr),
      .s_axi_arlen_i(s_axi.arlen),
      .s_axi_arsize_i(s_axi.arsize),
      .s_axi_arburst_i(s_axi.arburst),
      .s_axi_arlock_i(s_axi.arlock),
      .s_axi_arcache_i(s_axi.arcache),
      .s_axi_arprot_i(s_axi.arprot),
      .s_axi_arqos_i(s_axi.arqos),
      .s_axi_aruser_i(s_axi.aruser),
      .s_axi_arvalid_i(s_axi.arvalid),
      .s_axi_arready_o(s_axi.arready),
      .s_axi_rid_o(s_axi.rid),
      .s_axi_rdata_o(s_axi.rdata),
      .s_axi_rresp_o(s_axi.rresp),
      .s_axi_rlast_o(s_axi.rlast),
      .s_axi_rvalid_o(s_axi.rvalid),
      .s_axi_rready_i(s_axi.rready),
      .m_axi_awid_o(m_axi.awid),
      .m_axi_awaddr_o(m_axi.awaddr),
      .m_axi_awlen_o(m_axi.awlen),
      .m_axi_awsize_o(m_axi.awsize),
      .m_axi_awburst_o(m_axi.awburst),
      .m_axi_awlock_o(m_axi.awlock),
      .m_axi_awcache_o(m_axi.awcache),
      .m_axi_awprot_o(m_axi.awprot),
      .m_axi_awqos_o(m_axi.awqos),
      .m_axi_awuser_o(m_axi.awuser),
      .m_axi_awvalid_o(m_axi.awvalid),
      .m_axi_awready_i(m_axi.awready),
      .m_axi_wdata_o(m_axi.wdata),
      .m_axi_wstrb_o(m_axi.wstrb),
      .m_axi_wlast_o(m_axi.wlast),
      .m_axi_wvalid_o(m_axi.wvalid),
      .m_axi_wready_i(m_axi.wready),
      .m_axi_bid_i(m_axi.bid),
      .m_axi_bresp_i(m_axi.bresp),
      .m_axi_bvalid_i(m_axi.bvalid),
      .m_axi_bready_o(m_axi.bready),
      .m_axi_arid_o(m_axi.arid),
      .m_axi_araddr_o(m_axi.araddr),
      .m_axi_arlen_o(m_axi.arlen),
      .m_axi_arsize_o(m_axi.arsize),
      .m_axi_arburst_o(m_axi.arburst),
      .m_axi_arlock_o(m_axi.arlock),
      .m_axi_arcache_o(m_axi.arcache),
      .m_axi_arprot_o(m_axi.arprot),
      .m_axi_arqos_o(m_axi.arqos),
      .m_axi_aruser_o(m_axi.aruser),
      .m_axi_arvalid_o(m_axi.arvalid),
      .m_axi_arready_i(m_axi.arready),
      .m_axi_rid_i(m_axi.rid),
      .m_axi_rdata_i(m_axi.rdata),
      .m_axi_rresp_i(m_axi.rresp),
      .m_axi_rlast_i(m_axi.rlast),
      .m_axi_rvalid_i(m_axi.rvalid),
      .m_axi_rready_o(m_axi.rready),
      .msg_tx_valid_i(msg.tx_valid),
      .msg_tx_ready_o(msg.tx_ready),
      .msg_tx_hdr_i(msg.tx_hdr),
      .msg_tx_data_i(msg.tx_data),
      .msg_rx_valid_o(msg.rx_valid),
      .msg_rx_ready_i(msg.rx_ready),
      .msg_rx_hdr_o(msg.rx_hdr),
      .msg_rx_data_o(msg.rx_data),
      .psel_i(apb.psel),
      .penable_i(apb.penable),
      .pwrite_i(apb.pwrite),
      .paddr_i(apb.paddr),
      .pwdata_i(apb.pwdata),
      .pstrb_i(apb.pstrb),
      .pprot_i(apb.pprot),
      .prdata_o(apb.prdata),
      .pready_o(apb.pready),
      .pslverr_o(apb.pslverr),
      .irq_o(irq_o)
  );

  logic held_in_reset = 1'b0;
  always @(posedge clk_i) held_in_reset <= !rst_ni;

  // Nothing is accepted or sent while the core is in reset. Each check starts
  // one edge into the reset, since the simulators may not see an edge on a
  // reset that starts low.
  a_reset_s_axi_awready :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !s_axi.awready)
  else tb_error("s_axi.awready high while rst_ni is low");
  a_reset_s_axi_wready :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !s_axi.wready)
  else tb_error("s_axi.wready high while rst_ni is low");
  a_reset_s_axi_arready :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !s_axi.arready)
  else tb_error("s_axi.arready high while rst_ni is low");
  a_reset_s_axi_bvalid :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !s_axi.bvalid)
  else tb_error("s_axi.bvalid high while rst_ni is low");
  a_reset_s_axi_rvalid :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !s_axi.rvalid)
  else tb_error("s_axi.rvalid high while rst_ni is low");
  a_reset_m_axi_awvalid :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !m_axi.awvalid)
  else tb_error("m_axi.awvalid high while rst_ni is low");
  a_reset_m_axi_wvalid :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !m_axi.wvalid)
  else tb_error("m_axi.wvalid high while rst_ni is low");
  a_reset_m_axi_arvalid :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !m_axi.arvalid)
  else tb_error("m_axi.arvalid high while rst_ni is low");
  a_reset_m_axi_bready :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !m_axi.bready)
  else tb_error("m_axi.bready high while rst_ni is low");
  a_reset_m_axi_rready :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !m_axi.rready)
  else tb_error("m_axi.rready high while rst_ni is low");
  a_reset_msg_tx_ready :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !msg.tx_ready)
  else tb_error("msg.tx_ready high while rst_ni is low");
  a_reset_msg_rx_valid :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !msg.rx_valid)
  else tb_error("msg.rx_valid high while rst_ni is low");
  a_reset_phy_tx_valid :
  assert property (@(posedge clk_i) !rst_ni && held_in_reset |-> !phy_tx_valid_o)
  else tb_error("phy_tx_valid_o high while rst_ni is low");

  a_tx_valid_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phy_tx_valid_o |-> phy_tx_ready_i)
  else tb_error("phy_tx_valid_o outside a slot");

  // Outputs are known once the core is out of reset
  a_valids_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        s_axi.awready,
        s_axi.wready,
        s_axi.arready,
        s_axi.bvalid,
        s_axi.rvalid,
        m_axi.awvalid,
        m_axi.wvalid,
        m_axi.arvalid,
        m_axi.bready,
        m_axi.rready,
        msg.tx_ready,
        msg.rx_valid,
        phy_tx_valid_o,
        phy_retrain_o,
        irq_o
      }
  ))
  else tb_error("unknown value on a handshake output");

  // Outputs hold while they wait for ready
  a_s_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi.bvalid && !s_axi.bready |=> s_axi.bvalid && $stable(
      {s_axi.bid, s_axi.bresp}
  ))
  else tb_error("s_axi B changed while stalled");
  a_s_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi.rvalid && !s_axi.rready |=> s_axi.rvalid &&
      $stable(
      {s_axi.rid, s_axi.rresp, s_axi.rlast, s_axi.rdata}
  ))
  else tb_error("s_axi R changed while stalled");
  a_m_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi.awvalid && !m_axi.awready |=> m_axi.awvalid &&
      $stable(
      {m_axi.awid, m_axi.awaddr, m_axi.awlen, m_axi.awsize, m_axi.awburst, m_axi.awuser}
  ))
  else tb_error("m_axi AW changed while stalled");
  a_m_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi.wvalid && !m_axi.wready |=> m_axi.wvalid &&
      $stable(
      {m_axi.wdata, m_axi.wstrb, m_axi.wlast}
  ))
  else tb_error("m_axi W changed while stalled");
  a_m_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi.arvalid && !m_axi.arready |=> m_axi.arvalid &&
      $stable(
      {m_axi.arid, m_axi.araddr, m_axi.arlen, m_axi.arsize, m_axi.arburst, m_axi.aruser}
  ))
  else tb_error("m_axi AR changed while stalled");
  a_msg_rx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg.rx_valid && !msg.rx_ready |=> msg.rx_valid && $stable(
      {msg.rx_hdr, msg.rx_data}
  ))
  else tb_error("message port output changed while stalled");

  // The APB side takes no transfer while preset_ni is low
  logic held_in_preset = 1'b0;
  always @(posedge pclk_i) held_in_preset <= !preset_ni;

  a_preset_pready :
  assert property (@(posedge pclk_i) !preset_ni && held_in_preset |-> !(apb.psel && apb.pready))
  else tb_error("pready_o answered an APB access while preset_ni is low");

  // APB transfers complete, with an error while the core is in reset
  a_apb_completes :
  assert property (@(posedge pclk_i) disable iff (!preset_ni)
      apb.psel && apb.penable |-> ##[0:200] apb.pready)
  else tb_error("APB access did not complete within 200 cycles");
endmodule
