// Flit packer: TLP chunks into the TLP space of 59-DW flits
//
// We pack the two posted lanes and the non-posted lane back to back at DW
// granularity into a ring of four flit slots. Offers wait in lane registers,
// the first stage gives every piece its ring position under the eight-start
// and three-flit rules, and the second shifts the pieces into the ring. Up to
// three complete slots wait for the framer, which otherwise closes the slot
// being built when nothing is offered.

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
  localparam int unsigned MaxTlpFlits = 3;
  localparam int unsigned NpDw = TLP_HDR_DW + 1;
  localparam int unsigned PieceDw = LINE_DW;
  localparam int unsigned ShiftDw = RingDw + PieceDw - 1;

  // Largest offset of the partial slot, with two complete slots waiting, at
  // which a cycle of input cannot complete a fourth slot. Posted chunks bring
  // at most 64 DWs, 69 with the NP TLP, and at most 41 follow a pad.
  localparam int unsigned PostedMaxOffset = 2 * FlitDw - 2 * LINE_DW - 1;
  localparam int unsigned AllMaxOffset = 2 * FlitDw - (2 * LINE_DW + NpDw) - 1;

  typedef logic [1:0] slot_t;
  typedef logic [$clog2(FlitDw)-1:0] offset_t;
  typedef logic [$clog2(MaxStarts+1)-1:0] starts_t;
  typedef logic [$clog2(PieceDw+1)-1:0] count_t;
  typedef logic [7:0] position_t;
  typedef logic signed [9:0] limit_t;

  // Positions of one cycle's pieces, from DW 0 of the partial slot
  typedef struct packed {
    position_t [2:0] pos;
    offset_t         end_offset;
    logic [1:0]      end_rel;
    starts_t         end_starts;
  } walk_t;

  // Sizes and sums of one cycle's pieces, in stream order
  typedef struct packed {
    position_t [2:0] size;
    position_t       sum_01;
    position_t       sum_12;
    position_t       sum_012;
  } stream_sums_t;

  // Posted lane sums, alone and with an NP TLP of each size (index: NP has data)
  typedef struct packed {
    position_t       c0;
    position_t       c1;
    position_t       c01;
    position_t [1:0] c0_np;
    position_t [1:0] c1_np;
    position_t [1:0] c01_np;
  } lane_sums_t;

  typedef enum logic [1:0] {
    PIECE_NP = 2'd0,
    PIECE_C0 = 2'd1,
    PIECE_C1 = 2'd2
  } piece_e;

  localparam int unsigned NumPieces = 3;
  localparam int unsigned NumOrders = 3;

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
  position_t [2:0] first_pos_d, first_pos_q;
  logic [2:0] first_is_start_d, first_is_start_q;
  logic first_keep_d, first_keep_q;
  slot_t first_slot_d, first_slot_q;

  // Pieces of the cycle, indexed by piece_e
  logic [NumPieces-1:0] piece_valid_d, piece_valid_q;
  position_t piece_pos_d[NumPieces];
  position_t piece_pos_q[NumPieces];
  slot_t write_slot_d, write_slot_q;
  logic [PieceDw*32-1:0] piece_data_d[NumPieces];
  logic [PieceDw*32-1:0] piece_data_q[NumPieces];
  logic [PieceDw-1:0] piece_mask_d[NumPieces];
  logic [PieceDw-1:0] piece_mask_q[NumPieces];
  logic [NumPieces-1:0] piece_start_d, piece_start_q;

  // Lane registers
  logic [1:0] lane_p_valid_q;
  tx_chunk_t lane_chunk_q[2];
  logic lane_np_valid_q;
  tx_np_tlp_t lane_np_q;
  logic lane_p_free, lane_np_free;
  lane_sums_t lane_sums_d, lane_sums_q;
  limit_t lane_limit_base_d[2];
  limit_t lane_limit_base_q[2];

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

  // Lane acceptance from the lane registers
  assign space_ok = (delta_q < 2'd2) || (delta_q == 2'd2 && offset_q <= offset_t'(PostedMaxOffset));
  assign space_np = (delta_q < 2'd2) ||
      (delta_q == 2'd2 && (!lane_p_valid_q[0] || offset_q <= offset_t'(AllMaxOffset)));

  for (genvar c = 0; c < 2; c++) begin : gen_chunk_end
    assign chunk_ends[c] = lane_chunk_q[c].eop;
  end

  // Posted chunks that already waited in their register when the NP TLP
  // entered its own are older, so the NP goes after them. The queues count a
  // posted TLP as sent once its header is taken here and may then release an
  // NP TLP of the same function and VC, which must not pass it.
  logic p_older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_older_q <= 1'b0;
    end else if (link_down) begin
      p_older_q <= 1'b0;
    end else if (lane_np_free) begin
      p_older_q <= np_ready_o && np_valid_i && lane_p_valid_q[0] && !accept_p;
    end else if (accept_p) begin
      p_older_q <= 1'b0;
    end
  end

  // An NP TLP goes in at the first TLP boundary of the posted stream in this
  // cycle: before chunk 0, between the chunks, or after the last chunk. Behind
  // older chunks only the boundary after the last of them will do.
  always_comb begin
    np_first = !p_mid_q && !p_older_q;
    np_middle = !np_first && lane_p_valid_q[0] && chunk_ends[0] &&
        !(p_older_q && lane_p_valid_q[1]);
    np_last = !np_first && !np_middle && lane_p_valid_q[1] && chunk_ends[1];
    np_boundary = np_first || np_middle || np_last;
  end

  assign accept_p = link_up && lane_p_valid_q[0] && space_ok;

  // Starting a ninth TLP with the NP in front would push 69 DWs past a pad,
  // more than the last free slot holds with two complete slots waiting.
  assign accept_np = link_up && lane_np_valid_q && space_np && np_boundary &&
      !(np_first && starts_q == starts_t'(MaxStarts) && delta_q == 2'd2);

  assign p_accepted = accept_p ? lane_p_valid_q : 2'b00;

  // A lane register takes a new offer when it is empty or placed this cycle
  assign lane_p_free = !lane_p_valid_q[0] || accept_p;
  assign lane_np_free = !lane_np_valid_q || accept_np;
  assign p_ready_o = link_up && lane_p_free;
  assign np_ready_o = link_up && lane_np_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_p_valid_q  <= '0;
      lane_np_valid_q <= 1'b0;
    end else if (link_down) begin
      lane_p_valid_q  <= '0;
      lane_np_valid_q <= 1'b0;
    end else begin
      if (lane_p_free) begin
        lane_p_valid_q <= p_ready_o ? p_valid_i : 2'b00;
      end
      if (lane_np_free) begin
        lane_np_valid_q <= np_ready_o && np_valid_i;
      end
    end
  end

  // Sums and TLP limits of the offered chunks, registered with them so that
  // the walk starts from finished sums. Chunk 1 counts zero when it is not
  // offered, which matches its lane valid bit whenever chunk 0 is held.
  always_comb begin
    position_t chunk_count[2];
    chunk_count[0]  = position_t'(p_chunk_i[0].dw_count);
    chunk_count[1]  = p_valid_i[1] ? position_t'(p_chunk_i[1].dw_count) : '0;
    lane_sums_d.c0  = chunk_count[0];
    lane_sums_d.c1  = chunk_count[1];
    lane_sums_d.c01 = chunk_count[0] + chunk_count[1];
    for (int d = 0; d < 2; d++) begin
      lane_sums_d.c0_np[d]  = chunk_count[0] + position_t'(TLP_HDR_DW + d);
      lane_sums_d.c1_np[d]  = chunk_count[1] + position_t'(TLP_HDR_DW + d);
      lane_sums_d.c01_np[d] = chunk_count[0] + chunk_count[1] + position_t'(TLP_HDR_DW + d);
    end
    for (int c = 0; c < 2; c++) begin
      lane_limit_base_d[c] = limit_t'(MaxTlpFlits * FlitDw) -
          limit_t'(tlp_wire_dw(tlp_hdr_t'(p_chunk_i[c].data[TLP_HDR_W-1:0])));
    end
  end

  // Lane data is qualified by the valid bits
  always_ff @(posedge clk_i) begin
    if (p_ready_o && p_valid_i[0]) begin
      lane_chunk_q <= p_chunk_i;
      lane_sums_q <= lane_sums_d;
      lane_limit_base_q <= lane_limit_base_d;
    end
    if (np_ready_o && np_valid_i) begin
      lane_np_q <= np_tlp_i;
    end
  end

  // Framer side
  assign flit_full_o = (delta_q != 2'd0);
  assign flit_partial_o = (delta_q == 2'd0) && (offset_q != '0) && !p_mid_q &&
      !lane_p_valid_q[0] && !lane_np_valid_q && !p_valid_i[0] && !np_valid_i && link_up;
  assign take_full = flit_take_i && flit_full_o;
  assign take_partial = flit_take_i && !flit_full_o;

  // Piece order and positions. The walk runs for each of the three stream
  // orders and the four outcomes of the lane acceptance, so that the order
  // and the space check only pick a result.
  always_comb begin
    piece_e order[NumPieces];
    logic [NumPieces-1:0] lane_valid;
    logic [NumPieces-1:0] lane_start;
    count_t lane_count[NumPieces];
    logic [NumPieces-1:0] order_is_np;
    logic [NumPieces-1:0] order_lane_valid;
    logic [NumPieces-1:0] order_start;
    logic [NumPieces-1:0] order_valid;
    logic [NumPieces-1:0] is_start;
    logic [NumPieces-1:0] piece_set[NumPieces];
    logic np_data;
    stream_sums_t sums;
    walk_t outcome[NumOrders][4];
    walk_t walk;
    logic [1:0] delta_plus[4];
    position_t room;
    logic [1:0] order_index;
    limit_t lane_limit[NumPieces];
    limit_t limit[NumPieces];

    // Lane pieces, indexed by piece_e
    lane_valid[PIECE_NP] = lane_np_valid_q;
    lane_start[PIECE_NP] = 1'b1;
    np_data = tlp_has_data(lane_np_q.hdr.tlp_type);
    lane_count[PIECE_NP] = np_data ? count_t'(NpDw) : count_t'(TLP_HDR_DW);
    for (int c = 0; c < 2; c++) begin
      lane_valid[int'(PIECE_C0)+c] = lane_p_valid_q[c];
      lane_start[int'(PIECE_C0)+c] = lane_chunk_q[c].sop;
      lane_count[int'(PIECE_C0)+c] = lane_chunk_q[c].dw_count;
    end

    room = position_t'(FlitDw) - position_t'(offset_q);

    // Furthest a start may lie past the offset and still end within three
    // flits. Only a start chunk needs it, and an NP TLP always fits.
    lane_limit[PIECE_NP] = limit_t'(MaxTlpFlits * FlitDw) - limit_t'(offset_q) -
        limit_t'(lane_count[PIECE_NP]);
    for (int c = 0; c < 2; c++) begin
      lane_limit[int'(PIECE_C0)+c] = lane_limit_base_q[c] - limit_t'(offset_q);
    end

    // Slot count after the take, for each number of slots the stream completes
    for (int rel = 0; rel < 4; rel++) begin
      delta_plus[rel] = delta_q + 2'(rel) - 2'(take_full);
    end

    // Outcome index: bit 0 the posted lane, bit 1 the NP lane. An outcome that
    // takes a lane is only chosen when its register holds a piece, so only
    // chunk 1 needs its valid bit here, and the lane sums already hold it.
    write_slot_d = slot_add(read_slot_q, delta_q);
    for (int order_option = 0; order_option < NumOrders; order_option++) begin
      for (int outcome_index = 0; outcome_index < 4; outcome_index++) begin
        for (int k = 0; k < NumPieces; k++) begin
          piece_e piece;
          piece = stream_piece(2'(order_option), 2'(k));
          order_valid[k] = (piece == PIECE_C1) ? lane_valid[piece] && outcome_index[0] :
              ((piece == PIECE_NP) ? outcome_index[1] : outcome_index[0]);
          piece_set[k] = '0;
          piece_set[k][piece] = (piece == PIECE_NP) ? outcome_index[1] : outcome_index[0];
          is_start[k] = order_valid[k] && lane_start[piece];
          limit[k] = lane_limit[piece];
        end
        for (int k = 0; k < NumPieces; k++) begin
          sums.size[k] = piece_sum(lane_sums_q, np_data, piece_set[k]);
        end
        sums.sum_01 = piece_sum(lane_sums_q, np_data, piece_set[0] | piece_set[1]);
        sums.sum_12 = piece_sum(lane_sums_q, np_data, piece_set[1] | piece_set[2]);
        sums.sum_012 = piece_sum(lane_sums_q, np_data, piece_set[0] | piece_set[1] | piece_set[2]);
        outcome[order_option][outcome_index] =
            walk_pieces(sums, is_start, limit, offset_q, room, starts_q);
      end
    end

    // Order of the pieces in the stream
    order_index = np_first ? 2'd0 : (np_middle ? 2'd1 : 2'd2);
    for (int k = 0; k < NumPieces; k++) begin
      order[k] = stream_piece(order_index, 2'(k));
      order_is_np[k] = (order[k] == PIECE_NP);
      order_lane_valid[k] = lane_valid[order[k]];
      order_start[k] = lane_start[order[k]];
    end

    walk = outcome[order_index][{accept_np, accept_p}];
    walk_end_rel = walk.end_rel;
    for (int k = 0; k < NumPieces; k++) begin
      order_valid[k] = order_is_np[k] ? accept_np : (accept_p && order_lane_valid[k]);
      is_start[k] = order_valid[k] && order_start[k];
    end

    // First starts are found in the placement stage
    first_pos_d = walk.pos;
    first_is_start_d = is_start;
    first_keep_d = (starts_q != '0);
    first_slot_d = slot_add(read_slot_q, delta_q);

    // Pieces toward the placement stage
    for (int k = 0; k < NumPieces; k++) begin
      piece_pos_d[k] = '0;
    end
    piece_valid_d = '0;
    piece_start_d = '0;
    for (int k = 0; k < NumPieces; k++) begin
      piece_valid_d[order[k]] = order_valid[k];
      piece_start_d[order[k]] = is_start[k];
      piece_pos_d[order[k]]   = walk.pos[k];
    end

    // Slot state after input and take
    read_slot_d = read_slot_q;
    delta_d = delta_plus[walk.end_rel];
    offset_d = walk.end_offset;
    starts_d = walk.end_starts;
    if (take_full) begin
      read_slot_d = slot_add(read_slot_q, 2'd1);
    end else if (take_partial) begin
      read_slot_d = slot_add(read_slot_q, 2'd1);
      offset_d = '0;
      starts_d = '0;
    end

    // Posted stream position
    p_mid_d = p_mid_q;
    if (p_accepted[1]) begin
      p_mid_d = !chunk_ends[1];
    end else if (p_accepted[0]) begin
      p_mid_d = !chunk_ends[0];
    end
  end

  // Stream orders: the NP TLP before chunk 0, between the chunks, or last
  function automatic piece_e stream_piece(logic [1:0] order_option, logic [1:0] position);
    case (position)
      2'd0: return (order_option == 2'd0) ? PIECE_NP : PIECE_C0;
      2'd1:
      return (order_option == 2'd0) ? PIECE_C0 : ((order_option == 2'd1) ? PIECE_NP : PIECE_C1);
      default: return (order_option == 2'd2) ? PIECE_NP : PIECE_C1;
    endcase
  endfunction

  // Sum of a set of lane pieces, picked from the lane sums
  function automatic position_t piece_sum(lane_sums_t lane_sums, logic np_data,
                                          logic [NumPieces-1:0] pieces);
    logic [1:0] chunks;
    chunks = {pieces[PIECE_C1], pieces[PIECE_C0]};
    case (chunks)
      2'b00:   return pieces[PIECE_NP] ? position_t'(TLP_HDR_DW) + position_t'(np_data) : '0;
      2'b01:   return pieces[PIECE_NP] ? lane_sums.c0_np[np_data] : lane_sums.c0;
      2'b10:   return pieces[PIECE_NP] ? lane_sums.c1_np[np_data] : lane_sums.c1;
      default: return pieces[PIECE_NP] ? lane_sums.c01_np[np_data] : lane_sums.c01;
    endcase
  endfunction

  // Positions of the pieces in stream order. A start that would be the ninth
  // in the partial slot, or whose TLP would end beyond three flits, moves to
  // the next slot. Later slots begin with no starts and no start there lies
  // past DW 37, so at most one pad a cycle.
  function automatic walk_t walk_pieces(stream_sums_t sums, logic [NumPieces-1:0] is_start,
                                        limit_t limit[NumPieces], offset_t offset, position_t room,
                                        starts_t starts_now);
    walk_t result;
    position_t sum_01, sum_012, sum_12;
    position_t prefix[NumPieces];
    position_t room_far;
    logic [1:0] prefix_rel[NumPieces];
    logic [1:0] end_rel_no_pad;
    offset_t end_offset_no_pad;
    starts_t starts_no_pad, starts_pad0, starts_pad1;
    starts_t starts_before[NumPieces+1];
    logic [NumPieces-1:0] pad;

    // Slot boundaries are compared against the room left in the partial
    // slot, so no sum waits for the offset to be added. The room up to the
    // end of the next slot is taken from the offset directly, beside the
    // room, to keep one adder off the compares.
    room_far = position_t'(2 * FlitDw) - position_t'(offset);
    sum_01 = sums.sum_01;
    sum_12 = sums.sum_12;
    sum_012 = sums.sum_012;
    prefix[0] = '0;
    prefix[1] = sums.size[0];
    prefix[2] = sum_01;
    for (int k = 0; k < NumPieces; k++) begin
      prefix_rel[k] = (prefix[k] >= room_far) ? 2'd2 : ((prefix[k] >= room) ? 2'd1 : 2'd0);
    end

    starts_before[0] = starts_now;
    for (int k = 0; k < NumPieces; k++) begin
      starts_before[k+1] = starts_before[k] + starts_t'(is_start[k]);
    end
    for (int k = 0; k < NumPieces; k++) begin
      pad[k] = is_start[k] && prefix_rel[k] == 2'd0 &&
          (starts_before[k] == starts_t'(MaxStarts) || limit_t'(prefix[k]) > limit[k]);
    end

    // Positions and the end of the stream for every pad case, side by side
    end_rel_no_pad = (sum_012 >= room_far) ? 2'd2 : ((sum_012 >= room) ? 2'd1 : 2'd0);
    case (end_rel_no_pad)
      2'd0: end_offset_no_pad = offset_t'(sum_012 + position_t'(FlitDw) - room);
      2'd1: end_offset_no_pad = offset_t'(sum_012 - room);
      default: end_offset_no_pad = offset_t'(sum_012 - room_far);
    endcase

    if (pad[0]) begin
      result.pos[0] = position_t'(FlitDw);
      result.pos[1] = position_t'(FlitDw) + prefix[1];
      result.pos[2] = position_t'(FlitDw) + prefix[2];
      result.end_rel = (sum_012 >= position_t'(FlitDw)) ? 2'd2 : 2'd1;
      result.end_offset = offset_t'((sum_012 >= position_t'(FlitDw)) ?
                                    sum_012 - position_t'(FlitDw) : sum_012);
    end else if (pad[1]) begin
      result.pos[0] = position_t'(offset);
      result.pos[1] = position_t'(FlitDw);
      result.pos[2] = position_t'(FlitDw) + sums.size[1];
      result.end_rel = (sum_12 >= position_t'(FlitDw)) ? 2'd2 : 2'd1;
      result.end_offset = offset_t'((sum_12 >= position_t'(FlitDw)) ?
                                    sum_12 - position_t'(FlitDw) : sum_12);
    end else if (pad[2]) begin
      result.pos[0] = position_t'(offset);
      result.pos[1] = position_t'(offset) + prefix[1];
      result.pos[2] = position_t'(FlitDw);
      result.end_rel = 2'd1;
      result.end_offset = offset_t'(sums.size[2]);
    end else begin
      for (int k = 0; k < NumPieces; k++) begin
        result.pos[k] = position_t'(offset) + prefix[k];
      end
      result.end_rel = end_rel_no_pad;
      result.end_offset = end_offset_no_pad;
    end

    // Starts in the slot where the stream ends, for each pad case. After a
    // pad the pieces that follow it lie within the next slot unless their
    // sum reaches a further one.
    starts_no_pad = (end_rel_no_pad == 2'd0) ? starts_before[NumPieces] : '0;
    starts_pad0   = '0;
    for (int k = 0; k < NumPieces; k++) begin
      if (end_rel_no_pad != 2'd0 && is_start[k] && prefix_rel[k] == end_rel_no_pad) begin
        starts_no_pad = starts_no_pad + 1'b1;
      end
      if (is_start[k] && (prefix[k] >= position_t'(FlitDw)) == (sum_012 >= position_t'(FlitDw))) begin
        starts_pad0 = starts_pad0 + 1'b1;
      end
    end
    starts_pad1 = (sum_12 >= position_t'(FlitDw)) ? '0 :
        starts_t'(is_start[1]) + starts_t'(is_start[2]);
    if (pad[0]) begin
      result.end_starts = starts_pad0;
    end else if (pad[1]) begin
      result.end_starts = starts_pad1;
    end else if (pad[2]) begin
      result.end_starts = starts_t'(1);
    end else begin
      result.end_starts = starts_no_pad;
    end
    return result;
  endfunction

  // Piece data, shifted to DW 0 and masked to its length
  always_comb begin
    logic [PieceDw*32-1:0] line;
    for (int c = 0; c < 2; c++) begin
      line = lane_chunk_q[c].data >> (32 * lane_chunk_q[c].start_dw);
      for (int d = 0; d < PieceDw; d++) begin
        piece_mask_d[int'(PIECE_C0)+c][d] = (d < int'(lane_chunk_q[c].dw_count));
        piece_data_d[int'(PIECE_C0)+c][32*d+:32] =
            piece_mask_d[int'(PIECE_C0)+c][d] ? line[32*d+:32] : '0;
      end
    end
    piece_data_d[PIECE_NP] = '0;
    piece_mask_d[PIECE_NP] = '0;
    piece_data_d[PIECE_NP][TLP_HDR_W-1:0] = lane_np_q.hdr;
    piece_data_d[PIECE_NP][TLP_HDR_W+:32] = lane_np_q.data;
    piece_mask_d[PIECE_NP][TLP_HDR_DW-1:0] = '1;
    piece_mask_d[PIECE_NP][TLP_HDR_DW] = tlp_has_data(lane_np_q.hdr.tlp_type);
  end

  // Placement into the ring. The pieces are shifted to their positions from
  // the partial slot, and the result is rotated to that slot in the ring,
  // which takes one of four fixed rotations and needs no adder.
  always_comb begin
    logic [ShiftDw*32-1:0] shifted_data;
    logic [ShiftDw-1:0] shifted_mask;
    logic [RingDw-1:0][31:0] stream_data;
    logic [RingDw-1:0] stream_write;
    stream_data  = '0;
    stream_write = '0;
    for (int k = 0; k < NumPieces; k++) begin
      shifted_data = (ShiftDw * 32)'(piece_data_q[k]) << (32 * piece_pos_q[k]);
      shifted_mask = piece_valid_q[k] ? ShiftDw'(piece_mask_q[k]) << piece_pos_q[k] : '0;
      for (int j = 0; j < RingDw; j++) begin
        if (shifted_mask[j]) begin
          stream_write[j] = 1'b1;
          stream_data[j] |= shifted_data[32*j+:32];
        end
      end
      for (int j = RingDw; j < ShiftDw; j++) begin
        if (shifted_mask[j]) begin
          stream_write[j-RingDw] = 1'b1;
          stream_data[j-RingDw] |= shifted_data[32*j+:32];
        end
      end
    end

    ring_write_data = '0;
    ring_write = '0;
    for (int slot = 0; slot < RingFlits; slot++) begin
      if (write_slot_q == slot_t'(slot)) begin
        for (int j = 0; j < RingDw; j++) begin
          ring_write[(j+slot*FlitDw)%RingDw] = stream_write[j];
          ring_write_data[(j+slot*FlitDw)%RingDw] = stream_data[j];
        end
      end
    end
  end

  // First starts: set with the pieces, cleared the cycle a slot is read out.
  // The first start piece in each slot the pieces reach sets it, and the
  // partial slot keeps the one it has.
  always_comb begin
    logic [2:0] first_valid;
    logic [2:0][5:0] first_offset;
    first_valid  = '0;
    first_offset = '0;
    for (int k = NumPieces - 1; k >= 0; k--) begin
      for (int rel = 0; rel < 3; rel++) begin
        if (first_is_start_q[k] && slots_passed(
                first_pos_q[k]
            ) == 2'(rel) && !(rel == 0 && first_keep_q)) begin
          first_valid[rel]  = 1'b1;
          first_offset[rel] = 6'(in_slot(first_pos_q[k], 2'(rel)));
        end
      end
    end

    first_start_d = first_start_q;
    for (int rel = 0; rel < 3; rel++) begin
      for (int slot = 0; slot < RingFlits; slot++) begin
        if (first_valid[rel] && slot_add(first_slot_q, 2'(rel)) == slot_t'(slot)) begin
          first_start_d[slot] = first_offset[rel];
        end
      end
    end
    if (take_q) begin
      first_start_d = clear_first_start(first_start_d, take_slot_q);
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
      piece_valid_q <= '0;
      piece_start_q <= '0;
      first_pos_q <= '0;
      first_is_start_q <= '0;
      first_keep_q <= 1'b0;
      first_slot_q <= '0;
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
      first_is_start_q <= '0;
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
      end
      piece_valid_q <= piece_valid_d;
      piece_start_q <= piece_start_d;
      first_pos_q <= first_pos_d;
      first_is_start_q <= first_is_start_d;
      first_keep_q <= first_keep_d;
      first_slot_q <= first_slot_d;
    end
  end

  // Piece and ring data need no reset: valid bits qualify them. A ring DW
  // takes the write data whenever it is not valid and a piece is placed, so
  // the late write mask only sets valid bits. Data written where the mask is
  // clear is never read out.
  always_ff @(posedge clk_i) begin
    if (piece_valid_d != '0) begin
      write_slot_q <= write_slot_d;
    end
    for (int k = 0; k < NumPieces; k++) begin
      if (piece_valid_d[k]) begin
        piece_data_q[k] <= piece_data_d[k];
        piece_mask_q[k] <= piece_mask_d[k];
      end
    end
    piece_pos_q <= piece_pos_d;
    for (int j = 0; j < RingDw; j++) begin
      if (!ring_valid_q[j] && piece_valid_q != '0) begin
        ring_q[j] <= ring_write_data[j];
      end
    end
  end

  // Slot read out the cycle after the take, DWs never written read as filler
  always_comb begin
    flit_body_o.first_start = slot_first_start(first_start_q, take_slot_q);
    for (int d = 0; d < FlitDw; d++) begin
      flit_body_o.tlp_space[32*d+:32] = '0;
      for (int s = 0; s < RingFlits; s++) begin
        if (take_slot_q == slot_t'(s) && ring_valid_q[s*FlitDw+d]) begin
          flit_body_o.tlp_space[32*d+:32] = ring_q[s*FlitDw+d];
        end
      end
    end
  end

  // A TLP's tag is released as its last piece is placed, or as link down
  // drops it from a lane register
  always_comb begin
    xlat_release_o[PIECE_NP] = lane_np_q.xlat;
    xlat_release_o[PIECE_NP].valid = lane_np_valid_q && lane_np_q.xlat.valid &&
        (accept_np || link_down);
    for (int c = 0; c < 2; c++) begin
      xlat_release_o[int'(PIECE_C0)+c] = lane_chunk_q[c].xlat;
      xlat_release_o[int'(PIECE_C0)+c].valid = lane_p_valid_q[c] && lane_chunk_q[c].eop &&
          lane_chunk_q[c].xlat.valid && (accept_p || link_down);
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

  // Handshakes and invariants
  `FDL_ASSERT(a_take_has_flit, flit_take_i |-> flit_full_o || flit_partial_o)
  `FDL_ASSERT(a_ring_room, int'(delta_q) + int'(walk_end_rel) < RingFlits)
  `FDL_ASSERT(a_offset_in_flit, offset_q < offset_t'(FlitDw))
  `FDL_ASSERT(a_start_limit, starts_q <= starts_t'(MaxStarts))
  `FDL_ASSERT(a_no_overwrite, (ring_write & ring_valid_q) == '0)
  `FDL_ASSERT(
      a_lane_sums,
      lane_p_valid_q[0] |-> lane_sums_q.c01 == position_t'(lane_chunk_q[0].dw_count) + (lane_p_valid_q[1] ? position_t'(lane_chunk_q[1].dw_count) : '0))
`ifndef SYNTHESIS
  tx_chunk_t offered_chunk;
  assign offered_chunk = p_chunk_i[0];

  // Flits from the start of every TLP to the one its last DW lands in. The
  // posted TLP in progress keeps the distance from its start slot to the
  // partial slot across cycles.
  logic [2:0] p_span_q, p_span_d;
  logic [2:0] end_span[NumPieces];
  logic [NumPieces-1:0] piece_ends;

  always_comb begin
    logic [2:0] start_slot;
    logic [2:0] end_slot;
    count_t count;
    logic started;
    started = 1'b0;
    start_slot = '0;
    p_span_d = p_span_q;
    for (int k = 0; k < NumPieces; k++) begin
      end_span[k] = '0;
    end

    count = tlp_has_data(lane_np_q.hdr.tlp_type) ? count_t'(NpDw) : count_t'(TLP_HDR_DW);
    end_span[PIECE_NP] = slot_of(piece_pos_d[PIECE_NP] + position_t'(count) - 1'b1) -
        slot_of(piece_pos_d[PIECE_NP]);
    piece_ends[PIECE_NP] = piece_valid_d[PIECE_NP];

    for (int c = 0; c < 2; c++) begin
      count = lane_chunk_q[c].dw_count;
      end_slot = slot_of(piece_pos_d[int'(PIECE_C0)+c] + position_t'(count) - 1'b1);
      if (piece_start_d[int'(PIECE_C0)+c]) begin
        started = 1'b1;
        start_slot = slot_of(piece_pos_d[int'(PIECE_C0)+c]);
      end
      end_span[int'(PIECE_C0)+c]   = started ? end_slot - start_slot : p_span_q + end_slot;
      piece_ends[int'(PIECE_C0)+c] = piece_valid_d[int'(PIECE_C0)+c] && lane_chunk_q[c].eop;
    end

    if (p_accepted != '0) begin
      p_span_d = started ? 3'(walk_end_rel) - start_slot : p_span_q + 3'(walk_end_rel);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_span_q <= '0;
    end else if (link_down) begin
      p_span_q <= '0;
    end else begin
      p_span_q <= p_span_d;
    end
  end

  function automatic logic [2:0] slot_of(position_t position);
    if (position >= position_t'(3 * FlitDw)) begin
      return 3'd3;
    end
    return 3'(slots_passed(position));
  endfunction

  for (genvar k = 0; k < NumPieces; k++) begin : gen_tlp_end
    `FDL_ASSERT(a_tlp_in_three_flits, piece_ends[k] |-> end_span[k] < 3'(MaxTlpFlits))
  end
`endif

  `FDL_ASSERT(a_p_offer_held,
              p_valid_i[0] && !p_ready_o && link_up |=> !link_up || (p_valid_i == $past(p_valid_i)
              && offered_chunk == $past(offered_chunk)))
  `FDL_ASSERT(a_np_offer_held,
              np_valid_i && !np_ready_o && link_up |=> !link_up || (np_valid_i && np_tlp_i == $past
              (np_tlp_i)))
  `FDL_ASSERT(a_chunk1_needs_chunk0, p_valid_i[1] |-> p_valid_i[0])
  `FDL_ASSERT(a_sop_at_boundary, accept_p && lane_chunk_q[0].sop |-> !p_mid_q)
  `FDL_ASSERT(a_sop_after_end,
              accept_p && lane_p_valid_q[1] && lane_chunk_q[1].sop |-> chunk_ends[0])
  `FDL_ASSERT(
      a_chunk_in_line,
      accept_p |-> int'(lane_chunk_q[0].start_dw) + int'(lane_chunk_q[0].dw_count) <= LINE_DW && lane_chunk_q[0].dw_count != '0)
  `FDL_ASSERT(a_np_single_dw, accept_np && tlp_has_data(lane_np_q.hdr.tlp_type
                              ) |-> lane_np_q.hdr.len_dw == 10'd1)
  `FDL_ASSERT(a_lane_pair, lane_p_valid_q[1] |-> lane_p_valid_q[0])
  `FDL_ASSERT_KNOWN(a_lane_valid_known, {p_valid_i, np_valid_i, flit_take_i})
  `FDL_COVER(c_three_pieces, accept_np && p_accepted == 2'b11)
  `FDL_COVER(c_np_middle, accept_np && np_middle)
  `FDL_COVER(c_np_behind_older, accept_np && p_older_q)
  `FDL_ASSERT(a_older_stay_first, p_older_q |-> !accept_np || accept_p)
  `FDL_ASSERT(
      a_np_at_boundary,
      accept_np && (p_mid_q || p_older_q) |-> accept_p && (np_middle ? chunk_ends[0] : (lane_p_valid_q[1] && chunk_ends[1])))
  `FDL_COVER(
      c_np_waits_mid_tlp,
      lane_np_valid_q && p_mid_q && accept_p && !chunk_ends[0] && !(lane_p_valid_q[1] && chunk_ends[1]))
  `FDL_ASSERT(
      a_down_empties,
      link_down |=> ring_valid_q == '0 && !p_mid_q && lane_p_valid_q == '0 && !lane_np_valid_q && delta_q == '0)
  `FDL_COVER(c_start_pad, accept_p && lane_chunk_q[0].sop && starts_q == starts_t'(MaxStarts))
  `FDL_COVER(c_partial_take, take_partial)
  `FDL_COVER(c_three_waiting, delta_q == 2'd3)
  `FDL_COVER(c_lane_dropped, link_down && (lane_p_valid_q[0] || lane_np_valid_q))
  `FDL_COVER(c_two_releases, $countones
             ({xlat_release_o[0].valid, xlat_release_o[1].valid, xlat_release_o[2].valid}) >= 2)

endmodule
