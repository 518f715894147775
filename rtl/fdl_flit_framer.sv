// Flit framer: chooses, frames and hands one flit to the PHY per slot
//
// We keep two flits ahead of the PHY, counting those in the pipeline. In the
// cycle a slot takes one, the next flit is chosen (a due replay, else a new
// payload flit, else a NOP flit) and its sequence number fixed. A replay that
// is due but still behind the replay buffer's store waits a cycle rather than
// letting a NOP in between replayed flits. The cycle
// after, its header is built with the latest ack and credit update and the
// logical flit enters the CRC. Two cycles later the framed flit is sent at
// once if a slot is waiting with nothing queued, or joins a two-entry queue.

`include "fdl_assert.svh"

module fdl_flit_framer
  import fdl_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input link_state_e link_state_i,

    // PHY
    input  logic              phy_tx_ready_i,
    output logic              phy_tx_valid_o,
    output logic [FLIT_W-1:0] phy_tx_flit_o,

    // Packer
    input  logic       flit_full_i,
    input  logic       flit_partial_i,
    output logic       flit_take_o,
    input  flit_body_t flit_body_i,

    // Replay buffer
    input  logic                   new_allowed_i,
    input  logic       [SEQ_W-1:0] new_seq_i,
    output logic                   new_take_o,
    input  logic                   replay_due_i,
    input  logic                   replay_ready_i,
    input  logic       [SEQ_W-1:0] replay_seq_i,
    input  flit_body_t             replay_body_i,
    output logic                   replay_take_o,
    input  logic       [SEQ_W-1:0] nop_seq_i,

    // Header fields
    input  ack_info_t      ack_info_i,
    output logic           ack_taken_o,
    input  credit_update_t cu_i,
    output logic           cu_taken_o,

    output logic      flit_boundary_o,
    output stat_vec_t stat_o
);

  localparam int unsigned Ahead = 2;
  localparam int unsigned WireW = FEC_DATA_BYTES * 8;

  typedef enum logic [1:0] {
    KIND_NOP    = 2'd0,
    KIND_NEW    = 2'd1,
    KIND_REPLAY = 2'd2
  } kind_e;

  typedef struct packed {
    kind_e            kind;
    logic [WireW-1:0] bytes;
  } framed_t;

  logic link_down, link_up;
  logic sent;
  logic replay_wait;
  logic issue;
  kind_e issue_kind;
  logic [SEQ_W-1:0] issue_seq;
  logic [1:0] ahead_q, ahead_d;

  // Build stage
  logic build_q;
  kind_e build_kind_q;
  logic [SEQ_W-1:0] build_seq_q;
  flit_body_t build_body;
  flit_hdr_t build_hdr;
  logic [CRC_COVER_W-1:0] build_bytes;

  // CRC stages
  logic crc_valid;
  logic [CRC_W-1:0] crc;
  logic [CRC_COVER_W-1:0] cover_q1, cover_q2;
  kind_e kind_q1, kind_q2;
  logic framed_valid_q1, framed_valid_q2;
  framed_t framed;

  // Output queue
  logic queue_push, queue_in_ready, queue_out_valid;
  framed_t queue_head;
  logic [$clog2(Ahead+1)-1:0] queue_count;
  logic head_valid;
  framed_t head;

  assign link_down = (link_state_i == LINK_DOWN);
  assign link_up = (link_state_i == LINK_UP);

  // Choice of the next flit, in the slot cycle
  assign sent = phy_tx_valid_o;
  assign replay_wait = link_up && replay_due_i && !replay_ready_i && ahead_q != '0;
  assign issue = !link_down && (ahead_q < 2'(Ahead) || sent) && !replay_wait;

  always_comb begin
    issue_kind = KIND_NOP;
    issue_seq  = nop_seq_i;
    if (link_up && replay_due_i) begin
      if (replay_ready_i) begin
        issue_kind = KIND_REPLAY;
        issue_seq  = replay_seq_i;
      end
    end else if (link_up && new_allowed_i && (flit_full_i || flit_partial_i)) begin
      issue_kind = KIND_NEW;
      issue_seq  = new_seq_i;
    end
  end

  assign flit_take_o = issue && (issue_kind == KIND_NEW);
  assign new_take_o = flit_take_o;
  assign replay_take_o = issue && (issue_kind == KIND_REPLAY);

  always_comb begin
    ahead_d = ahead_q;
    if (issue && !sent) begin
      ahead_d = ahead_q + 1'b1;
    end else if (!issue && sent) begin
      ahead_d = ahead_q - 1'b1;
    end
  end

  // Header and body, built the cycle after the choice
  always_comb begin
    case (build_kind_q)
      KIND_NEW: build_body = flit_body_i;
      KIND_REPLAY: build_body = replay_body_i;
      default: begin
        build_body.first_start = FIRST_START_NONE;
        build_body.tlp_space   = '0;
      end
    endcase

    build_hdr.seq = build_seq_q;
    build_hdr.ack_seq = ack_info_i.ack_seq;
    build_hdr.ack_type = ack_info_i.ack_type;
    build_hdr.nak_id = ack_info_i.nak_id;
    build_hdr.flit_type = (build_kind_q == KIND_NOP) ? FLIT_NOP : FLIT_PAYLOAD;
    build_hdr.first_start = build_body.first_start;
    build_hdr.cu_valid = cu_i.cu_valid;
    build_hdr.cu_sel = cu_i.cu_sel;
    build_hdr.cu_value = cu_i.cu_value;
    build_bytes = {build_body.tlp_space, build_hdr};
  end

  assign cu_taken_o  = build_q && cu_i.cu_valid;
  assign ack_taken_o = build_q;

  fdl_crc64 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(build_q),
      .data_i (build_bytes),
      .valid_o(crc_valid),
      .crc_o  (crc)
  );

  // Flit bytes travel beside the CRC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framed_valid_q1 <= 1'b0;
      framed_valid_q2 <= 1'b0;
    end else if (link_down) begin
      framed_valid_q1 <= 1'b0;
      framed_valid_q2 <= 1'b0;
    end else begin
      framed_valid_q1 <= build_q;
      framed_valid_q2 <= framed_valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (build_q) begin
      cover_q1 <= build_bytes;
      kind_q1  <= build_kind_q;
    end
    if (framed_valid_q1) begin
      cover_q2 <= cover_q1;
      kind_q2  <= kind_q1;
    end
  end

  // CRC most significant byte first
  always_comb begin
    framed.kind = kind_q2;
    framed.bytes[CRC_COVER_W-1:0] = cover_q2;
    for (int b = 0; b < CRC_BYTES; b++) begin
      framed.bytes[CRC_COVER_W+8*b+:8] = crc[CRC_W-8-8*b+:8];
    end
  end

  // Output queue, bypassed when empty at a slot
  assign queue_push = framed_valid_q2 && crc_valid && !(queue_count == '0 && phy_tx_ready_i);

  fdl_fifo #(
      .WIDTH($bits(framed_t)),
      .DEPTH(Ahead)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_down),
      .in_valid_i (queue_push),
      .in_ready_o (queue_in_ready),
      .in_data_i  (framed),
      .out_valid_o(queue_out_valid),
      .out_ready_i(phy_tx_ready_i),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  assign head_valid = queue_out_valid || (framed_valid_q2 && crc_valid);
  assign head = queue_out_valid ? queue_head : framed;

  assign phy_tx_valid_o = phy_tx_ready_i && head_valid && !link_down;
  assign phy_tx_flit_o = interleave(head.bytes);
  assign flit_boundary_o = phy_tx_valid_o;

  // Byte b of the logical flit goes to group b mod 3, position b / 3
  function automatic logic [FLIT_W-1:0] interleave(logic [WireW-1:0] bytes);
    logic [FLIT_W-1:0] wire_flit;
    int unsigned group_base;
    wire_flit = '0;
    for (int b = 0; b < FEC_DATA_BYTES; b++) begin
      case (b % FEC_GROUPS)
        0: group_base = 0;
        1: group_base = 86;
        default: group_base = 171;
      endcase
      wire_flit[8*(group_base+b/FEC_GROUPS)+:8] = bytes[8*b+:8];
    end
    return wire_flit;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
      build_q <= 1'b0;
      build_kind_q <= KIND_NOP;
      build_seq_q <= '0;
    end else if (link_down) begin
      ahead_q <= '0;
      build_q <= 1'b0;
      build_kind_q <= KIND_NOP;
      build_seq_q <= '0;
    end else begin
      ahead_q <= ahead_d;
      build_q <= issue;
      if (issue) begin
        build_kind_q <= issue_kind;
        build_seq_q  <= issue_seq;
      end
    end
  end

  // Events
  always_comb begin
    stat_o = '0;
    stat_o[STAT_FLIT_TX] = phy_tx_valid_o;
    stat_o[STAT_NOP_TX] = phy_tx_valid_o && (head.kind == KIND_NOP);
    stat_o[STAT_REPLAY_TX] = phy_tx_valid_o && (head.kind == KIND_REPLAY);
  end

  // A slot is missed only while the pipeline fills after link down
  logic primed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
    end else if (link_down) begin
      primed_q <= 1'b0;
    end else if (head_valid) begin
      primed_q <= 1'b1;
    end
  end

  `FDL_ASSERT(a_slot_served, phy_tx_ready_i && primed_q && !link_down |-> head_valid)
  `FDL_ASSERT(a_ahead_bound, ahead_q <= 2'(Ahead))
  `FDL_ASSERT(a_send_frees_room, sent |-> issue || replay_wait)
  `FDL_ASSERT(a_queue_room, queue_push |-> queue_in_ready)
  `FDL_ASSERT(
      a_queue_matches_ahead,
      int'(queue_count) + int'(build_q) + int'(framed_valid_q1) + int'(framed_valid_q2) == int'(ahead_q))
  `FDL_ASSERT(a_crc_aligned, framed_valid_q2 |-> crc_valid)
  `FDL_ASSERT(a_valid_only_in_slot, phy_tx_valid_o |-> phy_tx_ready_i)
  `FDL_ASSERT(a_take_has_flit, flit_take_o |-> flit_full_i || flit_partial_i)
  `FDL_ASSERT_KNOWN(a_slot_known, phy_tx_ready_i)
  `FDL_ASSERT_KNOWN(a_valid_known, phy_tx_valid_o)
  `FDL_COVER(c_bypass, phy_tx_valid_o && !queue_out_valid)
  `FDL_COVER(c_replay_sent, stat_o[STAT_REPLAY_TX])
  `FDL_COVER(c_replay_late, issue && link_up && replay_due_i && !replay_ready_i)

endmodule
