// TLP unpacker
//
// Every flit is decoded at each DW position on entry, so the planner only
// follows precomputed next-start pointers through a window of two flits and
// places up to two beats a cycle: the next line of the one open multi-beat TLP
// and new TLPs in link order. An extract stage, one cycle behind, cuts headers
// and address-aligned lines out of the data window. Request beats leave in
// lane pairs through a small queue, completions go straight to registers, and
// malformed TLPs are skipped and logged.

`include "fdl_assert.svh"

module fdl_tlp_unpacker
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flit_valid_i,
    input  flit_body_t   flit_i,
    output logic         flit_ready_o,
    input  logic         link_down_i,
    output logic         req0_valid_o,
    output rx_beat_t     req0_o,
    input  logic         req0_ready_i,
    output logic         req1_valid_o,
    output rx_beat_t     req1_o,
    input  logic         req1_ready_i,
    output logic         cpl_valid_o,
    output rx_cpl_beat_t cpl_o,
    output logic         ats_cpl_valid_o,
    output rx_beat_t     ats_cpl_o,
    output logic         msg_cpl_valid_o,
    output rx_beat_t     msg_cpl_o,
    output credit_free_t credit_free_o,
    output err_event_t   err_o,
    output stat_vec_t    stat_o
);

  localparam int unsigned FlitDw = FLIT_DW;
  localparam int unsigned WindowDw = 2 * FlitDw;
  localparam int unsigned FullDecodeDw = FULL_DECODE_DW;
  localparam int unsigned LineOffsetW = 8;
  localparam int unsigned HdrPosW = 7;
  localparam int unsigned LaneIdxW = DW_IDX_W;
  localparam int unsigned PairDepth = 3;
  localparam int unsigned PairCountW = $clog2(PairDepth + 1);
  localparam int unsigned TlpCountW = 4;
  localparam logic [POS_W-1:0] FlitEnd = POS_W'(FlitDw);
  localparam logic [POS_W-1:0] WindowEnd = POS_W'(WindowDw);

  typedef struct packed {
    logic                   valid;
    unpack_lane_e           lane;
    logic                   sop;
    logic                   eop;
    logic                   data_valid;
    logic                   drop;
    logic [HdrPosW-1:0]     hdr_pos;
    logic [LineOffsetW-1:0] line_offset;
    logic [LaneIdxW-1:0]    lane_lo;
    logic [LaneIdxW-1:0]    lane_hi;
    logic [TICKET_W-1:0]    ticket;
  } slot_plan_t;

  typedef struct packed {
    logic     l0_valid;
    rx_beat_t l0;
    logic     l1_valid;
    tlp_hdr_t l1_hdr;
  } req_pair_t;

  // ---------------------------------------------------------------------
  // Decode stage

  logic dec_valid, dec_take;
  flit_meta_t dec_meta;
  straddle_meta_t dec_prev_meta, nxt_prev_meta_q;
  flit_dws_t dec_dws;

  fdl_tlp_flit_decode u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_down_i (link_down_i),
      .flit_valid_i(flit_valid_i),
      .flit_i      (flit_i),
      .flit_ready_o(flit_ready_o),
      .valid_o     (dec_valid),
      .meta_o      (dec_meta),
      .prev_meta_o (dec_prev_meta),
      .dws_o       (dec_dws),
      .take_i      (dec_take)
  );

  // ---------------------------------------------------------------------
  // Decode window and planner

  logic cur_valid_q, nxt_valid_q;
  flit_meta_t cur_meta_q, nxt_meta_q;
  logic shift, load_cur, load_nxt;
  logic cur_valid_shifted, nxt_valid_shifted;

  // Cursor: position of the next TLP start in the window, or with sync the
  // flit whose first_start gives it
  logic [POS_W-1:0] pos_d, pos_q;
  logic sync_d, sync_q;

  // TLP whose further beats are still to come
  logic open_d, open_q;
  unpack_lane_e open_lane_d, open_lane_q;
  logic [POS_W-1:0] open_line_d, open_line_q;
  logic [POS_W-1:0] open_last_d, open_last_q;
  logic [BEATS_W-1:0] open_beats_d, open_beats_q;
  logic [TICKET_W-1:0] open_ticket_d, open_ticket_q;

  logic [NUM_VCS-1:0][TICKET_W-1:0] posted_count_d, posted_count_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] forwarded_d, forwarded_q;
  logic [PairCountW-1:0] pair_count;
  logic req_room;
  slot_plan_t [1:0] plan_d, plan_q;

  function automatic unpack_lane_e lane_of(unpack_dest_e dest);
    unique case (dest)
      DEST_CPL: return LANE_CPL;
      DEST_ATS: return LANE_ATS;
      DEST_MSG: return LANE_MSG;
      DEST_REQ_DATA, DEST_REQ: return LANE_REQ0;
      default: return LANE_NONE;
    endcase
  endfunction

  function automatic logic is_req(unpack_lane_e lane);
    return (lane == LANE_REQ0) || (lane == LANE_REQ1);
  endfunction

  // One pair entry per cycle covers both request lanes
  logic plan_has_req;
  assign plan_has_req = (plan_q[0].valid && plan_q[0].lane inside {LANE_REQ0, LANE_REQ1}) ||
      (plan_q[1].valid && plan_q[1].lane inside {LANE_REQ0, LANE_REQ1});
  assign req_room = (int'(pair_count) + int'(plan_has_req)) < int'(PairDepth);

  // Slot 0 carries the next beat of the open TLP. Free slots then take new
  // TLPs from the cursor in link order, stopping at the first that cannot go,
  // and while a TLP stays open only TLPs of one beat may start.
  always_comb begin
    logic [POS_W-1:0] avail_end, need, base, hp, local_pos;
    logic [5:0] first_start;
    logic in_nxt, stop, dropped, hdr_ok, lane_ok;
    logic [7:0] lanes_used;
    flit_meta_t flit;
    tlp_meta_t meta;
    unpack_lane_e lane;

    plan_d = '0;
    pos_d = pos_q;
    sync_d = sync_q;
    open_d = open_q;
    open_lane_d = open_lane_q;
    open_line_d = open_line_q;
    open_last_d = open_last_q;
    open_beats_d = open_beats_q;
    open_ticket_d = open_ticket_q;
    posted_count_d = posted_count_q;
    avail_end = nxt_valid_q ? WindowEnd : FlitEnd;
    stop = !cur_valid_q;
    dropped = 1'b0;
    lanes_used = '0;
    need = '0;
    base = '0;
    hp = '0;
    local_pos = '0;
    first_start = '0;
    in_nxt = 1'b0;
    hdr_ok = 1'b0;
    lane_ok = 1'b0;
    flit = cur_meta_q;
    meta = '0;
    lane = LANE_NONE;
    shift = 1'b0;

    // Slot 0: the next beat of the open TLP
    if (!stop && open_q) begin
      need = ((open_line_q + POS_W'(LINE_DW - 1)) < open_last_q) ?
          open_line_q + POS_W'(LINE_DW - 1) : open_last_q;
      if (need < avail_end && (!is_req(open_lane_q) || req_room)) begin
        plan_d[0].valid = 1'b1;
        plan_d[0].lane = open_lane_q;
        plan_d[0].data_valid = 1'b1;
        plan_d[0].line_offset = LineOffsetW'(open_line_q + POS_W'(LINE_DW));
        plan_d[0].lane_lo = '0;
        plan_d[0].lane_hi = LaneIdxW'(need - open_line_q);
        plan_d[0].ticket = open_ticket_q;
        plan_d[0].eop = (open_beats_q == BEATS_W'(1));
        lanes_used[open_lane_q] = 1'b1;
        open_line_d = open_line_q + POS_W'(LINE_DW);
        open_beats_d = open_beats_q - 1'b1;
        open_d = !plan_d[0].eop;
      end else begin
        // Later TLPs need data that comes after this one
        stop = 1'b1;
      end
    end

    // New TLP starts
    for (int s = 0; s < 2; s++) begin
      if (!stop && !plan_d[s].valid) begin
        in_nxt = (pos_d >= FlitEnd);
        base = in_nxt ? FlitEnd : '0;
        flit = in_nxt ? nxt_meta_q : cur_meta_q;
        first_start = flit.first_start;
        if (pos_d >= WindowEnd || (in_nxt && !nxt_valid_q)) begin
          stop = 1'b1;
        end else if (sync_d && first_start >= 6'(FlitDw)) begin
          // No TLP starts in this flit
          pos_d = base + FlitEnd;
          stop  = 1'b1;
        end else begin
          hp = sync_d ? base + POS_W'(first_start) : pos_d;
          local_pos = hp - base;
          hdr_ok = (local_pos < POS_W'(FullDecodeDw)) || (!in_nxt && nxt_valid_q);
          meta = (local_pos < POS_W'(FullDecodeDw)) ? flit.meta[local_pos[5:0]] :
              nxt_prev_meta_q[2'(local_pos[5:0]-6'(FullDecodeDw))];
          need = hp + POS_W'(meta.first_last);
          lane = lane_of(meta.dest);
          if (lane == LANE_REQ0 && lanes_used[LANE_REQ0]) begin
            lane = (meta.dest == DEST_REQ) ? LANE_REQ1 : LANE_NONE;
          end
          lane_ok = (lane != LANE_NONE) && !lanes_used[lane] && (!is_req(lane) || req_room);

          if (flit.nop[local_pos[5:0]]) begin
            // NOP filler runs to the end of the flit
            pos_d  = base + FlitEnd;
            sync_d = 1'b1;
            stop   = 1'b1;
          end else if (!hdr_ok) begin
            stop = 1'b1;
          end else if (meta.dest == DEST_DROP) begin
            if (dropped) begin
              stop = 1'b1;
            end else begin
              plan_d[s].valid = 1'b1;
              plan_d[s].drop = 1'b1;
              plan_d[s].hdr_pos = HdrPosW'(hp);
              dropped = 1'b1;
            end
          end else if (lane_ok && need < avail_end && !(open_d && meta.beats != BEATS_W'(1))) begin
            plan_d[s].valid = 1'b1;
            plan_d[s].lane = lane;
            plan_d[s].sop = 1'b1;
            plan_d[s].hdr_pos = HdrPosW'(hp);
            plan_d[s].data_valid = meta.has_data;
            plan_d[s].line_offset = LineOffsetW'(hp + POS_W'(TLP_HDR_DW + LINE_DW) -
                                                 POS_W'(meta.start_dw));
            plan_d[s].lane_lo = meta.start_dw;
            plan_d[s].lane_hi = meta.start_dw + 5'(meta.first_last - 6'(TLP_HDR_DW));
            plan_d[s].ticket = posted_count_d[meta.vc];
            plan_d[s].eop = (meta.beats == BEATS_W'(1));
            lanes_used[lane] = 1'b1;
            if (meta.posted && is_req(lane)) begin
              posted_count_d[meta.vc] = posted_count_d[meta.vc] + 1'b1;
            end
            if (!plan_d[s].eop) begin
              open_d = 1'b1;
              open_lane_d = lane;
              open_line_d = hp + POS_W'(TLP_HDR_DW + LINE_DW) - POS_W'(meta.start_dw);
              open_last_d = base + flit.next[local_pos[5:0]] - 1'b1;
              open_beats_d = meta.beats - 1'b1;
              open_ticket_d = plan_d[s].ticket;
            end
          end else begin
            stop = 1'b1;
          end

          // The cursor moves past a TLP that was placed or dropped
          if (plan_d[s].valid) begin
            pos_d  = flit.skip[local_pos[5:0]] ? base + FlitEnd : base + flit.next[local_pos[5:0]];
            sync_d = flit.skip[local_pos[5:0]] || (flit.next[local_pos[5:0]] >= FlitEnd);
          end
        end
      end
    end

    // Drop the current flit once both the cursor and the open TLP have left it
    shift = cur_valid_q && (pos_d >= FlitEnd) && (!open_d || open_line_d >= FlitEnd);
    if (shift) begin
      pos_d = pos_d - FlitEnd;
      if (open_d) begin
        open_line_d = open_line_d - FlitEnd;
        open_last_d = open_last_d - FlitEnd;
      end
    end
  end

  // Window fill
  assign cur_valid_shifted = shift ? nxt_valid_q : cur_valid_q;
  assign nxt_valid_shifted = shift ? 1'b0 : nxt_valid_q;
  assign load_cur = dec_valid && !cur_valid_shifted;
  assign load_nxt = dec_valid && cur_valid_shifted && !nxt_valid_shifted;
  assign dec_take = load_cur || load_nxt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q    <= 1'b0;
      nxt_valid_q    <= 1'b0;
      pos_q          <= '0;
      sync_q         <= 1'b1;
      open_q         <= 1'b0;
      open_lane_q    <= LANE_NONE;
      open_line_q    <= '0;
      open_last_q    <= '0;
      open_beats_q   <= '0;
      open_ticket_q  <= '0;
      posted_count_q <= '0;
      plan_q         <= '0;
    end else if (link_down_i) begin
      // Posted TLPs planned but never taken are flushed, so tickets restart
      // from the count that actually reached the receive buffer
      cur_valid_q    <= 1'b0;
      nxt_valid_q    <= 1'b0;
      pos_q          <= '0;
      sync_q         <= 1'b1;
      open_q         <= 1'b0;
      plan_q         <= '0;
      posted_count_q <= forwarded_d;
    end else begin
      cur_valid_q    <= load_cur || cur_valid_shifted;
      nxt_valid_q    <= load_nxt || nxt_valid_shifted;
      pos_q          <= pos_d;
      sync_q         <= sync_d;
      open_q         <= open_d;
      open_lane_q    <= open_lane_d;
      open_line_q    <= open_line_d;
      open_last_q    <= open_last_d;
      open_beats_q   <= open_beats_d;
      open_ticket_q  <= open_ticket_d;
      posted_count_q <= posted_count_d;
      plan_q         <= plan_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      cur_meta_q <= nxt_meta_q;
    end
    if (load_cur) begin
      cur_meta_q <= dec_meta;
    end
    if (load_nxt) begin
      nxt_meta_q      <= dec_meta;
      nxt_prev_meta_q <= dec_prev_meta;
    end
  end

  // ---------------------------------------------------------------------
  // Data window, one cycle behind the decode window

  logic shift_q, load_cur_q, load_nxt_q;
  flit_dws_t load_dws_q, cur_dws_q, nxt_dws_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q    <= 1'b0;
      load_cur_q <= 1'b0;
      load_nxt_q <= 1'b0;
    end else begin
      shift_q    <= shift && !link_down_i;
      load_cur_q <= load_cur && !link_down_i;
      load_nxt_q <= load_nxt && !link_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_take) begin
      load_dws_q <= dec_dws;
    end
    if (shift_q) begin
      cur_dws_q <= nxt_dws_q;
    end
    if (load_cur_q) begin
      cur_dws_q <= load_dws_q;
    end
    if (load_nxt_q) begin
      nxt_dws_q <= load_dws_q;
    end
  end

  // ---------------------------------------------------------------------
  // Extract stage

  logic [(WindowDw+2*LINE_DW)*32-1:0] padded_window;
  logic [WindowDw*32-1:0] window_flat;
  tlp_hdr_t open_hdr_q;
  tlp_hdr_t [1:0] slot_hdr;
  logic [1:0][LINE_W-1:0] slot_line;
  rx_beat_t [1:0] slot_beat;

  assign window_flat   = {nxt_dws_q, cur_dws_q};
  assign padded_window = {{(LINE_DW * 32) {1'b0}}, window_flat, {(LINE_DW * 32) {1'b0}}};

  for (genvar s = 0; s < 2; s++) begin : gen_slot
    logic [LINE_W-1:0] shifted;

    assign slot_hdr[s] = plan_q[s].sop || plan_q[s].drop ?
        tlp_hdr_t'(window_flat[32*plan_q[s].hdr_pos+:TLP_HDR_W]) : open_hdr_q;
    assign shifted = padded_window[32*plan_q[s].line_offset+:LINE_W];

    always_comb begin
      for (int l = 0; l < int'(LINE_DW); l++) begin
        if (plan_q[s].data_valid && l >= int'(plan_q[s].lane_lo) && l <= int'(plan_q[s].lane_hi)) begin
          slot_line[s][32*l+:32] = shifted[32*l+:32];
        end else begin
          slot_line[s][32*l+:32] = '0;
        end
      end
    end

    assign slot_beat[s].hdr = slot_hdr[s];
    assign slot_beat[s].data = slot_line[s];
    assign slot_beat[s].data_valid = plan_q[s].data_valid;
    assign slot_beat[s].sop = plan_q[s].sop;
    assign slot_beat[s].eop = plan_q[s].eop;
  end

  // Header of the TLP whose further beats come later
  always_ff @(posedge clk_i) begin
    if (plan_q[1].valid && plan_q[1].sop && !plan_q[1].eop) begin
      open_hdr_q <= slot_hdr[1];
    end else if (plan_q[0].valid && plan_q[0].sop && !plan_q[0].eop) begin
      open_hdr_q <= slot_hdr[0];
    end
  end

  // Request pair queue
  req_pair_t pair_in, pair_out;
  logic pair_push, pair_valid, pair_pop, pair_ready;
  logic l0_done_q, l1_done_q, req0_take, req1_take;

  always_comb begin
    pair_in = '0;
    for (int s = 0; s < 2; s++) begin
      if (plan_q[s].valid && plan_q[s].lane == LANE_REQ0) begin
        pair_in.l0_valid = 1'b1;
        pair_in.l0 = slot_beat[s];
      end
      if (plan_q[s].valid && plan_q[s].lane == LANE_REQ1) begin
        pair_in.l1_valid = 1'b1;
        pair_in.l1_hdr   = slot_hdr[s];
      end
    end
  end

  assign pair_push = (pair_in.l0_valid || pair_in.l1_valid) && !link_down_i;

  fdl_fifo #(
      .WIDTH($bits(req_pair_t)),
      .DEPTH(PairDepth)
  ) u_pair_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_down_i),
      .in_valid_i (pair_push),
      .in_ready_o (pair_ready),
      .in_data_i  (pair_in),
      .out_valid_o(pair_valid),
      .out_ready_i(pair_pop),
      .out_data_o (pair_out),
      .count_o    (pair_count)
  );

  assign req0_valid_o = pair_valid && pair_out.l0_valid && !l0_done_q;
  assign req1_valid_o = pair_valid && pair_out.l1_valid && !l1_done_q;
  assign req0_o = pair_out.l0;
  always_comb begin
    req1_o = '0;
    req1_o.hdr = pair_out.l1_hdr;
    req1_o.sop = 1'b1;
    req1_o.eop = 1'b1;
  end
  assign req0_take = req0_valid_o && req0_ready_i;
  assign req1_take = req1_valid_o && req1_ready_i;
  assign pair_pop = pair_valid && (!pair_out.l0_valid || l0_done_q || req0_take) &&
      (!pair_out.l1_valid || l1_done_q || req1_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l0_done_q <= 1'b0;
      l1_done_q <= 1'b0;
    end else if (pair_pop || link_down_i) begin
      l0_done_q <= 1'b0;
      l1_done_q <= 1'b0;
    end else begin
      l0_done_q <= l0_done_q || req0_take;
      l1_done_q <= l1_done_q || req1_take;
    end
  end

  // Posted TLPs whose first beat the receive buffer has taken
  logic req0_posted, req1_posted;
  logic req0_open_q, req0_open_now;
  tlp_hdr_t req0_open_hdr_q, req0_open_hdr;

  assign req0_posted = req0_take && req0_o.sop && (tlp_class(req0_o.hdr.tlp_type) == CLASS_P);
  assign req1_posted = req1_take && (tlp_class(req1_o.hdr.tlp_type) == CLASS_P);

  always_comb begin
    forwarded_d = forwarded_q;
    for (int vc = 0; vc < int'(NUM_VCS); vc++) begin
      forwarded_d[vc] = forwarded_q[vc] +
          TICKET_W'(req0_posted && (req0_o.hdr.vc == vc[0])) +
          TICKET_W'(req1_posted && (req1_o.hdr.vc == vc[0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
      req0_open_q <= 1'b0;
    end else begin
      forwarded_q <= forwarded_d;
      if (link_down_i) begin
        req0_open_q <= 1'b0;
      end else if (req0_take) begin
        req0_open_q <= !req0_o.eop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req0_take && req0_o.sop) begin
      req0_open_hdr_q <= req0_o.hdr;
    end
  end

  // Lane 0 holds a started TLP, counting a beat taken in this very cycle
  assign req0_open_now = req0_take ? !req0_o.eop : req0_open_q;
  assign req0_open_hdr = (req0_take && req0_o.sop) ? req0_o.hdr : req0_open_hdr_q;

  // Completion registers
  logic cpl_valid_q, ats_valid_q, msg_valid_q;
  rx_cpl_beat_t cpl_q;
  rx_beat_t ats_q, msg_q;
  logic [1:0] slot_is_cpl, slot_is_ats, slot_is_msg;
  logic cpl_slot, ats_slot, msg_slot;

  for (genvar s = 0; s < 2; s++) begin : gen_cpl_sel
    assign slot_is_cpl[s] = plan_q[s].valid && plan_q[s].lane == LANE_CPL;
    assign slot_is_ats[s] = plan_q[s].valid && plan_q[s].lane == LANE_ATS;
    assign slot_is_msg[s] = plan_q[s].valid && plan_q[s].lane == LANE_MSG;
  end

  assign cpl_slot = slot_is_cpl[1];
  assign ats_slot = slot_is_ats[1];
  assign msg_slot = slot_is_msg[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      ats_valid_q <= 1'b0;
      msg_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= (|slot_is_cpl) && !link_down_i;
      ats_valid_q <= (|slot_is_ats) && !link_down_i;
      msg_valid_q <= (|slot_is_msg) && !link_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|slot_is_cpl) begin
      cpl_q.beat     <= slot_beat[cpl_slot];
      cpl_q.p_ticket <= plan_q[cpl_slot].ticket;
    end
    if (|slot_is_ats) begin
      ats_q <= slot_beat[ats_slot];
    end
    if (|slot_is_msg) begin
      msg_q <= slot_beat[msg_slot];
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;
  assign ats_cpl_valid_o = ats_valid_q;
  assign ats_cpl_o = ats_q;
  assign msg_cpl_valid_o = msg_valid_q;
  assign msg_cpl_o = msg_q;

  // ---------------------------------------------------------------------
  // Errors and statistics

  logic e_open_q, drop_slot, cut_off;
  err_event_t err_d, err_q;
  credit_free_t credit_free_d, credit_free_q;
  logic [1:0] slot_forwarded;
  logic [TlpCountW-1:0] tlp_backlog_d, tlp_backlog_q;
  stat_vec_t stat_d, stat_q;

  // A TLP whose first beat has left and whose last has not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_open_q <= 1'b0;
    end else if (link_down_i) begin
      e_open_q <= 1'b0;
    end else if (plan_q[1].valid && !plan_q[1].drop) begin
      e_open_q <= !plan_q[1].eop;
    end else if (plan_q[0].valid && !plan_q[0].drop) begin
      e_open_q <= !plan_q[0].eop;
    end
  end

  // A TLP cut off by link down: the oldest one whose first beat has left and
  // whose last has not, one event per link down
  logic plan_open, plan_open_slot;
  assign plan_open_slot = plan_q[1].valid && plan_q[1].sop && !plan_q[1].eop;
  assign plan_open = plan_open_slot || (plan_q[0].valid && plan_q[0].sop && !plan_q[0].eop);
  assign drop_slot = plan_q[1].drop;
  assign cut_off = link_down_i && (req0_open_now || e_open_q || plan_open);

  always_comb begin
    tlp_hdr_t hdr;
    err_d = '0;
    if (!cut_off) begin
      hdr = slot_hdr[drop_slot];
    end else if (req0_open_now) begin
      hdr = req0_open_hdr;
    end else if (e_open_q) begin
      hdr = open_hdr_q;
    end else begin
      hdr = slot_hdr[plan_open_slot];
    end
    if (cut_off || (!link_down_i && (plan_q[0].drop || plan_q[1].drop))) begin
      err_d.valid = 1'b1;
      err_d.func_known = 1'b1;
      err_d.func = req_function(hdr.req_id);
      err_d.code = cut_off ? ERR_LINK_DOWN : ERR_MALFORMED;
      err_d.uncorrectable = 1'b0;
      err_d.hdr = hdr;
    end
  end

  // The peer paid credits for a dropped posted or non-posted TLP, so they go
  // back as if the receive buffer had freed it
  always_comb begin
    tlp_class_e drop_class;
    drop_class = tlp_class(err_d.hdr.tlp_type);
    credit_free_d = '0;
    if (err_d.valid && err_d.code == ERR_MALFORMED &&
        (drop_class == CLASS_P || drop_class == CLASS_NP)) begin
      credit_free_d.valid = 1'b1;
      credit_free_d.is_np = (drop_class == CLASS_NP);
      credit_free_d.vc = err_d.hdr.vc;
      credit_free_d.shared = err_d.hdr.sh;
      credit_free_d.lines = tlp_num_lines(err_d.hdr);
    end
  end

  for (genvar s = 0; s < 2; s++) begin : gen_forwarded
    assign slot_forwarded[s] = plan_q[s].valid && plan_q[s].sop && !link_down_i;
  end

  always_comb begin
    int unsigned total;
    total = int'(tlp_backlog_q) + $countones(slot_forwarded) - int'(tlp_backlog_q != '0);
    tlp_backlog_d = (total > int'({TlpCountW{1'b1}})) ? '1 : TlpCountW'(total);
    stat_d = '0;
    stat_d[STAT_TLP_RX] = (tlp_backlog_q != '0);
    stat_d[STAT_MALFORMED] = err_d.valid && (err_d.code == ERR_MALFORMED);
    stat_d[STAT_DROP_LINKDOWN] = cut_off;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q         <= '0;
      credit_free_q <= '0;
      stat_q        <= '0;
      tlp_backlog_q <= '0;
    end else begin
      err_q         <= err_d;
      credit_free_q <= credit_free_d;
      stat_q        <= stat_d;
      tlp_backlog_q <= tlp_backlog_d;
    end
  end

  assign err_o = err_q;
  assign credit_free_o = credit_free_q;
  assign stat_o = stat_q;

  // ---------------------------------------------------------------------
  // Assertions

  `FDL_ASSERT(Req0HeldWhileStalled,
              req0_valid_o && !req0_ready_i && !link_down_i |=> req0_valid_o && $stable(req0_o))
  `FDL_ASSERT(Req1HeldWhileStalled,
              req1_valid_o && !req1_ready_i && !link_down_i |=> req1_valid_o && $stable(req1_o))
  `FDL_ASSERT(Req1NotBeforeReq0, req1_take && req0_valid_o && req0_o.sop |-> req0_take)
  `FDL_ASSERT(PairQueueNeverOverflows, pair_push |-> pair_ready)
  `FDL_ASSERT(
      SlotLanesDiffer,
      plan_q[0].valid && plan_q[1].valid && !plan_q[0].drop |-> plan_q[0].lane != plan_q[1].lane)
  `FDL_ASSERT(OneDropPerCycle, !(plan_q[0].drop && plan_q[1].drop))
  `FDL_ASSERT(SecondSlotStartsTlp,
              plan_q[1].valid |-> (plan_q[1].sop || plan_q[1].drop) && plan_q[0].valid)
  `FDL_ASSERT(Lane1NoData, plan_q[1].valid && plan_q[1].lane == LANE_REQ1 |-> !plan_q[1].data_valid)
  `FDL_ASSERT(OpenLineAhead, open_q |-> open_line_q <= open_last_q)
  `FDL_ASSERT(CursorBehindOpenTlp, open_q && cur_valid_q |-> pos_q > open_last_q)
  `FDL_ASSERT(OpenHasBeats, open_q |-> open_beats_q != '0)
  `FDL_ASSERT(DataWindowLoaded, plan_q[0].valid |-> !$isunknown(cur_dws_q[0]))
  `FDL_ASSERT_KNOWN(PlanKnown, plan_q[0].valid)
  `FDL_ASSERT_KNOWN(Req0ValidKnown, req0_valid_o)
  `FDL_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `FDL_COVER(TwoStartsInCycle, plan_q[0].valid && plan_q[1].valid && plan_q[0].sop && plan_q[1].sop)
  `FDL_COVER(
      StraddledHeader,
      plan_d[0].valid && plan_d[0].sop && plan_d[0].hdr_pos > HdrPosW'(FullDecodeDw - 1) && plan_d[0].hdr_pos < HdrPosW'(FlitDw))
  `FDL_COVER(StartWhileOpen, plan_q[0].valid && !plan_q[0].sop && plan_q[1].valid && plan_q[1].sop)
  `FDL_COVER(StartInNextFlit,
             plan_d[1].valid && plan_d[1].sop && plan_d[1].hdr_pos >= HdrPosW'(FlitDw))
  `FDL_COVER(BothRequestLanes, req0_take && req1_take)

endmodule
