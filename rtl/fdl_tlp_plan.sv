// Start window of the TLP unpacker
//
// The window holds the start lists of the current flit and the next one. Two
// beat engines plan one line a cycle each: an engine with an open multi-line
// TLP plans its next line once the window has its DWs, and a free engine
// takes the next start, so two TLPs can start in one cycle. The plans go to
// the extract stage, which runs a cycle behind on its own copy of the data.
// After a link down the window keeps draining, but every start becomes a cut
// drop, one a cycle, so that each TLP taken from the hold buffer is logged.

`include "fdl_assert.svh"

module fdl_tlp_plan
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_down_i,

    // Start lists from the start finder
    input  logic         list_valid_i,
    input  flit_starts_t list_i,
    output logic         list_pop_o,

    // Request pair queue fill, and the posted TLPs it has handed over
    input logic [PAIR_COUNT_W-1:0]               pair_count_i,
    input logic [     NUM_VCS-1:0][TICKET_W-1:0] forwarded_i,

    // Cut-off drain after a link down, and holds from the unpacker
    input  logic cutting_i,
    input  logic cut_hold_i,
    input  logic upstream_empty_i,
    input  logic load_hold_i,
    output logic idle_o,

    // Window moves and the plans of the cycle, registered
    output logic                         shift_o,
    output logic                         load_cur_o,
    output logic                         load_nxt_o,
    output slot_plan_t [NUM_ENGINES-1:0] plan_o
);

  localparam int unsigned FlitDw = FLIT_DW;
  localparam int unsigned WindowDw = 2 * FlitDw;
  localparam int unsigned NumEngines = NUM_ENGINES;
  localparam int unsigned WinPosW = WIN_POS_W;
  localparam int unsigned HdrPosW = HDR_POS_W;
  localparam int unsigned PairDepth = PAIR_DEPTH;
  localparam int unsigned PairCountW = PAIR_COUNT_W;
  localparam int unsigned LaneIdxW = DW_IDX_W;
  localparam logic [WinPosW-1:0] FlitEnd = WinPosW'(FlitDw);
  localparam logic [WinPosW-1:0] WindowEnd = WinPosW'(WindowDw);

  // A TLP start offered to the engines, resolved against the window
  typedef struct packed {
    logic               avail;
    logic               partial;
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

  logic list_valid;
  flit_starts_t list_in;
  logic list_pop;
  logic [PairCountW-1:0] pair_count;
  logic [NUM_VCS-1:0][TICKET_W-1:0] forwarded;

  assign list_valid = list_valid_i;
  assign list_in = list_i;
  assign list_pop_o = list_pop;
  assign pair_count = pair_count_i;
  assign forwarded = forwarded_i;


  logic cur_valid_q, nxt_valid_q;
  logic [START_COUNT_W-1:0] cur_count_q, nxt_count_q;
  logic [2:0] cur_more_q;
  logic [1:0] nxt_more_q;
  start_list_t cur_starts_q, nxt_starts_q;
  straddle_meta_t nxt_prev_meta_q;
  engine_t [NumEngines-1:0] engine_moved, engine_d, engine_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] posted_count_d, posted_count_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] posted_plus_one, posted_plus_two;
  slot_plan_t [NumEngines-1:0] plan_d, plan_q;
  logic req_room, plan_has_req;
  logic shift, load_cur, load_nxt;
  offer_t [1:0] offer;
  logic [1:0] offer_go, offer_holds, offer_posts;
  logic [1:0][TICKET_W-1:0] offer_ticket;
  unpack_lane_e [1:0] offer_lane;
  logic [NumEngines-1:0] engine_go, engine_keeps, engine_stays;
  win_pos_t avail_end;

  // Link down
  // The offers and engines see only the registered drain state. The first
  // cycle of a link down plans nothing, and its window update is formed from
  // registers and picked last, so the input does not run through the offers.
  logic cut_first;

  assign cut_first = link_down_i && !cutting_i;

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

      // A straddling header that no later flit will complete is cut as it is
      offer[c].partial = start.straddle && !from_nxt && !nxt_valid_q && upstream_empty_i;

      offer[c].meta = start.meta;
      offer[c].avail = exists && (!start.straddle || (cutting_i && offer[c].partial));
      offer[c].from_nxt = from_nxt;
      offer[c].data_ok = (start.need < 7'(FlitDw)) || (!from_nxt && nxt_valid_q);
      offer[c].drop = (start.meta.dest == DEST_DROP) || cutting_i;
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
    logic [1:0] offer_ok;
    logic [1:0] offer_engine;

    held = '0;
    for (int e = 0; e < int'(NumEngines); e++) begin
      if (engine_q[e].open) begin
        held[engine_q[e].lane] = 1'b1;
      end
      engine_go[e] = engine_q[e].open && cur_valid_q && (engine_q[e].need < avail_end) &&
          (!is_req(engine_q[e].lane) || req_room) && !cutting_i;
    end
    any_free = !engine_q[0].open || !engine_q[1].open;
    both_free = !engine_q[0].open && !engine_q[1].open;
    target_free = {both_free, any_free};
    offer_engine[0] = engine_q[0].open;
    offer_engine[1] = 1'b1;

    // A start of the next flit never holds the current one, so the holds are
    // read from the current flit's own first two starts
    for (int c = 0; c < 2; c++) begin
      offer_holds[c] = cur_more_q[c] && (cur_starts_q[c].meta.dest != DEST_DROP) && !cutting_i &&
          (cur_starts_q[c].meta.beats != BEATS_W'(1)) &&
          (win_pos_t'(cur_starts_q[c].hdr_pos) + win_pos_t'(TLP_HDR_DW + LINE_DW) -
           win_pos_t'(cur_starts_q[c].meta.start_dw) < FlitEnd);
    end

    for (int c = 0; c < 2; c++) begin
      offer_lane[c] = LANE_NONE;
      if (offer[c].drop) begin
        offer_ok[c] = offer[c].avail && (c == 0 || !offer[0].drop) && !(cutting_i && cut_hold_i);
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

    // Plans and engine updates
    plan_d = '0;
    engine_moved = engine_q;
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
        engine_moved[e].open = !plan_d[e].eop;
        engine_moved[e].line = engine_q[e].line + win_pos_t'(LINE_DW);
        engine_moved[e].need =
            min_pos(engine_q[e].line + win_pos_t'(2 * LINE_DW - 1), engine_q[e].last);
        engine_moved[e].beats = engine_q[e].beats - 1'b1;
      end
    end

    for (int c = 0; c < 2; c++) begin
      if (offer_go[c]) begin
        for (int e = 0; e < int'(NumEngines); e++) begin
          if (offer_engine[c] == e[0]) begin
            plan_d[e].valid = 1'b1;
            plan_d[e].lane = offer_lane[c];
            plan_d[e].sop = !offer[c].drop;
            plan_d[e].drop = offer[c].drop;
            plan_d[e].cut = cutting_i;
            plan_d[e].partial = cutting_i && offer[c].partial;
            plan_d[e].eop = (offer[c].meta.beats == BEATS_W'(1));
            plan_d[e].data_valid = offer[c].meta.has_data && !offer[c].drop;
            plan_d[e].hdr_pos = offer[c].hdr_pos;
            plan_d[e].line_offset = offer[c].line1;
            plan_d[e].lane_lo = offer[c].meta.start_dw;
            plan_d[e].lane_hi = offer[c].meta.start_dw +
                LaneIdxW'(offer[c].meta.first_last - 6'(TLP_HDR_DW));
            plan_d[e].ticket = offer_ticket[c];
            if (!offer[c].drop && offer[c].meta.beats != BEATS_W'(1)) begin
              engine_moved[e].open   = 1'b1;
              engine_moved[e].lane   = offer_lane[c];
              engine_moved[e].line   = offer[c].line1;
              engine_moved[e].need   =
                  min_pos(offer[c].line1 + win_pos_t'(LINE_DW - 1), offer[c].last);
              engine_moved[e].last   = offer[c].last;
              engine_moved[e].beats  = offer[c].meta.beats - 1'b1;
              engine_moved[e].ticket = offer_ticket[c];
            end
          end
        end
      end
    end

    // Each engine's own hold on the current flit, when it moves and when it
    // stays. An offer only goes to a free engine, so the offers' holds are
    // added per outcome below.
    for (int e = 0; e < int'(NumEngines); e++) begin
      engine_stays[e] = engine_q[e].open && (engine_q[e].line < FlitEnd);
      if (engine_go[e]) begin
        engine_keeps[e] = (engine_q[e].beats != BEATS_W'(1)) &&
            ((engine_q[e].line + win_pos_t'(LINE_DW)) < FlitEnd);
      end else begin
        engine_keeps[e] = engine_stays[e];
      end
    end
  end

  // Posted tickets
  // The sums are formed from the counters, and the grants only pick one.
  // Offer 1 goes only with offer 0, so its ticket counts offer 0 whenever
  // that is a posted request on the same VC.
  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_posted
    logic [1:0] bumps;

    assign posted_plus_one[v] = posted_count_q[v] + TICKET_W'(1);
    assign posted_plus_two[v] = posted_count_q[v] + TICKET_W'(2);

    for (genvar c = 0; c < 2; c++) begin : gen_bump
      assign bumps[c] = offer_go[c] && offer_posts[c] && (offer[c].meta.vc == v[0]);
    end

    assign posted_count_d[v] = (&bumps) ? posted_plus_two[v] :
        (|bumps) ? posted_plus_one[v] : posted_count_q[v];
  end

  for (genvar c = 0; c < 2; c++) begin : gen_offer_posts
    assign offer_posts[c] = !offer[c].drop && offer[c].is_req && offer[c].meta.posted;
  end

  assign offer_ticket[0] = posted_count_q[offer[0].meta.vc];
  assign offer_ticket[1] = offer_posts[0] && (offer[0].meta.vc == offer[1].meta.vc) ?
      posted_plus_one[offer[1].meta.vc] : posted_count_q[offer[1].meta.vc];

  // Window updates
  // The three outcomes of the offers (none, offer 0 alone, or both) and the
  // first cycle of a link down each get their window update from registers,
  // and the grants pick one at the end. The current flit leaves once no start
  // and no engine needs it. An empty current flit takes the list whether or
  // not it is loaded, because its starts are read only while it is valid.
  localparam int unsigned NumTakes = 3;
  localparam int unsigned NumCases = NumTakes + 1;
  localparam int unsigned CutCase = NumTakes;

  typedef struct packed {
    logic                     shift;
    logic                     load_cur;
    logic                     load_nxt;
    logic                     cur_valid;
    logic                     nxt_valid;
    logic [START_COUNT_W-1:0] cur_count;
    logic [START_COUNT_W-1:0] nxt_count;
    logic [2:0]               cur_more;
    logic [1:0]               nxt_more;
  } window_t;

  logic [NumTakes-1:0] take;
  logic [NumCases-1:0][1:0] cur_pops, nxt_pops;
  window_t [NumCases-1:0] window_case;
  start_list_t [NumCases-1:0] cur_starts_case, nxt_starts_case;
  window_t window_d;
  start_list_t cur_starts_d, nxt_starts_d;
  start_list_t cur_less_one, cur_less_two, nxt_less_one, nxt_less_two;

  assign take[0] = !offer_go[0];
  assign take[1] = offer_go[0] && !offer_go[1];
  assign take[2] = offer_go[1];

  assign cur_less_one = pop_starts(cur_patched, 2'd1);
  assign cur_less_two = pop_starts(cur_patched, 2'd2);
  assign nxt_less_one = pop_starts(nxt_starts_q, 2'd1);
  assign nxt_less_two = pop_starts(nxt_starts_q, 2'd2);

  // An offer comes from the current flit exactly when its count flag is set
  always_comb begin
    logic hold_cur, cur_valid_shifted, nxt_valid_shifted;
    start_list_t cur_kept, nxt_kept;
    window_t window;

    for (int k = 0; k < int'(NumCases); k++) begin
      cur_pops[k] = '0;
      nxt_pops[k] = '0;
      for (int c = 0; c < k && k < int'(NumTakes); c++) begin
        cur_pops[k] = cur_pops[k] + 2'(cur_more_q[c]);
        nxt_pops[k] = nxt_pops[k] + 2'(!cur_more_q[c]);
      end

      if (k == int'(CutCase)) begin
        hold_cur = (engine_stays != '0);
      end else begin
        hold_cur = (engine_keeps != '0) || (k > 0 && offer_holds[0]) ||
            (k > 1 && offer_holds[1]);
      end
      window.shift = cur_valid_q && !hold_cur && !cur_more_q[(k == int'(CutCase)) ? 0 : k];
      cur_valid_shifted = window.shift ? nxt_valid_q : cur_valid_q;
      nxt_valid_shifted = window.shift ? 1'b0 : nxt_valid_q;
      window.load_cur = list_valid && !cur_valid_shifted && !load_hold_i;
      window.load_nxt = list_valid && cur_valid_shifted && !nxt_valid_shifted && !load_hold_i;
      window.cur_valid = window.load_cur || cur_valid_shifted;
      window.nxt_valid = window.load_nxt || nxt_valid_shifted;

      if (window.load_cur) begin
        window.cur_count = list_in.count;
      end else if (window.shift) begin
        window.cur_count = nxt_count_q - START_COUNT_W'(nxt_pops[k]);
      end else begin
        window.cur_count = cur_count_q - START_COUNT_W'(cur_pops[k]);
      end
      if (window.load_nxt) begin
        window.nxt_count = list_in.count;
      end else if (window.shift) begin
        window.nxt_count = nxt_count_q;
      end else begin
        window.nxt_count = nxt_count_q - START_COUNT_W'(nxt_pops[k]);
      end
      for (int m = 0; m < 3; m++) begin
        window.cur_more[m] = window.cur_count > START_COUNT_W'(m);
      end
      for (int m = 0; m < 2; m++) begin
        window.nxt_more[m] = window.nxt_count > START_COUNT_W'(m);
      end
      window_case[k] = window;

      // Popped lists
      cur_kept = (cur_pops[k] == 2'd2) ? cur_less_two :
          (cur_pops[k] == 2'd1) ? cur_less_one : cur_patched;
      nxt_kept = (nxt_pops[k] == 2'd2) ? nxt_less_two :
          (nxt_pops[k] == 2'd1) ? nxt_less_one : nxt_starts_q;
      if (window.shift) begin
        cur_starts_case[k] = nxt_valid_q ? nxt_kept : list_in.starts;
      end else begin
        cur_starts_case[k] = cur_valid_q ? cur_kept : list_in.starts;
      end
      nxt_starts_case[k] = window.load_nxt ? list_in.starts : nxt_kept;
    end
  end

  // The grants come last, offer 1 after offer 0, because the link down
  // input is ready well before them
  logic pick_two, pick_one;

  assign pick_two = offer_go[1] && !cut_first;
  assign pick_one = offer_go[0] && !cut_first;

  assign window_d = pick_two ? window_case[2] : pick_one ? window_case[1] :
      cut_first ? window_case[CutCase] : window_case[0];
  assign cur_starts_d = pick_two ? cur_starts_case[2] : pick_one ? cur_starts_case[1] :
      cut_first ? cur_starts_case[CutCase] : cur_starts_case[0];
  assign nxt_starts_d = pick_two ? nxt_starts_case[2] : pick_one ? nxt_starts_case[1] :
      cut_first ? nxt_starts_case[CutCase] : nxt_starts_case[0];

  assign shift = window_d.shift;
  assign load_cur = window_d.load_cur;
  assign load_nxt = window_d.load_nxt;
  assign list_pop = load_cur || load_nxt;

  // Engines move their window positions with the shift
  always_comb begin
    engine_d = engine_moved;
    if (shift) begin
      for (int e = 0; e < int'(NumEngines); e++) begin
        engine_d[e].line = engine_moved[e].line - FlitEnd;
        engine_d[e].need = engine_moved[e].need - FlitEnd;
        engine_d[e].last = engine_moved[e].last - FlitEnd;
      end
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
    end else begin
      cur_valid_q <= window_d.cur_valid;
      nxt_valid_q <= window_d.nxt_valid;
      cur_count_q <= window_d.cur_count;
      nxt_count_q <= window_d.nxt_count;
      cur_more_q  <= window_d.cur_more;
      nxt_more_q  <= window_d.nxt_more;

      // Nothing is planned in the first cycle of a link down. Open TLPs were
      // cut with their first beat, so the engines let go. Posted TLPs planned
      // but never taken are gone, so tickets restart from the count that
      // actually reached the receive buffer.
      if (link_down_i) begin
        engine_q       <= '0;
        posted_count_q <= forwarded;
      end else begin
        engine_q       <= engine_d;
        posted_count_q <= posted_count_d;
      end
      plan_q <= cut_first ? '0 : plan_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_starts_q <= cur_starts_d;
    nxt_starts_q <= nxt_starts_d;
    if (load_nxt) begin
      nxt_prev_meta_q <= list_in.prev_meta;
    end
  end

  assign idle_o = !cur_valid_q && !engine_q[0].open && !engine_q[1].open && !plan_q[0].valid &&
      !plan_q[1].valid;

  assign shift_o = shift;
  assign load_cur_o = load_cur;
  assign load_nxt_o = load_nxt;
  assign plan_o = plan_q;

  // The list's DWs go to the data window, and only the straddle decode of
  // the next flit is kept here
  logic unused_list_fields;
  assign unused_list_fields = ^{list_in.dws, list_in.overfull};

  // ---------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(
      SlotLanesDiffer,
      plan_q[0].valid && plan_q[1].valid && !plan_q[0].drop && !plan_q[1].drop |-> plan_q[0].lane != plan_q[1].lane)
  `FDL_ASSERT(OneDropPerCycle, !(plan_q[0].drop && plan_q[1].drop))
  `FDL_ASSERT(CutPlansOnlyDrop,
              link_down_i || cutting_i |=> (!plan_q[0].valid || plan_q[0].drop) && (!plan_q[1].valid || plan_q[1].drop))
  `FDL_COVER(PartialHeaderCut, offer_go[0] && cutting_i && offer[0].partial)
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
  `FDL_ASSERT(
      CountFlagsMatch,
      cur_more_q == {cur_count_q > START_COUNT_W'(2), cur_count_q > START_COUNT_W'(1), cur_count_q != '0} && nxt_more_q == {nxt_count_q > START_COUNT_W'(1), nxt_count_q != '0})
  `FDL_ASSERT(OneTake, $onehot(take))
  for (genvar k = 0; k < NumTakes; k++) begin : gen_take_check
    `FDL_ASSERT(
        PopsMatchOffers,
        take[k] && !cut_first |-> cur_pops[k] == 2'(offer_go[0] && !offer[0].from_nxt) + 2'(offer_go[1] && !offer[1].from_nxt) && nxt_pops[k] == 2'(offer_go[0] && offer[0].from_nxt) + 2'(offer_go[1] && offer[1].from_nxt))
  end
  `FDL_ASSERT_KNOWN(PlanKnown, plan_q[0].valid)
  `FDL_COVER(TwoStartsInCycle, plan_q[0].valid && plan_q[1].valid && plan_q[0].sop && plan_q[1].sop)
  `FDL_COVER(TwoOpenTlps, engine_q[0].open && engine_q[1].open)
  `FDL_COVER(
      StraddledHeader,
      offer_go[0] && offer[0].meta.dest != DEST_DROP && offer[0].hdr_pos >= HdrPosW'(FULL_DECODE_DW) && offer[0].hdr_pos < HdrPosW'(FlitDw))
  `FDL_COVER(StartWhileOpen, plan_q[0].valid && !plan_q[0].sop && plan_q[1].valid && plan_q[1].sop)
  `FDL_COVER(StartInNextFlit, offer_go[1] && offer[1].from_nxt)

endmodule
