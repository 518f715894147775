// Flit packer: TLP chunks into the TLP space of 59-DW flits
//
// We pack the two posted lanes and the non-posted lane back to back at DW
// granularity into a ring of four flit slots. The first stage orders the
// pieces of the cycle, applies the eight-start rule and gives every piece its
// ring position, and the second stage shifts the pieces into the ring. A
// slot is complete when the stream has moved past it, and the framer takes
// complete slots in order, or closes the slot being built when the lanes are
// idle. Up to three complete slots wait, so that a pair of slots one cycle
// apart still finds complete flits while the lanes bring short TLPs.

`include "fdl_assert.svh"

module fdl_flit_packer
  import fdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input link_state_e link_state_i,

    // Transmit queues
    input  logic       [1:0] p_valid_i,
    input  tx_chunk_t        p_chunk_i [2],
    output logic             p_ready_o,
    input  logic             np_valid_i,
    input  tx_np_tlp_t       np_tlp_i,
    output logic             np_ready_o,

    // Framer
    output logic       flit_full_o,
    output logic       flit_partial_o,
    input  logic       flit_take_i,
    output flit_body_t flit_body_o,

    // Translated TLPs whose last DW was placed, one entry per lane
    output xlat_tag_t xlat_release_o[3],
    // TLP starts placed this cycle
    output logic [1:0] tlp_count_o
);

  localparam int unsigned RingFlits = 4;
  localparam int unsigned FlitDw = TLP_SPACE_DW;
  localparam int unsigned RingDw = RingFlits * FlitDw;
  localparam int unsigned MaxStarts = 8;
  localparam int unsigned NpDw = TLP_HDR_DW + 1;
  localparam int unsigned PieceDw = LINE_DW;
  localparam int unsigned ShiftDw = RingDw + PieceDw - 1;

  // Largest offset of the partial slot, with two complete slots waiting, at
  // which a cycle of input cannot complete a fourth slot. Posted chunks bring
  // at most 64 DWs, 69 with the NP TLP, and at most 41 follow a start-limit
  // pad.
  localparam int unsigned PostedMaxOffset = 2 * FlitDw - 2 * LINE_DW - 1;
  localparam int unsigned AllMaxOffset = 2 * FlitDw - (2 * LINE_DW + NpDw) - 1;

  typedef logic [1:0] slot_t;
  typedef logic [$clog2(FlitDw)-1:0] offset_t;
  typedef logic [$clog2(MaxStarts+1)-1:0] starts_t;
  typedef logic [$clog2(RingDw)-1:0] ring_index_t;
  typedef logic [$clog2(PieceDw+1)-1:0] count_t;
  typedef logic [7:0] position_t;

  typedef enum logic [1:0] {
    PIECE_NP = 2'd0,
    PIECE_C0 = 2'd1,
    PIECE_C1 = 2'd2
  } piece_e;

  localparam int unsigned NumPieces = 3;

  // Slot state
  slot_t read_slot_q, read_slot_d;
  logic [1:0] delta_q, delta_d;
  offset_t offset_q, offset_d;
  starts_t starts_q, starts_d;
  logic p_mid_q, p_mid_d;
  logic [RingFlits-1:0][5:0] first_start_q, first_start_d;

  // Ring
  logic [RingDw-1:0][31:0] ring_q;
  logic [RingDw-1:0] ring_valid_q, ring_valid_d;
  logic [RingDw-1:0][31:0] ring_write_data;
  logic [RingDw-1:0] ring_write;

  // Take of the previous cycle, read out now
  logic take_q;
  slot_t take_slot_q;
  logic [5:0] take_first_start_q;

  // Pieces of the cycle, indexed by piece_e
  logic [NumPieces-1:0] piece_valid_d, piece_valid_q;
  ring_index_t piece_base_d[NumPieces];
  ring_index_t piece_base_q[NumPieces];
  logic [PieceDw*32-1:0] piece_data_d[NumPieces];
  logic [PieceDw*32-1:0] piece_data_q[NumPieces];
  logic [PieceDw-1:0] piece_mask_d[NumPieces];
  logic [PieceDw-1:0] piece_mask_q[NumPieces];
  logic [NumPieces-1:0] piece_start_d, piece_start_q;
  xlat_tag_t piece_xlat_d[NumPieces];
  xlat_tag_t piece_xlat_q[NumPieces];

  logic link_up, link_down;
  logic space_ok, space_np;
  logic accept_p, accept_np;
  logic [1:0] p_accepted;
  logic [1:0] chunk_ends;
  logic np_first, np_middle, np_last, np_boundary;
  logic take_full, take_partial;
  logic [1:0] walk_end_rel;

  assign link_up = (link_state_i == LINK_UP);
  assign link_down = (link_state_i == LINK_DOWN);

  // Lane acceptance
  assign space_ok = (delta_q < 2'd2) || (delta_q == 2'd2 && offset_q <= offset_t'(PostedMaxOffset));
  assign space_np = (delta_q < 2'd2) ||
      (delta_q == 2'd2 && (!p_valid_i[0] || offset_q <= offset_t'(AllMaxOffset)));

  for (genvar c = 0; c < 2; c++) begin : gen_chunk_end
    assign chunk_ends[c] = p_chunk_i[c].eop;
  end

  // An NP TLP goes in at the first TLP boundary of the posted stream in this
  // cycle: before chunk 0, between the chunks, or after the last chunk.
  always_comb begin
    np_first = !p_mid_q;
    np_middle = !np_first && p_valid_i[0] && chunk_ends[0];
    np_last = !np_first && !np_middle && p_valid_i[1] && chunk_ends[1];
    np_boundary = np_first || np_middle || np_last;
  end

  assign p_ready_o = link_up && space_ok;

  // Starting a ninth TLP with the NP in front would push 69 DWs past a pad,
  // more than the last free slot holds with two complete slots waiting.
  assign np_ready_o = link_up && space_np && np_boundary &&
      !(np_first && starts_q == starts_t'(MaxStarts) && delta_q == 2'd2);

  assign accept_p = p_valid_i[0] && p_ready_o;
  assign accept_np = np_valid_i && np_ready_o;
  assign p_accepted = accept_p ? p_valid_i : 2'b00;

  // Framer side
  assign flit_full_o = (delta_q != 2'd0);
  assign flit_partial_o = (delta_q == 2'd0) && (offset_q != '0) && !p_mid_q &&
      !p_valid_i[0] && !np_valid_i && link_up;
  assign take_full = flit_take_i && flit_full_o;
  assign take_partial = flit_take_i && !flit_full_o;

  // Piece order and positions
  always_comb begin
    piece_e order[NumPieces];
    logic [NumPieces-1:0] order_valid;
    logic [NumPieces-1:0] order_start;
    count_t order_count[NumPieces];
    count_t size[NumPieces];
    logic [NumPieces-1:0] is_start;
    position_t sum_01, sum_012, sum_12;
    position_t line_pos[NumPieces];
    position_t line_end;
    starts_t starts_before[NumPieces+1];
    logic [NumPieces-1:0] pad;
    position_t pos[NumPieces];
    position_t end_pos;
    logic [1:0] piece_rel[NumPieces];
    logic [1:0] end_rel;
    logic [NumPieces-1:0] first_found;
    position_t write_base;

    // Order of the pieces in the stream
    if (np_first) begin
      order[0] = PIECE_NP;
      order[1] = PIECE_C0;
      order[2] = PIECE_C1;
    end else if (np_middle) begin
      order[0] = PIECE_C0;
      order[1] = PIECE_NP;
      order[2] = PIECE_C1;
    end else begin
      order[0] = PIECE_C0;
      order[1] = PIECE_C1;
      order[2] = PIECE_NP;
    end

    for (int k = 0; k < NumPieces; k++) begin
      case (order[k])
        PIECE_NP: begin
          order_valid[k] = accept_np;
          order_start[k] = 1'b1;
          order_count[k] = tlp_has_data(np_tlp_i.hdr.tlp_type) ? count_t'(NpDw) :
              count_t'(TLP_HDR_DW);
        end
        PIECE_C0: begin
          order_valid[k] = p_accepted[0];
          order_start[k] = p_chunk_i[0].sop;
          order_count[k] = p_chunk_i[0].dw_count;
        end
        default: begin
          order_valid[k] = p_accepted[1];
          order_start[k] = p_chunk_i[1].sop;
          order_count[k] = p_chunk_i[1].dw_count;
        end
      endcase
      size[k] = order_valid[k] ? order_count[k] : '0;
      is_start[k] = order_valid[k] && order_start[k];
    end

    // Positions from DW 0 of the partial slot, as if no pad were needed
    sum_01 = position_t'(size[0]) + position_t'(size[1]);
    sum_12 = position_t'(size[1]) + position_t'(size[2]);
    sum_012 = sum_01 + position_t'(size[2]);
    line_pos[0] = position_t'(offset_q);
    line_pos[1] = position_t'(offset_q) + position_t'(size[0]);
    line_pos[2] = position_t'(offset_q) + sum_01;
    line_end = position_t'(offset_q) + sum_012;

    // A start that would be the ninth in the partial slot moves to the next
    // slot. Later slots begin with no starts, so at most one pad a cycle.
    starts_before[0] = starts_q;
    for (int k = 0; k < NumPieces; k++) begin
      starts_before[k+1] = starts_before[k] + starts_t'(is_start[k]);
    end
    for (int k = 0; k < NumPieces; k++) begin
      pad[k] = is_start[k] && line_pos[k] < position_t'(FlitDw) &&
          starts_before[k] == starts_t'(MaxStarts);
    end

    if (pad[0]) begin
      pos[0]  = position_t'(FlitDw);
      pos[1]  = position_t'(FlitDw) + position_t'(size[0]);
      pos[2]  = position_t'(FlitDw) + sum_01;
      end_pos = position_t'(FlitDw) + sum_012;
    end else if (pad[1]) begin
      pos[0]  = line_pos[0];
      pos[1]  = position_t'(FlitDw);
      pos[2]  = position_t'(FlitDw) + position_t'(size[1]);
      end_pos = position_t'(FlitDw) + sum_12;
    end else if (pad[2]) begin
      pos[0]  = line_pos[0];
      pos[1]  = line_pos[1];
      pos[2]  = position_t'(FlitDw);
      end_pos = position_t'(FlitDw) + position_t'(size[2]);
    end else begin
      pos = line_pos;
      end_pos = line_end;
    end

    for (int k = 0; k < NumPieces; k++) begin
      piece_rel[k] = slots_passed(pos[k]);
    end
    end_rel = slots_passed(end_pos);
    walk_end_rel = end_rel;

    // First start of every slot that gets one
    first_start_d = first_start_q;
    first_found = '0;
    for (int k = 0; k < NumPieces; k++) begin
      if (is_start[k] && !(piece_rel[k] == 2'd0 && starts_q != '0)) begin
        first_found[k] = 1'b1;
        for (int j = 0; j < k; j++) begin
          if (is_start[j] && piece_rel[j] == piece_rel[k]) begin
            first_found[k] = 1'b0;
          end
        end
      end
    end
    for (int k = 0; k < NumPieces; k++) begin
      if (first_found[k]) begin
        for (int slot = 0; slot < RingFlits; slot++) begin
          if (slot_add(read_slot_q, delta_q + piece_rel[k]) == slot_t'(slot)) begin
            first_start_d[slot] = 6'(in_slot(pos[k], piece_rel[k]));
          end
        end
      end
    end

    // Ring base of every piece
    write_base = position_t'(ring_base(slot_add(read_slot_q, delta_q), '0));
    for (int k = 0; k < NumPieces; k++) begin
      piece_base_d[k] = '0;
    end
    piece_valid_d = '0;
    piece_start_d = '0;
    for (int k = 0; k < NumPieces; k++) begin
      piece_valid_d[order[k]] = order_valid[k];
      piece_start_d[order[k]] = is_start[k];
      piece_base_d[order[k]]  = ring_wrap(write_base, pos[k]);
    end

    // Slot state after input and take
    read_slot_d = read_slot_q;
    delta_d = delta_q + end_rel;
    offset_d = offset_t'(in_slot(end_pos, end_rel));
    if (end_rel == 2'd0) begin
      starts_d = starts_before[NumPieces];
    end else begin
      starts_d = '0;
      for (int k = 0; k < NumPieces; k++) begin
        if (is_start[k] && piece_rel[k] == end_rel) begin
          starts_d = starts_d + 1'b1;
        end
      end
    end
    if (take_full) begin
      read_slot_d = slot_add(read_slot_q, 2'd1);
      delta_d = delta_d - 1'b1;
      first_start_d = clear_first_start(first_start_d, read_slot_q);
    end else if (take_partial) begin
      read_slot_d = slot_add(read_slot_q, 2'd1);
      offset_d = '0;
      starts_d = '0;
      first_start_d = clear_first_start(first_start_d, read_slot_q);
    end

    // Posted stream position
    p_mid_d = p_mid_q;
    if (p_accepted[1]) begin
      p_mid_d = !chunk_ends[1];
    end else if (p_accepted[0]) begin
      p_mid_d = !chunk_ends[0];
    end
  end

  // Piece data, shifted to DW 0 and masked to its length
  always_comb begin
    logic [PieceDw*32-1:0] line;
    for (int c = 0; c < 2; c++) begin
      line = p_chunk_i[c].data >> (32 * p_chunk_i[c].start_dw);
      for (int d = 0; d < PieceDw; d++) begin
        piece_mask_d[int'(PIECE_C0)+c][d] = (d < int'(p_chunk_i[c].dw_count));
        piece_data_d[int'(PIECE_C0)+c][32*d+:32] =
            piece_mask_d[int'(PIECE_C0)+c][d] ? line[32*d+:32] : '0;
      end
    end
    for (int c = 0; c < 2; c++) begin
      piece_xlat_d[int'(PIECE_C0)+c] = p_chunk_i[c].eop ? p_chunk_i[c].xlat : '0;
    end
    piece_xlat_d[PIECE_NP] = np_tlp_i.xlat;
    piece_data_d[PIECE_NP] = '0;
    piece_mask_d[PIECE_NP] = '0;
    piece_data_d[PIECE_NP][TLP_HDR_W-1:0] = np_tlp_i.hdr;
    piece_data_d[PIECE_NP][TLP_HDR_W+:32] = np_tlp_i.data;
    piece_mask_d[PIECE_NP][TLP_HDR_DW-1:0] = '1;
    piece_mask_d[PIECE_NP][TLP_HDR_DW] = tlp_has_data(np_tlp_i.hdr.tlp_type);
  end

  // Placement into the ring
  always_comb begin
    logic [ShiftDw*32-1:0] shifted_data;
    logic [ShiftDw-1:0] shifted_mask;
    ring_write_data = '0;
    ring_write = '0;
    for (int k = 0; k < NumPieces; k++) begin
      shifted_data = (ShiftDw * 32)'(piece_data_q[k]) << (32 * piece_base_q[k]);
      shifted_mask = piece_valid_q[k] ? ShiftDw'(piece_mask_q[k]) << piece_base_q[k] : '0;
      for (int j = 0; j < RingDw; j++) begin
        if (shifted_mask[j]) begin
          ring_write[j] = 1'b1;
          ring_write_data[j] |= shifted_data[32*j+:32];
        end
      end
      for (int j = RingDw; j < ShiftDw; j++) begin
        if (shifted_mask[j]) begin
          ring_write[j-RingDw] = 1'b1;
          ring_write_data[j-RingDw] |= shifted_data[32*j+:32];
        end
      end
    end
  end

  // DW valid bits: set on write, cleared the cycle a slot is read out
  always_comb begin
    ring_valid_d = ring_valid_q | ring_write;
    for (int slot = 0; slot < RingFlits; slot++) begin
      if (take_q && take_slot_q == slot_t'(slot)) begin
        ring_valid_d[slot*FlitDw+:FlitDw] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      delta_q <= '0;
      offset_q <= '0;
      starts_q <= '0;
      p_mid_q <= 1'b0;
      first_start_q <= {RingFlits{FIRST_START_NONE}};
      ring_valid_q <= '0;
      take_q <= 1'b0;
      take_slot_q <= '0;
      take_first_start_q <= FIRST_START_NONE;
      piece_valid_q <= '0;
      piece_start_q <= '0;
    end else if (link_down) begin
      read_slot_q <= '0;
      delta_q <= '0;
      offset_q <= '0;
      starts_q <= '0;
      p_mid_q <= 1'b0;
      first_start_q <= {RingFlits{FIRST_START_NONE}};
      ring_valid_q <= '0;
      take_q <= 1'b0;
      piece_valid_q <= '0;
      piece_start_q <= '0;
    end else begin
      read_slot_q <= read_slot_d;
      delta_q <= delta_d;
      offset_q <= offset_d;
      starts_q <= starts_d;
      p_mid_q <= p_mid_d;
      first_start_q <= first_start_d;
      ring_valid_q <= ring_valid_d;
      take_q <= flit_take_i;
      if (flit_take_i) begin
        take_slot_q <= read_slot_q;
        take_first_start_q <= slot_first_start(first_start_q, read_slot_q);
      end
      piece_valid_q <= piece_valid_d;
      piece_start_q <= piece_start_d;
    end
  end

  // Piece and ring data need no reset: valid bits qualify them
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumPieces; k++) begin
      if (piece_valid_d[k]) begin
        piece_data_q[k] <= piece_data_d[k];
        piece_mask_q[k] <= piece_mask_d[k];
        piece_base_q[k] <= piece_base_d[k];
        piece_xlat_q[k] <= piece_xlat_d[k];
      end
    end
    for (int j = 0; j < RingDw; j++) begin
      if (ring_write[j]) begin
        ring_q[j] <= ring_write_data[j];
      end
    end
  end

  // Slot read out the cycle after the take, DWs never written read as filler
  always_comb begin
    flit_body_o.first_start = take_first_start_q;
    for (int d = 0; d < FlitDw; d++) begin
      flit_body_o.tlp_space[32*d+:32] = '0;
      for (int s = 0; s < RingFlits; s++) begin
        if (take_slot_q == slot_t'(s) && ring_valid_q[s*FlitDw+d]) begin
          flit_body_o.tlp_space[32*d+:32] = ring_q[s*FlitDw+d];
        end
      end
    end
  end

  // Placed pieces release their translation tags and count their TLP starts
  for (genvar k = 0; k < NumPieces; k++) begin : gen_release
    always_comb begin
      xlat_release_o[k] = piece_xlat_q[k];
      xlat_release_o[k].valid = piece_valid_q[k] && piece_xlat_q[k].valid;
    end
  end

  assign tlp_count_o = 2'(piece_start_q[0]) + 2'(piece_start_q[1]) + 2'(piece_start_q[2]);

  function automatic slot_t slot_add(slot_t slot, logic [1:0] step);
    logic [2:0] sum;
    sum = 3'(slot) + 3'(step);
    return (sum >= 3'(RingFlits)) ? slot_t'(sum - 3'(RingFlits)) : slot_t'(sum);
  endfunction

  function automatic logic [RingFlits-1:0][5:0] clear_first_start(
      logic [RingFlits-1:0][5:0] first_start, slot_t slot);
    for (int s = 0; s < RingFlits; s++) begin
      if (slot == slot_t'(s)) begin
        first_start[s] = FIRST_START_NONE;
      end
    end
    return first_start;
  endfunction

  function automatic logic [5:0] slot_first_start(logic [RingFlits-1:0][5:0] first_start,
                                                  slot_t slot);
    logic [5:0] value;
    value = FIRST_START_NONE;
    for (int s = 0; s < RingFlits; s++) begin
      if (slot == slot_t'(s)) begin
        value = first_start[s];
      end
    end
    return value;
  endfunction

  function automatic ring_index_t ring_base(slot_t slot, offset_t offset);
    return ring_index_t'(slot) * ring_index_t'(FlitDw) + ring_index_t'(offset);
  endfunction

  // Slot boundaries crossed by a position counted from the partial slot
  function automatic logic [1:0] slots_passed(position_t position);
    if (position >= position_t'(2 * FlitDw)) begin
      return 2'd2;
    end else if (position >= position_t'(FlitDw)) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  function automatic position_t in_slot(position_t position, logic [1:0] passed);
    return position - position_t'(passed) * position_t'(FlitDw);
  endfunction

  function automatic ring_index_t ring_wrap(position_t base, position_t position);
    logic [8:0] sum;
    sum = 9'(base) + 9'(position);
    return (sum >= 9'(RingDw)) ? ring_index_t'(sum - 9'(RingDw)) : ring_index_t'(sum);
  endfunction

  // Handshakes and invariants
  `FDL_ASSERT(a_take_has_flit, flit_take_i |-> flit_full_o || flit_partial_o)
  `FDL_ASSERT(a_ring_room, int'(delta_q) + int'(walk_end_rel) < RingFlits)
  `FDL_ASSERT(a_offset_in_flit, offset_q < offset_t'(FlitDw))
  `FDL_ASSERT(a_start_limit, starts_q <= starts_t'(MaxStarts))
  `FDL_ASSERT(a_no_overwrite, (ring_write & ring_valid_q) == '0)
`ifndef SYNTHESIS
  tx_chunk_t offered_chunk;
  assign offered_chunk = p_chunk_i[0];
`endif

  `FDL_ASSERT(a_p_offer_held,
              p_valid_i[0] && !p_ready_o && link_up |=> !link_up || (p_valid_i == $past(p_valid_i)
              && offered_chunk == $past(offered_chunk)))
  `FDL_ASSERT(a_np_offer_held,
              np_valid_i && !np_ready_o && link_up |=> !link_up || (np_valid_i && np_tlp_i == $past
              (np_tlp_i)))
  `FDL_ASSERT(a_chunk1_needs_chunk0, p_valid_i[1] |-> p_valid_i[0])
  `FDL_ASSERT(a_sop_at_boundary, accept_p && p_chunk_i[0].sop |-> !p_mid_q)
  `FDL_ASSERT(a_sop_after_end, accept_p && p_valid_i[1] && p_chunk_i[1].sop |-> chunk_ends[0])
  `FDL_ASSERT(
      a_chunk_in_line,
      accept_p |-> int'(p_chunk_i[0].start_dw) + int'(p_chunk_i[0].dw_count) <= LINE_DW && p_chunk_i[0].dw_count != '0)
  `FDL_ASSERT(a_np_single_dw, accept_np && tlp_has_data(np_tlp_i.hdr.tlp_type
                              ) |-> np_tlp_i.hdr.len_dw == 10'd1)
  `FDL_ASSERT_KNOWN(a_lane_valid_known, {p_valid_i, np_valid_i, flit_take_i})
  `FDL_COVER(c_three_pieces, accept_np && p_accepted == 2'b11)
  `FDL_COVER(c_np_middle, accept_np && np_middle)
  `FDL_COVER(c_start_pad, accept_p && p_chunk_i[0].sop && starts_q == starts_t'(MaxStarts))
  `FDL_COVER(c_partial_take, take_partial)
  `FDL_COVER(c_three_waiting, delta_q == 2'd3)
  `FDL_COVER(c_two_releases, $countones
             ({xlat_release_o[0].valid, xlat_release_o[1].valid, xlat_release_o[2].valid}) >= 2)

endmodule
