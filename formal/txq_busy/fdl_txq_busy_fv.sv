// Transmit queue busy: a function is busy only while the queues hold a TLP of it
//
// The whole fdl_tx_queues runs for 4 functions, with payloads tied to zero and the stores
// cut to 32 headers, 16 non-posted headers and 32 lines. Every TLP carries its function in
// the epoch of its translation tag, so we see at the ports each TLP of a function arrive
// and leave, whether it goes to the packer or is dropped. The property is that a function
// is never busy while it holds no TLP by that count, in reset or not. How long a TLP stays
// is not bounded here.

module fdl_txq_busy_fv
  import fdl_pkg::*;
  import fdl_credit_pkg::*;
#(
    localparam int unsigned NumFunctions = 4,
    localparam int unsigned NumMisc = 4,
    localparam int unsigned FuncIdxW = $clog2(NumFunctions)
) (
    input logic clk_i,
    input logic rst_ni,

    // DMA writes
    input logic                wr_line_valid_i,
    input logic                wr_hdr_valid_i,
    input logic [FuncIdxW-1:0] wr_func_i,
    input logic                wr_vc_i,
    input logic                wr_ro_i,
    input logic [1:0]          wr_lines_m1_i,

    // DMA reads
    input logic                rd_valid_i,
    input logic [FuncIdxW-1:0] rd_func_i,
    input logic                rd_vc_i,

    // Completions of the AXI manager: no data, one line or two lines
    input logic                cpl_line_valid_i,
    input logic                cpl_hdr_valid_i,
    input logic [FuncIdxW-1:0] cpl_func_i,
    input logic                cpl_vc_i,
    input logic [1:0]          cpl_lines_i,

    // Single-line ports
    input logic [NumMisc-1:0]  misc_valid_i,
    input logic [FuncIdxW-1:0] misc_func_i[NumMisc],
    input logic [NumMisc-1:0]  misc_vc_i,
    input logic [2:0]          misc_kind_i[NumMisc],

    // Packer, credits and resets
    input logic                    p_ready_i,
    input logic                    np_ready_i,
    input logic [NUM_VCS-1:0]      p_ok_i,
    input logic [NUM_VCS-1:0]      np_ok_i,
    input tx_debit_pool_t          debit_pool_i,
    input logic [NumFunctions-1:0] in_reset_i
);

  localparam int unsigned StillCover = 6;
  localparam int unsigned PackerWait = 1;
  localparam int unsigned CountW = 10;
  localparam int unsigned AgeW = 5;

  typedef logic [CountW-1:0] count_t;
  typedef logic [AgeW-1:0] age_t;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Descriptors
  function automatic txq_desc_t make_desc(tlp_type_e tlp_type, logic [FuncIdxW-1:0] func,
                                          logic vc, logic ro, logic [2:0] lines);
    txq_desc_t desc;
    desc = '0;
    desc.xlat.valid = 1'b1;
    desc.xlat.epoch = EPOCH_W'(func);
    desc.func = FUNC_W'(func);
    desc.hdr.tlp_type = tlp_type;
    desc.hdr.vc = vc;
    desc.hdr.ro = ro;
    desc.hdr.len_dw = LEN_W'(lines) * LEN_W'(LINE_DW);
    desc.hdr.req_id = 16'(func);
    return desc;
  endfunction

  function automatic txq_desc_t misc_desc(logic [2:0] kind, logic [FuncIdxW-1:0] func, logic vc);
    case (kind)
      3'd0: return make_desc(TLP_MSG, func, vc, 1'b0, 3'd0);
      3'd1: return make_desc(TLP_MSGD, func, vc, 1'b0, 3'd1);
      3'd2: return make_desc(TLP_CFGRD, func, vc, 1'b0, 3'd0);
      3'd3: return make_desc(TLP_TRANS_REQ, func, vc, 1'b0, 3'd0);
      3'd4: return make_desc(TLP_CPLD, func, vc, 1'b0, 3'd1);
      default: return make_desc(TLP_CPL, func, vc, 1'b0, 3'd0);
    endcase
  endfunction

  txq_desc_t wr_desc, rd_desc, cpl_desc;
  txq_desc_t misc_descs[NumMisc];
  logic [LINE_W-1:0] misc_lines[NumMisc];
  logic [2:0] wr_lines, cpl_lines;

  assign wr_lines = 3'(wr_lines_m1_i) + 3'd1;
  assign cpl_lines = 3'(cpl_lines_i);
  assign wr_desc = make_desc(TLP_MWR, wr_func_i, wr_vc_i, wr_ro_i, wr_lines);
  assign rd_desc = make_desc(TLP_MRD, rd_func_i, rd_vc_i, 1'b0, 3'd0);
  assign cpl_desc = make_desc((cpl_lines_i == 2'd0) ? TLP_CPL : TLP_CPLD, cpl_func_i, cpl_vc_i,
                              1'b0, cpl_lines);

  for (genvar port = 0; port < NumMisc; port++) begin : gen_misc_desc
    assign misc_descs[port] = misc_desc(misc_kind_i[port], misc_func_i[port], misc_vc_i[port]);
    assign misc_lines[port] = '0;
  end

  // Unit under proof
  logic wr_line_ready, wr_hdr_ready, rd_ready, cpl_line_ready, cpl_hdr_ready;
  logic [NumMisc-1:0] misc_ready;
  logic [1:0] p_valid;
  tx_chunk_t p_chunk[2];
  logic np_valid;
  tx_np_tlp_t np_tlp;
  logic np_purge_valid;
  logic [TAG_W-1:0] np_purge_tag;
  xlat_tag_t xlat_release[2];
  tx_credit_ok_t tx_ok;
  tx_debit_t debit;
  func_vec_t in_reset;
  func_vec_t busy;
  stat_vec_t stat;
  logic np_done, cpl_share_done;
  logic [FUNC_W-1:0] np_done_func, cpl_share_done_func;
  logic [1:0] cpl_share_done_units;

  assign tx_ok.p_ok = p_ok_i;
  assign tx_ok.np_ok = np_ok_i;
  assign tx_ok.cpl_ok = 1'b1;
  assign in_reset = func_vec_t'(in_reset_i);

  fdl_tx_queues #(
      .NUM_FUNCTIONS(NumFunctions)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dma_wr_line_valid_i(wr_line_valid_i),
      .dma_wr_line_i      ('0),
      .dma_wr_line_ready_o(wr_line_ready),
      .dma_wr_hdr_valid_i (wr_hdr_valid_i),
      .dma_wr_hdr_i       (wr_desc),
      .dma_wr_hdr_ready_o (wr_hdr_ready),
      .np_done_o          (np_done),
      .np_done_func_o     (np_done_func),
      .dma_rd_valid_i     (rd_valid_i),
      .dma_rd_i           (rd_desc),
      .dma_rd_ready_o     (rd_ready),
      .cpl_line_valid_i   (cpl_line_valid_i),
      .cpl_line_i         ('0),
      .cpl_line_ready_o   (cpl_line_ready),
      .cpl_hdr_valid_i    (cpl_hdr_valid_i),
      .cpl_hdr_i          (cpl_desc),
      .cpl_hdr_ready_o    (cpl_hdr_ready),
      .cpl_share_done_o   (cpl_share_done),
      .cpl_share_done_func_o(cpl_share_done_func),
      .cpl_share_done_units_o(cpl_share_done_units),
      .misc_valid_i       (misc_valid_i),
      .misc_desc_i        (misc_descs),
      .misc_line_i        (misc_lines),
      .misc_ready_o       (misc_ready),
      .p_valid_o          (p_valid),
      .p_chunk_o          (p_chunk),
      .p_ready_i          (p_ready_i),
      .np_valid_o         (np_valid),
      .np_tlp_o           (np_tlp),
      .np_ready_i         (np_ready_i),
      .func_in_reset_i    (in_reset),
      .link_down_i        (1'b0),
      .np_purge_valid_o   (np_purge_valid),
      .np_purge_tag_o     (np_purge_tag),
      .xlat_release_o     (xlat_release),
      .tx_ok_i            (tx_ok),
      .debit_o            (debit),
      .debit_pool_i       (debit_pool_i),
      .func_busy_o        (busy),
      .stat_o             (stat)
  );

  // Offers stay up and unchanged until taken
  logic wr_line_wait_q, wr_hdr_wait_q, rd_wait_q, cpl_line_wait_q, cpl_hdr_wait_q;
  logic [NumMisc-1:0] misc_wait_q;
  txq_desc_t wr_desc_q, rd_desc_q, cpl_desc_q;
  txq_desc_t misc_desc_q[NumMisc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_line_wait_q <= 1'b0;
      wr_hdr_wait_q <= 1'b0;
      rd_wait_q <= 1'b0;
      cpl_line_wait_q <= 1'b0;
      cpl_hdr_wait_q <= 1'b0;
      misc_wait_q <= '0;
    end else begin
      wr_line_wait_q <= wr_line_valid_i && !wr_line_ready;
      wr_hdr_wait_q <= wr_hdr_valid_i && !wr_hdr_ready;
      rd_wait_q <= rd_valid_i && !rd_ready;
      cpl_line_wait_q <= cpl_line_valid_i && !cpl_line_ready;
      cpl_hdr_wait_q <= cpl_hdr_valid_i && !cpl_hdr_ready;
      misc_wait_q <= misc_valid_i & ~misc_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_desc_q <= wr_desc;
    rd_desc_q <= rd_desc;
    cpl_desc_q <= cpl_desc;
    misc_desc_q <= misc_descs;
  end

  always_comb begin
    if (wr_line_wait_q) assume (wr_line_valid_i);
    if (wr_hdr_wait_q) assume (wr_hdr_valid_i && wr_desc == wr_desc_q);
    if (rd_wait_q) assume (rd_valid_i && rd_desc == rd_desc_q);
    if (cpl_line_wait_q) assume (cpl_line_valid_i);
    if (cpl_hdr_wait_q) assume (cpl_hdr_valid_i && cpl_desc == cpl_desc_q);
    for (int port = 0; port < NumMisc; port++) begin
      if (misc_wait_q[port]) begin
        assume (misc_valid_i[port] && misc_descs[port] == misc_desc_q[port]);
      end
    end
  end

  // Only the message port and the translation cache send requests
  always_comb begin
    for (int port = 0; port < NumMisc; port++) begin
      if (port != MISC_MSG && port != MISC_ATC) assume (!(misc_kind_i[port] inside {3'd2, 3'd3}));
    end
  end

  // Lines first, then the header that takes them. A header may come beside its last line.
  logic [2:0] wr_taken_q, cpl_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_taken_q  <= '0;
      cpl_taken_q <= '0;
    end else begin
      if (wr_hdr_valid_i && wr_hdr_ready) begin
        wr_taken_q <= '0;
      end else if (wr_line_valid_i && wr_line_ready) begin
        wr_taken_q <= wr_taken_q + 1'b1;
      end
      if (cpl_hdr_valid_i && cpl_hdr_ready) begin
        cpl_taken_q <= '0;
      end else if (cpl_line_valid_i && cpl_line_ready) begin
        cpl_taken_q <= cpl_taken_q + 1'b1;
      end
    end
  end

  always_comb begin
    assume (!wr_line_valid_i || wr_taken_q < 3'(MAX_TLP_LINES));
    assume (!wr_hdr_valid_i || wr_lines == wr_taken_q + 3'(wr_line_valid_i));
    assume (!cpl_line_valid_i || cpl_taken_q < 3'd2);
    assume (cpl_lines_i != 2'd3);
    assume (!cpl_hdr_valid_i || cpl_lines == cpl_taken_q + 3'(cpl_line_valid_i));
  end

  // The link stays up, and the packer takes chunks and non-posted TLPs at least every
  // PackerWait + 1 cycles
  logic [1:0] p_stall_q, np_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_stall_q  <= '0;
      np_stall_q <= '0;
    end else begin
      p_stall_q  <= p_ready_i ? '0 : p_stall_q + 1'b1;
      np_stall_q <= np_ready_i ? '0 : np_stall_q + 1'b1;
    end
  end

  always_comb begin
    assume (p_ready_i || int'(p_stall_q) < PackerWait);
    assume (np_ready_i || int'(np_stall_q) < PackerWait);
  end

  // TLPs of each function in the unit, from the ports
  logic [2:0] ins[NumFunctions], outs[NumFunctions];
  logic [NumFunctions-1:0] arrived, left;
  count_t held_q[NumFunctions];

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      ins[func] = '0;
      outs[func] = '0;
      if (wr_hdr_valid_i && wr_hdr_ready && int'(wr_func_i) == func) ins[func]++;
      if (rd_valid_i && rd_ready && int'(rd_func_i) == func) ins[func]++;
      if (cpl_hdr_valid_i && cpl_hdr_ready && int'(cpl_func_i) == func) ins[func]++;
      for (int port = 0; port < NumMisc; port++) begin
        if (misc_valid_i[port] && misc_ready[port] && int'(misc_func_i[port]) == func) begin
          ins[func]++;
        end
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (p_valid[slot] && p_ready_i && p_chunk[slot].xlat.valid &&
            int'(p_chunk[slot].xlat.epoch) == func) begin
          outs[func]++;
        end
        if (xlat_release[slot].valid && int'(xlat_release[slot].epoch) == func) outs[func]++;
      end
      if (np_valid && np_ready_i && int'(np_tlp.xlat.epoch) == func) outs[func]++;
      arrived[func] = ins[func] != '0;
      left[func] = outs[func] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '{default: '0};
    end else begin
      for (int func = 0; func < NumFunctions; func++) begin
        held_q[func] <= held_q[func] + count_t'(ins[func]) - count_t'(outs[func]);
      end
    end
  end

  // Cycles that a function in reset has been busy with nothing of it arriving or leaving
  age_t still_q[NumFunctions];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      still_q <= '{default: '0};
    end else begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (!in_reset_i[func] || !busy[func] || arrived[func] || left[func]) begin
          still_q[func] <= '0;
        end else if (still_q[func] != '1) begin
          still_q[func] <= still_q[func] + 1'b1;
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        assert (held_q[func] != '0 || !busy[func]);
      end
    end
  end

  // Reachability: a function in reset held busy for StillCover cycles with nothing of it
  // arriving or leaving, and one going quiet in reset after its last TLP left
  logic [NumFunctions-1:0] busy_q;

  always_ff @(posedge clk_i) begin
    busy_q <= busy[NumFunctions-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (int'(still_q[0]) == StillCover);
      cover (in_reset_i[1] && busy_q[1] && !busy[1]);
    end
  end

  logic unused;
  assign unused = ^{wr_line_ready, cpl_line_ready, np_purge_valid, np_purge_tag, debit, stat,
                    busy[$bits(func_vec_t)-1:NumFunctions]};

endmodule
