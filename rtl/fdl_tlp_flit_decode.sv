// Flit decode stage of the TLP unpacker
//
// Each flit from the hold buffer is decoded as a TLP header at every DW
// position in parallel, with the next-start pointer of each position and
// whether another TLP starts there, so the start finder only follows
// pointers. Headers that straddle into this flit from the previous one are
// decoded here too, from the previous flit's last DWs.

`include "fdl_assert.svh"

module fdl_tlp_flit_decode
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           hold_i,
    input  logic           flit_valid_i,
    input  flit_body_t     flit_i,
    output logic           flit_ready_o,
    output logic           valid_o,
    output flit_meta_t     meta_o,
    output straddle_meta_t prev_meta_o,
    output flit_dws_t      dws_o,
    input  logic           take_i,
    output logic           busy_o
);

  localparam int unsigned FlitBodyW = $bits(flit_body_t);

  logic in_valid, in_pop;
  logic [1:0] in_count;
  flit_body_t in_flit;
  flit_dws_t in_dws;

  // No flit is taken while in reset, nor in the cycle it ends, nor while the
  // unpacker drains a link down
  logic running_q, in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign flit_ready_o = in_ready && running_q && !hold_i;

  fdl_fifo #(
      .WIDTH(FlitBodyW),
      .DEPTH(2)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (flit_valid_i && flit_ready_o),
      .in_ready_o (in_ready),
      .in_data_i  (flit_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_pop),
      .out_data_o (in_flit),
      .count_o    (in_count)
  );

  assign in_dws = flit_dws_t'(in_flit.tlp_space);

  logic [STRADDLE_DW-1:0][31:0] tail_q;
  flit_meta_t decode_meta;
  logic [FLIT_DW-1:0] nop_vec, follow_vec;
  logic [FLIT_DW-1:0][POS_W-1:0] next_vec;
  straddle_meta_t decode_prev_meta;

  for (genvar k = 0; k < FLIT_DW; k++) begin : gen_decode
    tlp_hdr_t hdr;
    logic [LEN_W:0] wire_len;
    logic nop;
    tlp_meta_t meta;

    if (k < FULL_DECODE_DW) begin : gen_full
      assign hdr = tlp_hdr_t'({in_dws[k+3], in_dws[k+2], in_dws[k+1], in_dws[k]});
    end else begin : gen_dw0
      assign hdr = tlp_hdr_t'({96'd0, in_dws[k]});
    end

    fdl_tlp_hdr_decode u_decode (
        .hdr_i     (hdr),
        .nop_o     (nop),
        .wire_len_o(wire_len),
        .meta_o    (meta)
    );

    assign nop_vec[k] = nop;
    assign next_vec[k] = POS_W'(k) + wire_len;
    assign decode_meta.meta[k] = meta;
  end

  // Headers that start in the last three DWs of the previous flit
  for (genvar j = 0; j < STRADDLE_DW; j++) begin : gen_straddle
    logic [TLP_HDR_DW-1:0][31:0] dws;
    logic unused_nop;
    logic [LEN_W:0] unused_wire_len;

    for (genvar d = 0; d < TLP_HDR_DW; d++) begin : gen_dw
      if (j + d < STRADDLE_DW) begin : gen_tail
        assign dws[d] = tail_q[j+d];
      end else begin : gen_head
        assign dws[d] = in_dws[j+d-STRADDLE_DW];
      end
    end

    fdl_tlp_hdr_decode u_decode (
        .hdr_i     (tlp_hdr_t'(dws)),
        .nop_o     (unused_nop),
        .wire_len_o(unused_wire_len),
        .meta_o    (decode_prev_meta[j])
    );
  end

  // Positions whose TLP is followed by another start in the same flit
  for (genvar k = 0; k < FLIT_DW; k++) begin : gen_follow
    assign follow_vec[k] = (next_vec[k] < POS_W'(FLIT_DW)) && !nop_vec[6'(next_vec[k])];
  end

  assign decode_meta.first_start = in_flit.first_start;
  assign decode_meta.nop = nop_vec;
  assign decode_meta.next = next_vec;
  assign decode_meta.follow = follow_vec;

  logic dec_valid_q;
  flit_meta_t dec_meta_q;
  straddle_meta_t dec_prev_meta_q;
  flit_dws_t dec_dws_q;

  assign in_pop = in_valid && (!dec_valid_q || take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else if (!dec_valid_q || take_i) begin
      dec_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_pop) begin
      dec_meta_q      <= decode_meta;
      dec_prev_meta_q <= decode_prev_meta;
      dec_dws_q       <= in_dws;
      tail_q          <= in_dws[FLIT_DW-1-:STRADDLE_DW];
    end
  end

  assign valid_o = dec_valid_q;
  assign meta_o = dec_meta_q;
  assign prev_meta_o = dec_prev_meta_q;
  assign dws_o = dec_dws_q;
  assign busy_o = in_valid || dec_valid_q;

  `FDL_ASSERT(TakeOnlyValid, take_i |-> dec_valid_q)
  `FDL_ASSERT_KNOWN(InCountKnown, in_count)
  `FDL_ASSERT_KNOWN(ValidKnown, dec_valid_q)

endmodule
