// TLP unpacker
//
// Flits are decoded at every DW position and their TLP starts listed in link
// order before they enter a window of two flits. Two beat engines then move
// one line a cycle each: an engine with an open multi-line TLP sends its next
// line, and a free engine takes the next TLP from the list, so two TLPs can
// be open at once and two new ones can start in one cycle. An extract stage,
// one cycle behind, cuts headers and address-aligned lines out of the data
// window. Request beats leave in lane pairs through a small queue,
// completions go straight to registers, and malformed TLPs are dropped and
// logged. A completion without data to a DMA tag takes a second completion
// lane when the first is busy, so two completions can start in one cycle.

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
    output logic         cpl_bare_valid_o,
    output tlp_hdr_t     cpl_bare_o,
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
  localparam int unsigned NumEngines = 2;
  localparam int unsigned WinPosW = 8;
  localparam int unsigned HdrPosW = 7;
  localparam int unsigned LaneIdxW = DW_IDX_W;
  localparam int unsigned PairDepth = 3;
  localparam int unsigned PairCountW = $clog2(PairDepth + 1);
  localparam int unsigned TlpCountW = 4;
  localparam logic [WinPosW-1:0] FlitEnd = WinPosW'(FlitDw);
  localparam logic [WinPosW-1:0] WindowEnd = WinPosW'(WindowDw);

  typedef logic [WinPosW-1:0] win_pos_t;

  typedef struct packed {
    logic                valid;
    unpack_lane_e        lane;
    logic                sop;
    logic                eop;
    logic                data_valid;
    logic                drop;
    logic [HdrPosW-1:0]  hdr_pos;
    win_pos_t            line_offset;
    logic [LaneIdxW-1:0] lane_lo;
    logic [LaneIdxW-1:0] lane_hi;
    logic [TICKET_W-1:0] ticket;
  } slot_plan_t;

  // A TLP start offered to the engines, resolved against the window
  typedef struct packed {
    logic               avail;
    logic               from_nxt;
    logic               data_ok;
    logic               drop;
    logic               is_req;
    unpack_lane_e       port;
    logic [HdrPosW-1:0] hdr_pos;
    win_pos_t           line1;
    win_pos_t           last;
    tlp_meta_t          meta;
  } offer_t;

  typedef struct packed {
    logic                open;
    unpack_lane_e        lane;
    win_pos_t            line;
    win_pos_t            need;
    win_pos_t            last;
    logic [BEATS_W-1:0]  beats;
    logic [TICKET_W-1:0] ticket;
  } engine_t;

  typedef struct packed {
    logic     l0_valid;
    rx_beat_t l0;
    logic     l1_valid;
    rx_beat_t l1;
  } req_pair_t;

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

  function automatic win_pos_t min_pos(win_pos_t a, win_pos_t b);
    return (a < b) ? a : b;
  endfunction

  // Drop the first one or two starts of a list
  function automatic start_list_t pop_starts(start_list_t list, logic [1:0] count);
    start_list_t result;
    result = list;
    for (int i = 0; i < int'(MAX_STARTS); i++) begin
      if (count == 2'd1) begin
        result[i] = (i + 1 < int'(MAX_STARTS)) ? list[i+1] : '0;
      end else if (count == 2'd2) begin
        result[i] = (i + 2 < int'(MAX_STARTS)) ? list[i+2] : '0;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------
  // Decode and start finder

  logic dec_valid, dec_take, find_ready;
  flit_meta_t dec_meta;
  straddle_meta_t dec_prev_meta;
  flit_dws_t dec_dws;
  logic list_valid, list_pop;
  flit_starts_t list_in;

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

  assign dec_take = dec_valid && find_ready;

  fdl_tlp_start_find u_start_find (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_down_i(link_down_i),
      .in_valid_i (dec_valid),
      .in_ready_o (find_ready),
      .meta_i     (dec_meta),
      .prev_meta_i(dec_prev_meta),
      .dws_i      (dec_dws),
      .out_valid_o(list_valid),
      .out_ready_i(list_pop),
      .out_o      (list_in)
  );

  // ---------------------------------------------------------------------
  // Start window and engines

  logic cur_valid_q, nxt_valid_q;
  logic [START_COUNT_W-1:0] cur_count_q, nxt_count_q;
  logic [START_COUNT_W-1:0] cur_count_d, nxt_count_d;
  logic [2:0] cur_more_d, cur_more_q;
  logic [1:0] nxt_more_d, nxt_more_q;
  start_list_t cur_starts_q, nxt_starts_q;
  straddle_meta_t nxt_prev_meta_q;
  engine_t [NumEngines-1:0] engine_d, engine_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] posted_count_d, posted_count_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] forwarded_d, forwarded_q;
  slot_plan_t [NumEngines-1:0] plan_d, plan_q;
  logic [PairCountW-1:0] pair_count;
  logic req_room, plan_has_req;
  logic shift, load_cur, load_nxt;
  logic cur_valid_shifted, nxt_valid_shifted;
  logic [1:0] cur_pops, nxt_pops;
  offer_t [1:0] offer;
  logic [1:0] offer_go;
  unpack_lane_e [1:0] offer_lane;
  logic [NumEngines-1:0] engine_go;
  win_pos_t avail_end;

  // One pair entry per cycle covers both request lanes
  logic [NumEngines-1:0] plan_req;

  for (genvar s = 0; s < NumEngines; s++) begin : gen_plan_req
    assign plan_req[s] = plan_q[s].valid && is_req(plan_q[s].lane);
  end

  assign plan_has_req = |plan_req;
  assign req_room = (int'(pair_count) + int'(plan_has_req)) < int'(PairDepth);
  assign avail_end = nxt_valid_q ? WindowEnd : FlitEnd;

  // The next two starts in link order, from the current flit and then the
  // next one. A header that straddles into the next flit waits until its
  // decode has been taken from that flit. The choice reads registered flags
  // of the start counts (bit k set for more than k starts), because a decode
  // of the counts here would sit on the loop through the pops.
  always_comb begin
    tlp_start_t start;
    logic from_nxt, exists;
    logic nxt_index;
    for (int c = 0; c < 2; c++) begin
      nxt_index = (c == 1) && !cur_more_q[0];
      if (cur_more_q[c]) begin
        start = cur_starts_q[c];
        from_nxt = 1'b0;
        exists = cur_valid_q;
      end else begin
        start = nxt_starts_q[nxt_index];
        from_nxt = 1'b1;
        exists = cur_valid_q && nxt_valid_q && nxt_more_q[nxt_index];
      end

      offer[c].meta = start.meta;
      offer[c].avail = exists && !start.straddle;
      offer[c].from_nxt = from_nxt;
      offer[c].data_ok = (start.need < 7'(FlitDw)) || (!from_nxt && nxt_valid_q);
      offer[c].drop = (start.meta.dest == DEST_DROP);
      offer[c].port = lane_of(start.meta.dest);
      offer[c].is_req = (offer[c].port == LANE_REQ0);
      offer[c].hdr_pos = from_nxt ? HdrPosW'(start.hdr_pos) + HdrPosW'(FlitDw) :
          HdrPosW'(start.hdr_pos);
      offer[c].line1 = win_pos_t'(offer[c].hdr_pos) + win_pos_t'(TLP_HDR_DW + LINE_DW) -
          win_pos_t'(start.meta.start_dw);
      offer[c].last = from_nxt ? start.last + FlitEnd : start.last;
    end
  end

  // The straddling header at the end of the current flit takes its decode
  // from the next flit a cycle before it can be offered, to keep that
  // multiplexer off the offer path
  start_list_t cur_patched;

  always_comb begin
    cur_patched = cur_starts_q;
    for (int i = 0; i < int'(MAX_STARTS); i++) begin
      if (cur_starts_q[i].straddle && nxt_valid_q) begin
        cur_patched[i].meta = nxt_prev_meta_q[2'(cur_starts_q[i].hdr_pos-6'(FULL_DECODE_DW))];
        cur_patched[i].need = 7'(cur_starts_q[i].hdr_pos) + 7'(cur_patched[i].meta.first_last);
        cur_patched[i].straddle = 1'b0;
      end
    end
  end

  // Engines with an open TLP send their next line once its data is in the
  // window, which can be empty while the TLP runs on into a flit that has not
  // arrived. A free engine takes the next start, engine 0 first, and a second
  // start goes only if the first went. A TLP keeps its lane until its last
  // beat, so a lane never interleaves two TLPs, and when both request lanes
  // start TLPs in one cycle lane 0 has the earlier one.
  always_comb begin
    logic [LANE_CPL_BARE:0] held;
    logic [1:0] target_free;
    logic any_free, both_free;
    logic [TICKET_W-1:0] ticket;
    logic [1:0] offer_ok;
    logic [1:0] offer_engine;

    held   = '0;
    ticket = '0;
    for (int e = 0; e < int'(NumEngines); e++) begin
      if (engine_q[e].open) begin
        held[engine_q[e].lane] = 1'b1;
      end
      engine_go[e] = engine_q[e].open && cur_valid_q && (engine_q[e].need < avail_end) &&
          (!is_req(engine_q[e].lane) || req_room);
    end
    any_free = !engine_q[0].open || !engine_q[1].open;
    both_free = !engine_q[0].open && !engine_q[1].open;
    target_free = {both_free, any_free};
    offer_engine[0] = engine_q[0].open;
    offer_engine[1] = 1'b1;

    for (int c = 0; c < 2; c++) begin
      offer_lane[c] = LANE_NONE;
      if (offer[c].drop) begin
        offer_ok[c] = offer[c].avail && (c == 0 || !offer[0].drop);
      end else if (offer[c].is_req) begin
        if (!held[LANE_REQ0] && (c == 0 || offer_lane[0] != LANE_REQ0)) begin
          offer_lane[c] = LANE_REQ0;
        end else if (!held[LANE_REQ1] && (c == 0 || offer_lane[0] != LANE_REQ1)) begin
          offer_lane[c] = LANE_REQ1;
        end
        offer_ok[c] = offer[c].avail && offer[c].data_ok && req_room &&
            (offer_lane[c] != LANE_NONE);
      end else begin
        offer_lane[c] = offer[c].port;
        if (offer[c].port == LANE_CPL && !offer[c].meta.has_data &&
            (held[LANE_CPL] || (c == 1 && offer_lane[0] == LANE_CPL))) begin
          offer_lane[c] = LANE_CPL_BARE;
        end
        offer_ok[c] = offer[c].avail && offer[c].data_ok && !held[offer_lane[c]] &&
            (c == 0 || offer_lane[0] != offer_lane[c]);
      end
    end
    offer_go[0] = offer_ok[0] && target_free[0];
    offer_go[1] = offer_ok[1] && target_free[1] && offer_go[0];

    cur_pops = 2'(offer_go[0] && !offer[0].from_nxt) + 2'(offer_go[1] && !offer[1].from_nxt);
    nxt_pops = 2'(offer_go[0] && offer[0].from_nxt) + 2'(offer_go[1] && offer[1].from_nxt);

    // Plans and engine updates
    plan_d = '0;
    engine_d = engine_q;
    posted_count_d = posted_count_q;
    for (int e = 0; e < int'(NumEngines); e++) begin
      if (engine_go[e]) begin
        plan_d[e].valid = 1'b1;
        plan_d[e].lane = engine_q[e].lane;
        plan_d[e].eop = (engine_q[e].beats == BEATS_W'(1));
        plan_d[e].data_valid = 1'b1;
        plan_d[e].line_offset = engine_q[e].line + win_pos_t'(LINE_DW);
        plan_d[e].lane_lo = '0;
        plan_d[e].lane_hi = LaneIdxW'(engine_q[e].need - engine_q[e].line);
        plan_d[e].ticket = engine_q[e].ticket;
        engine_d[e].open = !plan_d[e].eop;
        engine_d[e].line = engine_q[e].line + win_pos_t'(LINE_DW);
        engine_d[e].need =
            min_pos(engine_q[e].line + win_pos_t'(2 * LINE_DW - 1), engine_q[e].last);
        engine_d[e].beats = engine_q[e].beats - 1'b1;
      end
    end

    for (int c = 0; c < 2; c++) begin
      if (offer_go[c]) begin
        ticket = posted_count_d[offer[c].meta.vc];
        for (int e = 0; e < int'(NumEngines); e++) begin
          if (offer_engine[c] == e[0]) begin
            plan_d[e].valid = 1'b1;
            plan_d[e].lane = offer_lane[c];
            plan_d[e].sop = !offer[c].drop;
            plan_d[e].drop = offer[c].drop;
            plan_d[e].eop = (offer[c].meta.beats == BEATS_W'(1));
            plan_d[e].data_valid = offer[c].meta.has_data && !offer[c].drop;
            plan_d[e].hdr_pos = offer[c].hdr_pos;
            plan_d[e].line_offset = offer[c].line1;
            plan_d[e].lane_lo = offer[c].meta.start_dw;
            plan_d[e].lane_hi = offer[c].meta.start_dw +
                LaneIdxW'(offer[c].meta.first_last - 6'(TLP_HDR_DW));
            plan_d[e].ticket = ticket;
            if (!offer[c].drop && offer[c].meta.beats != BEATS_W'(1)) begin
              engine_d[e].open   = 1'b1;
              engine_d[e].lane   = offer_lane[c];
              engine_d[e].line   = offer[c].line1;
              engine_d[e].need   = min_pos(offer[c].line1 + win_pos_t'(LINE_DW - 1), offer[c].last);
              engine_d[e].last   = offer[c].last;
              engine_d[e].beats  = offer[c].meta.beats - 1'b1;
              engine_d[e].ticket = ticket;
            end
          end
        end
        if (!offer[c].drop && offer[c].is_req && offer[c].meta.posted) begin
          posted_count_d[offer[c].meta.vc] = posted_count_d[offer[c].meta.vc] + 1'b1;
        end
      end
    end

    // The current flit leaves once no start and no engine needs it. Every
    // start of the flit is popped when it has none, when its one start is
    // offer 0, or when its two starts are both offers.
    shift = cur_valid_q && (!cur_more_q[0] || (!cur_more_q[1] && offer_go[0]) ||
                            (!cur_more_q[2] && offer_go[1]));
    for (int e = 0; e < int'(NumEngines); e++) begin
      if (engine_d[e].open && engine_d[e].line < FlitEnd) begin
        shift = 1'b0;
      end
    end
    if (shift) begin
      for (int e = 0; e < int'(NumEngines); e++) begin
        engine_d[e].line = engine_d[e].line - FlitEnd;
        engine_d[e].need = engine_d[e].need - FlitEnd;
        engine_d[e].last = engine_d[e].last - FlitEnd;
      end
    end
  end

  // Window fill
  assign cur_valid_shifted = shift ? nxt_valid_q : cur_valid_q;
  assign nxt_valid_shifted = shift ? 1'b0 : nxt_valid_q;
  assign load_cur = list_valid && !cur_valid_shifted;
  assign load_nxt = list_valid && cur_valid_shifted && !nxt_valid_shifted;
  assign list_pop = load_cur || load_nxt;

  always_comb begin
    if (load_cur) begin
      cur_count_d = list_in.count;
    end else if (shift) begin
      cur_count_d = nxt_count_q - START_COUNT_W'(nxt_pops);
    end else begin
      cur_count_d = cur_count_q - START_COUNT_W'(cur_pops);
    end
    if (load_nxt) begin
      nxt_count_d = list_in.count;
    end else if (shift) begin
      nxt_count_d = nxt_count_q;
    end else begin
      nxt_count_d = nxt_count_q - START_COUNT_W'(nxt_pops);
    end
    for (int k = 0; k < 3; k++) begin
      cur_more_d[k] = cur_count_d > START_COUNT_W'(k);
    end
    for (int k = 0; k < 2; k++) begin
      nxt_more_d[k] = nxt_count_d > START_COUNT_W'(k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q    <= 1'b0;
      nxt_valid_q    <= 1'b0;
      cur_count_q    <= '0;
      nxt_count_q    <= '0;
      cur_more_q     <= '0;
      nxt_more_q     <= '0;
      engine_q       <= '0;
      posted_count_q <= '0;
      plan_q         <= '0;
    end else if (link_down_i) begin
      // Posted TLPs planned but never taken are flushed, so tickets restart
      // from the count that actually reached the receive buffer
      cur_valid_q    <= 1'b0;
      nxt_valid_q    <= 1'b0;
      cur_count_q    <= '0;
      nxt_count_q    <= '0;
      cur_more_q     <= '0;
      nxt_more_q     <= '0;
      engine_q       <= '0;
      plan_q         <= '0;
      posted_count_q <= forwarded_d;
    end else begin
      cur_valid_q <= load_cur || cur_valid_shifted;
      nxt_valid_q <= load_nxt || nxt_valid_shifted;
      cur_count_q <= cur_count_d;
      nxt_count_q <= nxt_count_d;
      cur_more_q  <= cur_more_d;
      nxt_more_q  <= nxt_more_d;
      engine_q       <= engine_d;
      posted_count_q <= posted_count_d;
      plan_q         <= plan_d;
    end
  end

  // An empty current flit takes the list whether or not it is loaded, because
  // its starts are read only while it is valid. That leaves the late shift
  // as the last choice.
  always_ff @(posedge clk_i) begin
    if (shift) begin
      cur_starts_q <= nxt_valid_q ? pop_starts(nxt_starts_q, nxt_pops) : list_in.starts;
    end else begin
      cur_starts_q <= cur_valid_q ? pop_starts(cur_patched, cur_pops) : list_in.starts;
    end
    if (load_nxt) begin
      nxt_starts_q    <= list_in.starts;
      nxt_prev_meta_q <= list_in.prev_meta;
    end else begin
      nxt_starts_q <= pop_starts(nxt_starts_q, nxt_pops);
    end
  end

  // ---------------------------------------------------------------------
  // Data window, one cycle behind the start window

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
    // Taken every cycle, so that the late list take does not enable it
    load_dws_q <= list_in.dws;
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
  tlp_hdr_t [NumEngines-1:0] open_hdr_q;
  tlp_hdr_t [NumEngines-1:0] slot_hdr;
  logic [NumEngines-1:0][LINE_W-1:0] slot_line;
  rx_beat_t [NumEngines-1:0] slot_beat;

  assign window_flat   = {nxt_dws_q, cur_dws_q};
  assign padded_window = {{(LINE_DW * 32) {1'b0}}, window_flat, {(LINE_DW * 32) {1'b0}}};

  for (genvar s = 0; s < NumEngines; s++) begin : gen_slot
    logic [LINE_W-1:0] shifted;

    assign slot_hdr[s] = plan_q[s].sop || plan_q[s].drop ?
        tlp_hdr_t'(window_flat[32*plan_q[s].hdr_pos+:TLP_HDR_W]) : open_hdr_q[s];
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

    // Header of the engine's open TLP
    always_ff @(posedge clk_i) begin
      if (plan_q[s].valid && plan_q[s].sop && !plan_q[s].eop) begin
        open_hdr_q[s] <= slot_hdr[s];
      end
    end
  end

  // Request pair queue
  req_pair_t pair_in, pair_out;
  logic pair_push, pair_valid, pair_pop, pair_ready;
  logic l0_done_q, l1_done_q, req0_take, req1_take;

  always_comb begin
    pair_in = '0;
    for (int s = 0; s < int'(NumEngines); s++) begin
      if (plan_q[s].valid && plan_q[s].lane == LANE_REQ0) begin
        pair_in.l0_valid = 1'b1;
        pair_in.l0 = slot_beat[s];
      end
      if (plan_q[s].valid && plan_q[s].lane == LANE_REQ1) begin
        pair_in.l1_valid = 1'b1;
        pair_in.l1 = slot_beat[s];
      end
    end
  end

  assign pair_push = (pair_in.l0_valid || pair_in.l1_valid) && !link_down_i;

  // One queue per lane, pushed and popped together, keeps each queue's
  // storage under the flop array limit
  logic [PairCountW-1:0] unused_l1_count;
  logic unused_l1_ready, unused_l1_valid;

  fdl_fifo #(
      .WIDTH(1 + $bits(rx_beat_t)),
      .DEPTH(PairDepth)
  ) u_lane0_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_down_i),
      .in_valid_i (pair_push),
      .in_ready_o (pair_ready),
      .in_data_i  ({pair_in.l0_valid, pair_in.l0}),
      .out_valid_o(pair_valid),
      .out_ready_i(pair_pop),
      .out_data_o ({pair_out.l0_valid, pair_out.l0}),
      .count_o    (pair_count)
  );

  fdl_fifo #(
      .WIDTH(1 + $bits(rx_beat_t)),
      .DEPTH(PairDepth)
  ) u_lane1_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_down_i),
      .in_valid_i (pair_push),
      .in_ready_o (unused_l1_ready),
      .in_data_i  ({pair_in.l1_valid, pair_in.l1}),
      .out_valid_o(unused_l1_valid),
      .out_ready_i(pair_pop),
      .out_data_o ({pair_out.l1_valid, pair_out.l1}),
      .count_o    (unused_l1_count)
  );

  // Nothing is offered while the link is down, because the queue is being
  // flushed and a TLP taken then would reach the receive buffer after its
  // session had ended
  assign req0_valid_o = pair_valid && pair_out.l0_valid && !l0_done_q && !link_down_i;
  assign req1_valid_o = pair_valid && pair_out.l1_valid && !l1_done_q && !link_down_i;
  assign req0_o = pair_out.l0;
  assign req1_o = pair_out.l1;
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

  assign req0_posted = req0_take && req0_o.sop && (tlp_class(req0_o.hdr.tlp_type) == CLASS_P);
  assign req1_posted = req1_take && req1_o.sop && (tlp_class(req1_o.hdr.tlp_type) == CLASS_P);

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
    end else begin
      forwarded_q <= forwarded_d;
    end
  end

  // Completion registers
  logic cpl_valid_q, ats_valid_q, msg_valid_q, bare_valid_q;
  rx_cpl_beat_t cpl_q;
  tlp_hdr_t bare_q;
  logic [NumEngines-1:0] slot_is_bare;
  logic bare_slot;
  rx_beat_t ats_q, msg_q;
  logic [NumEngines-1:0] slot_is_cpl, slot_is_ats, slot_is_msg;
  logic cpl_slot, ats_slot, msg_slot;

  for (genvar s = 0; s < NumEngines; s++) begin : gen_cpl_sel
    assign slot_is_cpl[s] = plan_q[s].valid && plan_q[s].lane == LANE_CPL;
    assign slot_is_ats[s] = plan_q[s].valid && plan_q[s].lane == LANE_ATS;
    assign slot_is_msg[s] = plan_q[s].valid && plan_q[s].lane == LANE_MSG;
    assign slot_is_bare[s] = plan_q[s].valid && plan_q[s].lane == LANE_CPL_BARE;
  end

  assign cpl_slot = slot_is_cpl[1];
  assign bare_slot = slot_is_bare[1];
  assign ats_slot = slot_is_ats[1];
  assign msg_slot = slot_is_msg[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      bare_valid_q <= 1'b0;
      ats_valid_q <= 1'b0;
      msg_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= (|slot_is_cpl) && !link_down_i;
      bare_valid_q <= (|slot_is_bare) && !link_down_i;
      ats_valid_q <= (|slot_is_ats) && !link_down_i;
      msg_valid_q <= (|slot_is_msg) && !link_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|slot_is_cpl) begin
      cpl_q.beat     <= slot_beat[cpl_slot];
      cpl_q.p_ticket <= plan_q[cpl_slot].ticket;
    end
    if (|slot_is_bare) begin
      bare_q <= slot_hdr[bare_slot];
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
  assign cpl_bare_valid_o = bare_valid_q;
  assign cpl_bare_o = bare_q;
  assign ats_cpl_valid_o = ats_valid_q;
  assign ats_cpl_o = ats_q;
  assign msg_cpl_valid_o = msg_valid_q;
  assign msg_cpl_o = msg_q;

  // ---------------------------------------------------------------------
  // Errors and statistics

  // TLPs whose first beat has left a port and whose last has not, counting a
  // beat that leaves in this very cycle
  localparam int unsigned NumPorts = 5;
  logic [NumPorts-1:0] port_beat, port_open_now;
  logic [NumPorts-1:0] port_open_q;
  rx_beat_t [NumPorts-1:0] port_out;
  tlp_hdr_t [NumPorts-1:0] port_hdr_q, port_hdr_now;

  assign port_beat = {msg_valid_q, ats_valid_q, cpl_valid_q, req1_take, req0_take};
  assign port_out  = {msg_q, ats_q, cpl_q.beat, req1_o, req0_o};

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_open
    assign port_open_now[p] = port_beat[p] ? !port_out[p].eop : port_open_q[p];
    assign port_hdr_now[p]  = port_beat[p] ? port_out[p].hdr : port_hdr_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_open_q[p] <= 1'b0;
      end else if (link_down_i) begin
        port_open_q[p] <= 1'b0;
      end else if (port_beat[p]) begin
        port_open_q[p] <= !port_out[p].eop;
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_beat[p]) begin
        port_hdr_q[p] <= port_out[p].hdr;
      end
    end
  end

  logic drop_slot, cut_off, overfull_event;
  err_event_t err_d, err_q;
  credit_free_t credit_free_d, credit_free_q;
  logic [NumEngines-1:0] slot_forwarded;
  logic [TlpCountW-1:0] tlp_backlog_d, tlp_backlog_q;
  stat_vec_t stat_d, stat_q;

  // A TLP cut off by link down, one event per link down naming the first
  // open port's TLP
  assign drop_slot = plan_q[1].drop;
  assign cut_off   = link_down_i && (|port_open_now);

  // Overfull flits are counted as they enter the window and logged in a
  // cycle with no other event, without a function, because their extra
  // starts are never decoded
  localparam int unsigned OverfullCountW = 2;
  logic [OverfullCountW-1:0] overfull_count_q, overfull_count_d;
  logic overfull_arrives;

  assign overfull_arrives = list_pop && list_in.overfull;
  assign overfull_event = !link_down_i && (overfull_count_q != '0) &&
      !(plan_q[0].drop || plan_q[1].drop);

  always_comb begin
    overfull_count_d = overfull_count_q - OverfullCountW'(overfull_event);
    if (overfull_arrives && overfull_count_d != '1) begin
      overfull_count_d = overfull_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overfull_count_q <= '0;
    end else if (link_down_i) begin
      overfull_count_q <= '0;
    end else begin
      overfull_count_q <= overfull_count_d;
    end
  end

  always_comb begin
    tlp_hdr_t hdr;
    err_d = '0;
    hdr   = slot_hdr[drop_slot];
    if (cut_off) begin
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (port_open_now[p]) begin
          hdr = port_hdr_now[p];
        end
      end
    end
    if (cut_off || (!link_down_i && (plan_q[0].drop || plan_q[1].drop))) begin
      err_d.valid = 1'b1;
      err_d.func_known = 1'b1;
      err_d.func = req_function(hdr.req_id);
      err_d.code = cut_off ? ERR_LINK_DOWN : ERR_MALFORMED;
      err_d.hdr = hdr;
    end else if (overfull_event) begin
      err_d.valid = 1'b1;
      err_d.code  = ERR_MALFORMED;
    end
  end

  // The peer paid credits for a dropped posted or non-posted TLP, so they go
  // back as if the receive buffer had freed it
  always_comb begin
    tlp_class_e drop_class;
    drop_class = tlp_class(err_d.hdr.tlp_type);
    credit_free_d = '0;
    if (err_d.valid && err_d.code == ERR_MALFORMED && !overfull_event &&
        (drop_class == CLASS_P || drop_class == CLASS_NP)) begin
      credit_free_d.valid = 1'b1;
      credit_free_d.is_np = (drop_class == CLASS_NP);
      credit_free_d.vc = err_d.hdr.vc;
      credit_free_d.shared = err_d.hdr.sh;
      credit_free_d.lines = tlp_num_lines(err_d.hdr);
    end
  end

  for (genvar s = 0; s < NumEngines; s++) begin : gen_forwarded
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
              req0_valid_o && !req0_ready_i |=> link_down_i || (req0_valid_o && $stable(req0_o)))
  `FDL_ASSERT(Req1HeldWhileStalled,
              req1_valid_o && !req1_ready_i |=> link_down_i || (req1_valid_o && $stable(req1_o)))
  `FDL_ASSERT(Req1NotBeforeReq0, req1_take && req0_valid_o && req0_o.sop |-> req0_take)
  `FDL_ASSERT(PairQueueNeverOverflows, pair_push |-> pair_ready)
  `FDL_ASSERT(LaneQueuesInStep, unused_l1_valid == pair_valid && unused_l1_count == pair_count)
  `FDL_ASSERT(
      SlotLanesDiffer,
      plan_q[0].valid && plan_q[1].valid && !plan_q[0].drop && !plan_q[1].drop |-> plan_q[0].lane != plan_q[1].lane)
  `FDL_ASSERT(OneDropPerCycle, !(plan_q[0].drop && plan_q[1].drop))
  `FDL_ASSERT(EngineLineAhead, engine_q[0].open |-> engine_q[0].line <= engine_q[0].last)
  `FDL_ASSERT(
      EngineNeedInLine,
      engine_q[1].open |-> engine_q[1].need >= engine_q[1].line && engine_q[1].need < engine_q[1].line + win_pos_t'(LINE_DW))
  `FDL_ASSERT(EngineHasBeats, engine_q[0].open |-> engine_q[0].beats != '0)
  `FDL_ASSERT(EnginesHoldOwnLanes,
              engine_q[0].open && engine_q[1].open |-> engine_q[0].lane != engine_q[1].lane)
  `FDL_ASSERT(
      CountsInList,
      cur_count_q <= START_COUNT_W'(MAX_STARTS) && nxt_count_q <= START_COUNT_W'(MAX_STARTS))
  `FDL_ASSERT(NextOnlyWithCurrent, nxt_valid_q |-> cur_valid_q)
  `FDL_ASSERT(CountFlagsMatch,
              cur_more_q == {cur_count_q > START_COUNT_W'(2), cur_count_q > START_COUNT_W'(1),
                             cur_count_q != '0} &&
              nxt_more_q == {nxt_count_q > START_COUNT_W'(1), nxt_count_q != '0})
  `FDL_ASSERT(DataWindowLoaded, plan_q[0].valid |-> !$isunknown(cur_dws_q[0]))
  `FDL_ASSERT_KNOWN(PlanKnown, plan_q[0].valid)
  `FDL_ASSERT_KNOWN(Req0ValidKnown, req0_valid_o)
  `FDL_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `FDL_COVER(TwoStartsInCycle, plan_q[0].valid && plan_q[1].valid && plan_q[0].sop && plan_q[1].sop)
  `FDL_COVER(TwoOpenTlps, engine_q[0].open && engine_q[1].open)
  `FDL_COVER(
      StraddledHeader,
      offer_go[0] && offer[0].meta.dest != DEST_DROP && offer[0].hdr_pos >= HdrPosW'(FULL_DECODE_DW) && offer[0].hdr_pos < HdrPosW'(FlitDw))
  `FDL_COVER(StartWhileOpen, plan_q[0].valid && !plan_q[0].sop && plan_q[1].valid && plan_q[1].sop)
  `FDL_COVER(StartInNextFlit, offer_go[1] && offer[1].from_nxt)
  `FDL_COVER(BothRequestLanes, req0_take && req1_take)
  `FDL_COVER(BothCompletionLanes, cpl_valid_q && bare_valid_q)
  for (genvar s = 0; s < NumEngines; s++) begin : gen_bare_check
    `FDL_ASSERT(BareLaneOneBeat,
                slot_is_bare[s] |-> plan_q[s].sop && plan_q[s].eop && !plan_q[s].data_valid)
  end
  `FDL_COVER(OverfullWaits, overfull_count_q != '0 && !overfull_event)

endmodule
