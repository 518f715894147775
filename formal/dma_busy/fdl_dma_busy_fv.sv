// DMA bridge busy bound: a function in reset goes quiet within BusyBound cycles
//
// The whole fdl_dma_bridge runs with translation off, bursts of one or two full lines,
// functions 0 to 3 and its tables cut to 8 writes, 32 parked lines and 8 reads. The
// transmit queues take a line, a write header or a read request within PortWait cycles of
// its offer and the link stays up. The completion tracker offers a free tag within TagWait
// cycles, or whenever it likes when TagWait is zero. The bound counts from the later of the
// start of the reset and the last request of the function taken.

module fdl_dma_busy_fv
  import fdl_pkg::*;
  import fdl_dma_pkg::*;
#(
    parameter int unsigned TagWait = 1,
    parameter bit Findings = 1'b0,
    localparam int unsigned NumFunctions = 4,
    localparam int unsigned FuncIdxW = $clog2(NumFunctions)
) (
    input logic clk_i,
    input logic rst_ni,

    // Accelerator
    input logic                awvalid_i,
    input logic                awid_i,
    input logic [FuncIdxW-1:0] awfunc_i,
    input logic [4:0]          awline_i,
    input logic                awlen_i,
    input logic                wvalid_i,
    input logic                bready_i,
    input logic                arvalid_i,
    input logic                arid_i,
    input logic [FuncIdxW-1:0] arfunc_i,
    input logic [4:0]          arline_i,
    input logic                arlen_i,

    // Resets, transmit queues and tags
    input logic [NumFunctions-1:0] in_reset_i,
    input logic                    wr_line_ready_i,
    input logic                    wr_hdr_ready_i,
    input logic                    rd_ready_i,
    input logic                    tag_valid_i,
    input logic [TAG_W-1:0]        tag_i,
    input logic [GEN_W-1:0]        tag_gen_i
);

  localparam int unsigned BusyBound = 24;
  localparam int unsigned StarvedAge = 12;
  localparam int unsigned BusyCoverAge = 8;
  localparam int unsigned PortWait = 1;
  localparam int unsigned AgeW = 6;

  typedef logic [AgeW-1:0] age_t;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Requests: full 128-byte lines inside one 4 KB page, INCR, AxUSER carrying the function
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [AXI_USER_W-1:0] awuser, aruser;
  logic [AXI_ID_W-1:0] awid, arid;

  assign awaddr = AXI_ADDR_W'({awline_i, 7'd0});
  assign araddr = AXI_ADDR_W'({arline_i, 7'd0});
  assign awuser = AXI_USER_W'(awfunc_i);
  assign aruser = AXI_USER_W'(arfunc_i);
  assign awid = AXI_ID_W'(awid_i);
  assign arid = AXI_ID_W'(arid_i);

  bar_cfg_t bar_cfg;
  func_vec_t in_reset;

  always_comb begin
    bar_cfg = '0;
    bar_cfg.bus_master = '1;
    bar_cfg.mem_enable = '1;
  end

  assign in_reset = func_vec_t'(in_reset_i);

  // Unit under proof
  logic awready, wready, arready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic lookup_valid[2];
  atc_req_t lookup[2];
  logic lookup_ready[2];
  logic result_valid[2];
  atc_rsp_t result[2];
  xlat_tag_t xlat_release;
  logic wr_line_valid, wr_hdr_valid, rd_valid;
  logic [LINE_W-1:0] wr_line;
  txq_desc_t wr_hdr, rd;
  logic tag_alloc;
  dma_tag_req_t tag_req;
  logic tag_sent_valid, tag_cancel_valid;
  logic [TAG_W-1:0] tag_sent, tag_cancel;
  logic [FUNC_W-1:0] tag_sent_func;
  err_event_t err;
  func_vec_t busy;

  // The transmit queues send every request they take at once, so its place in the
  // non-posted share comes back in the next cycle
  logic np_done_q;
  logic [FUNC_W-1:0] np_done_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_done_q <= 1'b0;
      np_done_func_q <= '0;
    end else begin
      np_done_q <= rd_valid && rd_ready_i;
      np_done_func_q <= rd.func;
    end
  end

  assign lookup_ready = '{default: 1'b0};
  assign result_valid = '{default: 1'b0};
  assign result = '{default: '0};

  fdl_dma_bridge #(
      .NUM_FUNCTIONS(NumFunctions)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axi_awid_i       (awid),
      .s_axi_awaddr_i     (awaddr),
      .s_axi_awlen_i      (8'(awlen_i)),
      .s_axi_awsize_i     (3'd7),
      .s_axi_awburst_i    (2'd1),
      .s_axi_awlock_i     (1'b0),
      .s_axi_awcache_i    (4'd0),
      .s_axi_awprot_i     (3'd0),
      .s_axi_awqos_i      (4'd0),
      .s_axi_awuser_i     (awuser),
      .s_axi_awvalid_i    (awvalid_i),
      .s_axi_awready_o    (awready),
      .s_axi_wdata_i      ('0),
      .s_axi_wstrb_i      ('1),
      .s_axi_wlast_i      (1'b0),
      .s_axi_wvalid_i     (wvalid_i),
      .s_axi_wready_o     (wready),
      .s_axi_bid_o        (bid),
      .s_axi_bresp_o      (bresp),
      .s_axi_bvalid_o     (bvalid),
      .s_axi_bready_i     (bready_i),
      .s_axi_arid_i       (arid),
      .s_axi_araddr_i     (araddr),
      .s_axi_arlen_i      (8'(arlen_i)),
      .s_axi_arsize_i     (3'd7),
      .s_axi_arburst_i    (2'd1),
      .s_axi_arlock_i     (1'b0),
      .s_axi_arcache_i    (4'd0),
      .s_axi_arprot_i     (3'd0),
      .s_axi_arqos_i      (4'd0),
      .s_axi_aruser_i     (aruser),
      .s_axi_arvalid_i    (arvalid_i),
      .s_axi_arready_o    (arready),
      .tc_vc_map_i        (8'd0),
      .link_up_i          (1'b1),
      .func_in_reset_i    (in_reset),
      .func_contained_i   ('0),
      .bar_cfg_i          (bar_cfg),
      .ats_enable_i       ('0),
      .lookup_valid_o     (lookup_valid),
      .lookup_o           (lookup),
      .lookup_ready_i     (lookup_ready),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .xlat_release_o     (xlat_release),
      .dma_wr_line_valid_o(wr_line_valid),
      .dma_wr_line_o      (wr_line),
      .dma_wr_line_ready_i(wr_line_ready_i),
      .dma_wr_hdr_valid_o (wr_hdr_valid),
      .dma_wr_hdr_o       (wr_hdr),
      .dma_wr_hdr_ready_i (wr_hdr_ready_i),
      .dma_wr_queued_i    ('{default: '0}),
      .dma_rd_valid_o     (rd_valid),
      .dma_rd_o           (rd),
      .dma_rd_ready_i     (rd_ready_i),
      .np_done_i          (np_done_q),
      .np_done_func_i     (np_done_func_q),
      .tag_valid_i        (tag_valid_i),
      .tag_i              (tag_i),
      .tag_gen_i          (tag_gen_i),
      .tag_alloc_o        (tag_alloc),
      .tag_req_o          (tag_req),
      .tag_sent_valid_o   (tag_sent_valid),
      .tag_sent_o         (tag_sent),
      .tag_sent_func_o    (tag_sent_func),
      .tag_cancel_valid_o (tag_cancel_valid),
      .tag_cancel_o       (tag_cancel),
      .err_o              (err),
      .func_busy_o        (busy)
  );

  // AW and AR stay up and unchanged until taken
  logic aw_wait_q, ar_wait_q;
  logic [AXI_ADDR_W-1:0] awaddr_q, araddr_q;
  logic [AXI_USER_W-1:0] awuser_q, aruser_q;
  logic awid_q, arid_q, awlen_q, arlen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      aw_wait_q <= awvalid_i && !awready;
      ar_wait_q <= arvalid_i && !arready;
    end
  end

  always_ff @(posedge clk_i) begin
    awaddr_q <= awaddr;
    awuser_q <= awuser;
    awid_q <= awid_i;
    awlen_q <= awlen_i;
    araddr_q <= araddr;
    aruser_q <= aruser;
    arid_q <= arid_i;
    arlen_q <= arlen_i;
  end

  always_comb begin
    if (aw_wait_q) begin
      assume (awvalid_i && awaddr == awaddr_q && awuser == awuser_q && awid_i == awid_q &&
              awlen_i == awlen_q);
    end
    if (ar_wait_q) begin
      assume (arvalid_i && araddr == araddr_q && aruser == aruser_q && arid_i == arid_q &&
              arlen_i == arlen_q);
    end
    // A burst stays inside its 4 KB page
    assume (!(awlen_i && awline_i == 5'd31));
    assume (!(arlen_i && arline_i == 5'd31));
  end

  // The transmit queues take each offer within PortWait cycles, and the tracker offers a
  // tag within TagWait cycles
  logic [2:0] line_stall_q, hdr_stall_q, rd_stall_q, tag_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_stall_q <= '0;
      hdr_stall_q <= '0;
      rd_stall_q <= '0;
      tag_stall_q <= '0;
    end else begin
      line_stall_q <= (wr_line_valid && !wr_line_ready_i) ? line_stall_q + 1'b1 : '0;
      hdr_stall_q <= (wr_hdr_valid && !wr_hdr_ready_i) ? hdr_stall_q + 1'b1 : '0;
      rd_stall_q <= (rd_valid && !rd_ready_i) ? rd_stall_q + 1'b1 : '0;
      tag_stall_q <= tag_valid_i ? '0 : tag_stall_q + 1'b1;
    end
  end

  always_comb begin
    assume (!wr_line_valid || wr_line_ready_i || int'(line_stall_q) < PortWait);
    assume (!wr_hdr_valid || wr_hdr_ready_i || int'(hdr_stall_q) < PortWait);
    assume (!rd_valid || rd_ready_i || int'(rd_stall_q) < PortWait);
    if (TagWait != 0) begin
      assume (tag_valid_i || int'(tag_stall_q) < TagWait);
    end
  end

  // Cycles since the later of the start of each reset and the last AW or AR of the
  // function taken, one in the first cycle. Requests of a function in reset are taken and
  // answered SLVERR, so each one starts the count again.
  logic [NumFunctions-1:0] in_reset_q, taken;
  age_t age_q[NumFunctions];
  age_t age[NumFunctions];

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      taken[func] = (awvalid_i && awready && int'(awfunc_i) == func) ||
          (arvalid_i && arready && int'(arfunc_i) == func);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '0;
      age_q <= '{default: '0};
    end else begin
      in_reset_q <= in_reset_i;
      for (int func = 0; func < NumFunctions; func++) begin
        age_q[func] <= taken[func] ? '0 : age[func];
      end
    end
  end

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      if (!in_reset_i[func]) begin
        age[func] = '0;
      end else if (!in_reset_q[func]) begin
        age[func] = age_t'(1);
      end else begin
        age[func] = (age_q[func] == '1) ? age_q[func] : age_q[func] + 1'b1;
      end
    end
  end

  // Property
  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (!Findings && in_reset_i[func] && int'(age[func]) > BusyBound) begin
          assert (!busy[func]);
        end
      end
    end
  end

  // Tags withheld and nothing of each function offered to the transmit queues, since the
  // start of its reset
  logic [NumFunctions-1:0] starved_q, sending;

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      sending[func] = wr_line_valid ||
          (wr_hdr_valid && int'(wr_hdr.func) == func) || (rd_valid && int'(rd.func) == func);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q <= '0;
    end else begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset_i[func] && !in_reset_q[func]) begin
          starved_q[func] <= !tag_valid_i && !sending[func];
        end else begin
          starved_q[func] <= starved_q[func] && !tag_valid_i && !sending[func];
        end
      end
    end
  end

  // Nothing at all offered to the transmit queues since the start of each reset, and the
  // functions that ever had an AR taken
  logic [NumFunctions-1:0] silent_q, read_seen_q;
  logic offering;

  assign offering = wr_line_valid || wr_hdr_valid || rd_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_q <= '0;
      read_seen_q <= '0;
    end else begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset_i[func] && !in_reset_q[func]) begin
          silent_q[func] <= !offering;
        end else begin
          silent_q[func] <= silent_q[func] && !offering;
        end
        if (arvalid_i && arready && int'(arfunc_i) == func) begin
          read_seen_q[func] <= 1'b1;
        end
      end
    end
  end

  // A function held busy in reset by a tag that does not come, with nothing of it leaving,
  // and one held busy by an AW taken before its reset while nothing at all leaves
  always_ff @(posedge clk_i) begin
    if (!init_q && Findings) begin
      cover (in_reset_i[2] && starved_q[2] && int'(age[2]) > StarvedAge && busy[2]);
      cover (in_reset_i[1] && silent_q[1] && !read_seen_q[1] && int'(age[1]) > StarvedAge &&
             busy[1]);
    end
  end

  // Reachability: a function still busy in reset after BusyCoverAge cycles under the rules,
  // and one that goes quiet in reset
  logic [NumFunctions-1:0] busy_q;

  always_ff @(posedge clk_i) begin
    busy_q <= busy[NumFunctions-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      if (!Findings) begin
        cover (in_reset_i[0] && int'(age[0]) == BusyCoverAge && busy[0]);
        cover (in_reset_i[1] && busy_q[1] && !busy[1]);
      end
    end
  end

  logic unused;
  assign unused = ^{wready, bid, bresp, bvalid, lookup_valid[0], lookup_valid[1], lookup[0],
                    lookup[1], xlat_release, wr_line, wr_hdr, rd, tag_alloc, tag_req,
                    tag_sent_valid, tag_sent, tag_sent_func, tag_cancel_valid, tag_cancel, err,
                    busy[$bits(func_vec_t)-1:NumFunctions]};

endmodule
