// Receive dispatch engine for the posted or the non-posted queues of both VCs.
// Each cycle it takes the head record of one VC queue, decides where the TLP
// goes, and emits one beat per payload line (one beat for a TLP without
// payload), freeing each line as it is read. The store registers the read
// address, so a beat lands in the small output queue two cycles after it is
// emitted, when its line data returns. The non-posted engine takes the
// completion share units of a request that it sends on, and holds a request
// that has no room, whose function and VC have requests held, or are stalled
// while the total would pass 64 with it, or that arrives while a held list
// waits for room in a total that applies to it: it sends one HOLD beat and
// reads no line. A
// request that comes back from the held lists is never held again, and a
// write that starts a function reset is never held but waits at its queue
// head while the total of 136 is full.

`include "fdl_assert.svh"

module fdl_rx_engine #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter bit          NON_POSTED    = 1'b0,
    parameter int unsigned OUT_DEPTH     = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Head records of the two VC queues
    input  logic    [fdl_pkg::NUM_VCS-1:0] rec_valid_i,
    input  fdl_rx_pkg::rx_rec_t [fdl_pkg::NUM_VCS-1:0] rec_i,
    input  logic [fdl_pkg::NUM_VCS-1:0][fdl_rx_pkg::RX_SLOT_W-1:0] rec_slot_i,
    input  fdl_rx_pkg::rx_marks_t [fdl_pkg::NUM_VCS-1:0] rec_marks_i,
    output logic    [fdl_pkg::NUM_VCS-1:0] rec_pop_o,

    input logic [NUM_FUNCTIONS-1:0] func_in_reset_i,
    input logic [NUM_FUNCTIONS-1:0] func_contained_i,

    // Completion shares: which numbers of units fit, also in the total that
    // stalled functions may take and in that of functions with posted TLPs
    // listed, the functions and VCs with requests held, stalled or with
    // posted TLPs listed, the request of the cycle before and the reservation
    // of this cycle that are not counted in them yet, the functions that may
    // have a list picked in this cycle, any list that may, and the lists that
    // wait for either total. Also the posted progress that reads wait for.
    input  logic               [   NUM_FUNCTIONS-1:0][                  8:0] fits_i,
    input  logic               [                 8:0]                        total_fits_i,
    input  logic               [                 8:0]                        flr_fits_i,
    input  logic               [                11:0]                        stall_fits_i,
    input  logic               [                11:0]                        listed_fits_i,
    input  fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0]                        held_any_i,
    input  fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0]                        held_one_i,
    input  fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0]                        posted_stall_i,
    input  fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0]                        posted_listed_i,
    input  logic                                                             pending_take_i,
    input  logic                                                             pending_hold_i,
    input  logic                                                             pending_arrived_i,
    input  logic               [ fdl_pkg::FUNC_W-1:0]                        pending_func_i,
    input  logic                                                             pending_vc_i,
    input  logic               [                 1:0]                        pending_units_i,
    input  logic                                                             reserve_i,
    input  logic               [ fdl_pkg::FUNC_W-1:0]                        reserve_func_i,
    input  logic               [                 1:0]                        reserve_units_i,
    input  logic               [   NUM_FUNCTIONS-1:0]                        func_ready_i,
    input  logic                                                             lists_ready_i,
    input  logic               [                 1:0]                        lists_ahead_i,
    input  logic               [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_i,

    // Units taken, of a request that came back or not, a new request at the
    // head that may be taken in this cycle, known ahead of the take, whether
    // the take's decision saw its function and VC stalled or with posted TLPs
    // listed, the
    // reservation of a request that came back given up, a request held, a
    // request that came back reaching the engine, and their function and VC.
    // While a checked take waits to go, no held list may be picked.
    output logic                       take_o,
    output logic                       claim_o,
    output logic                       take_back_o,
    output logic [                1:0] take_units_o,
    output logic                       take_flr_o,
    output logic                       take_stalled_o,
    output logic                       take_listed_o,
    output logic                       release_o,
    output logic [                1:0] release_units_o,
    output logic                       hold_o,
    output logic                       arrived_o,
    output logic [fdl_pkg::FUNC_W-1:0] share_func_o,
    output logic                       share_vc_o,
    output logic                       block_pick_o,

    // Non-posted slot done with
    output logic                             free_o,
    output logic [fdl_rx_pkg::RX_SLOT_W-1:0] free_slot_o,

    // Line store access
    output logic                                                      line_req_o,
    output logic [fdl_rx_pkg::RX_LINE_IDX_W-1:0]                      line_idx_o,
    input  logic                                                      line_gnt_i,
    output logic [fdl_rx_pkg::RX_LINE_IDX_W-1:0]                      follow_idx_o,
    input  logic [fdl_rx_pkg::RX_LINE_IDX_W-1:0]                      follow_next_i,
    output logic [fdl_pkg::NUM_VCS-1:0][fdl_rx_pkg::RX_LINE_IDX_W-1:0] first_idx_o,
    input  logic [fdl_pkg::NUM_VCS-1:0][fdl_rx_pkg::RX_LINE_IDX_W-1:0] first_next_i,
    input  logic [fdl_rx_pkg::RX_LINE_BANKS-1:0][fdl_pkg::LINE_W-1:0] line_rdata_i,

    // Dispatched beats
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    input  logic                 out_early_pop_i,
    output fdl_rx_pkg::rx_item_t out_item_o,

    // Reset mark of the beat at the output. The beat that is next in line is
    // looked up a cycle ahead, and a reset that begins meanwhile is added.
    output logic                            next_known_o,
    output logic [     fdl_pkg::FUNC_W-1:0] next_func_o,
    output logic [fdl_rx_pkg::RX_SEQ_W-1:0] next_seq_o,
    input  logic                            next_stale_i,
    output logic                            out_stale_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam int unsigned CountW = $clog2(OUT_DEPTH + 1);

  logic active_q, active_d;
  logic vc_q, vc_d;
  logic rr_q, rr_d;
  logic [2:0] beat_q, beat_d;
  logic [RX_LINE_IDX_W-1:0] line_q, line_d;
  rx_route_e route_q, route_d;
  logic log_err_q, log_err_d;

  logic cur_vc;
  logic cur_valid;
  rx_rec_t cur_rec;
  rx_rec_t out_rec;
  rx_marks_t cur_marks;
  logic [NUM_VCS-1:0] head_counted;
  logic [NUM_VCS-1:0] head_back;
  logic [NUM_VCS-1:0] head_full;
  logic [NUM_VCS-1:0] head_hold;
  logic [NUM_VCS-1:0] head_short;
  logic [NUM_VCS-1:0] head_behind;
  logic [NUM_VCS-1:0][3:0] head_own_step;
  logic [NUM_VCS-1:0] head_blocked;
  logic [NUM_VCS-1:0] head_with_line;
  logic [NUM_VCS-1:0] unchecked;
  logic [NUM_VCS-1:0] checked_q, checked_d;
  logic [NUM_VCS-1:0] checked_hold_q, checked_hold_d;
  logic [NUM_VCS-1:0] checked_stall_q, checked_stall_d;
  logic [NUM_VCS-1:0] checked_listed_q, checked_listed_d;
  logic [NUM_VCS-1:0] head_listed;
  logic [NUM_VCS-1:0] head_stalled;
  logic [NUM_VCS-1:0] blocked_q;
  logic [NUM_VCS-1:0] line_held;
  logic checking;
  logic [NUM_VCS-1:0][2:0] head_lines;
  rx_route_e [NUM_VCS-1:0] head_routes;
  logic [NUM_VCS-1:0] head_log_errs;
  logic cur_hold;
  logic [2:0] num_lines;
  logic has_line;
  logic last_beat;
  logic first_beat;
  rx_route_e head_route;
  logic head_log_err;
  rx_route_e cur_route;
  logic out_space;
  logic emit;

  logic emit_q;
  rx_item_t emit_item_q;
  logic [RX_LINE_BANK_W-1:0] emit_bank_q;
  logic data_q;
  rx_item_t data_item_q;
  logic [RX_LINE_BANK_W-1:0] data_bank_q;
  rx_item_t push_item;
  logic fifo_in_ready;
  logic [CountW-1:0] fifo_count;

  // Hold decision at each head. A request is counted in its function's share
  // unless a link down met it while held, since it is dropped. A request that
  // came back is never held, because its units were reserved when its list was
  // picked. Any other counted request is held when it has no room, its function
  // and VC have requests held, or are stalled and the total would pass 64 with
  // it, or a held list waits for room in a total alone that applies to it,
  // but a memory read only once the posted TLPs ahead of it have finished, so
  // that it never needs its ticket again. Until then it waits, and the other VC's head may go first. A
  // function-reset write waits in the same way while the total of 136 is full,
  // because its function's held list would give it back only with room in the
  // share. The room looks up the fit bits first and adds afterwards the request
  // not yet counted, the reservation of this cycle and, in the function's share,
  // a pick of the function's lists in this cycle, which are all registered. A
  // pick of another function's list allows for this take in the total itself. The
  // pick does not allow for the limit of stalled functions, and a pick in the
  // decision cycle of a request with a line lands before its take, so that
  // request leaves room for three more units. A request whose function has
  // posted TLPs listed on its VC must also keep the total within the smaller
  // total, with room for a pick of any list in this cycle, because a pick of
  // a list without posted TLPs listed checks against 128 only.
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic [TICKET_W-1:0] ticket_gap;
      logic ticket_reached;
      logic [FUNC_W-1:0] func;
      logic [8:0] fits;
      logic pending_here;
      logic [3:0] own_step;
      logic [3:0] total_step;
      logic room;
      logic behind;
      logic stall_room;
      logic listed_seen;
      logic listed_room;
      logic listed_room_plain;
      func = share_func(rec_i[v]);
      fits = fits_i[func];
      pending_here = pending_func_i == func;
      total_step = 4'(rec_i[v].unit_count) - 4'd1 + 4'(pending_units_i)
          + (reserve_i ? 4'(reserve_units_i) : 4'd0);
      own_step = 4'(rec_i[v].unit_count) - 4'd1
          + ((pending_take_i && pending_here) ? 4'(pending_units_i) : 4'd0)
          + ((reserve_i && reserve_func_i == func) ? 4'(reserve_units_i) : 4'd0);
      head_own_step[v] = own_step;
      if (func_ready_i[func]) begin
        own_step = own_step + 4'd3;
      end
      head_listed[v] = posted_listed_i[v][func];
      listed_room_plain = listed_fits_i[total_step];
      listed_room = lists_ready_i ? listed_fits_i[total_step+4'd3] : listed_room_plain;
      room = own_step < 4'd9 && fits[own_step] && total_fits_i[total_step]
          && (!head_listed[v] || listed_room);
      stall_room = tlp_has_data(rec_i[v].hdr.tlp_type) ? stall_fits_i[total_step + 4'd3]
          : stall_fits_i[total_step];
      head_stalled[v] = posted_stall_i[v][func];
      behind = (held_any_i[v][func]
                && !(pending_arrived_i && pending_here && pending_vc_i == 1'(v) && held_one_i[v][func]))
          || (pending_hold_i && pending_here && pending_vc_i == 1'(v));
      ticket_gap = p_retired_i[v] - rec_i[v].ticket;
      ticket_reached = rec_marks_i[v].held || !ticket_gap[TICKET_W-1];
      head_counted[v] = NON_POSTED && !rec_i[v].cut_off && rec_i[v].unit_count != 2'd0
          && !(rec_marks_i[v].held && rec_marks_i[v].down);
      head_back[v] = rec_marks_i[v].held;
      head_behind[v] = behind;
      listed_seen = (tlp_has_data(rec_i[v].hdr.tlp_type) && checked_q[v]) ? checked_listed_q[v]
          : head_listed[v];
      head_short[v] = head_counted[v] && !head_back[v] && !rec_i[v].flr
          && !(fits[head_own_step[v]] && total_fits_i[total_step]
               && (!listed_seen || listed_room_plain));
      head_full[v] = head_counted[v] && !head_back[v] && (rec_i[v].flr ? !flr_fits_i[total_step]
          : !room || behind || lists_ahead_i[0] || (lists_ahead_i[1] && head_listed[v])
            || (head_stalled[v] && !stall_room));
      head_hold[v] = head_full[v] && !rec_i[v].flr;
      head_blocked[v] = head_full[v]
          && (rec_i[v].flr || (rec_i[v].hdr.tlp_type == TLP_MRD && !ticket_reached));
    end
  end

  // A counted request with a line (a configuration write) must not have its
  // line read when it is held, and the room lookup is too slow to gate the
  // line request. Its decision is therefore taken in a cycle of its own, in
  // which nothing is sent, and it goes first in the next cycle, before any
  // other take can change the room. No held list is picked while a decision
  // to take waits, and a take or hold of the other VC's head clears a
  // decision that has not been used. A function-reset write is checked only
  // once it fits, and while it waits its VC is passed over as a blocked read
  // is, without a check cycle. A request that came back needs no decision.
  always_comb begin
    head_with_line = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      head_with_line[v] = rec_valid_i[v] && head_counted[v] && !head_back[v]
          && tlp_has_data(rec_i[v].hdr.tlp_type);
    end
  end

  assign unchecked = head_with_line & ~checked_q;
  assign checking  = !active_q && (unchecked & ~blocked_q) != '0;
  assign line_held = head_with_line & checked_hold_q;

  // Lines and route of each head, worked out before the VC choice
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic usable;
      head_lines[v] = rec_i[v].cut_off ? rec_i[v].cut_lines : tlp_num_lines(rec_i[v].hdr);
      usable = rec_i[v].func_known && !func_in_reset_i[rec_i[v].func]
          && !func_contained_i[rec_i[v].func];
      head_routes[v] = ROUTE_MSG;
      head_log_errs[v] = 1'b0;
      if (NON_POSTED) begin
        unique case (rec_i[v].hdr.tlp_type)
          TLP_MRD: begin
            head_routes[v]   = usable ? ROUTE_AXI_RD : ROUTE_UR;
            head_log_errs[v] = !usable;
          end
          TLP_CFGRD, TLP_CFGWR: head_routes[v] = ROUTE_CFG;
          default: head_routes[v] = ROUTE_MSG;
        endcase
      end else begin
        unique case (rec_i[v].hdr.tlp_type)
          TLP_MWR: begin
            head_routes[v]   = usable ? ROUTE_AXI_WR : ROUTE_DROP;
            head_log_errs[v] = !usable;
          end
          TLP_INV_REQ: head_routes[v] = ROUTE_INV;
          default: head_routes[v] = ROUTE_MSG;
        endcase
      end
      if (rec_i[v].cut_off) begin
        head_routes[v]   = ROUTE_DROP;
        head_log_errs[v] = 1'b0;
      end
    end
  end

  // VC choice, held for the beats of one TLP. A checked configuration write
  // goes first. A read that waits for its ticket is seen from the cycle
  // after, so the choice does not wait for the room lookup. A checked head
  // stays at its queue's head until it is popped, which clears the check, so
  // the check alone says that a head with a line was checked, and the choice
  // needs no field of the records.
  always_comb begin
    logic [NUM_VCS-1:0] candidate;
    logic [NUM_VCS-1:0] checked_here;
    candidate = rec_valid_i & ~blocked_q;
    checked_here = checked_q;
    if (active_q) begin
      cur_vc = vc_q;
    end else if (checked_here != '0) begin
      cur_vc = (checked_here == 2'b11) ? rr_q : checked_here[1];
    end else if (candidate == 2'b11) begin
      cur_vc = rr_q;
    end else begin
      cur_vc = candidate[1];
    end
  end

  assign cur_valid = active_q ? rec_valid_i[cur_vc]
      : rec_valid_i[cur_vc] && !checking && !unchecked[cur_vc] && !head_blocked[cur_vc];
  assign cur_rec = rec_i[cur_vc];
  assign cur_marks = rec_marks_i[cur_vc];
  assign first_beat = !active_q;
  assign cur_hold = first_beat
      && (head_with_line[cur_vc] ? checked_hold_q[cur_vc] : head_hold[cur_vc]);
  assign num_lines = (first_beat && line_held[cur_vc]) ? 3'd0 : head_lines[cur_vc];
  assign has_line = (num_lines != 3'd0);
  assign last_beat = !has_line || (beat_q == num_lines - 3'd1);
  assign head_route = cur_hold ? ROUTE_HOLD : head_routes[cur_vc];
  assign head_log_err = !cur_hold && head_log_errs[cur_vc];

  assign cur_route = first_beat ? head_route : route_q;

  // Beat emission
  // A beat leaving the FIFO this cycle makes room, so three entries cover the
  // two beats in flight at one beat a cycle. The consumer reports the pops
  // that it knows early, to keep its checks off the emit.
  assign out_space = (32'(fifo_count) + 32'(emit_q) + 32'(data_q) - 32'(out_early_pop_i))
      < OUT_DEPTH;
  // A read that waits for its ticket has no line, and a function-reset write
  // asks for its line only once its decision is taken, so the line request
  // leaves the room out
  assign line_req_o = (active_q || (!checking && !unchecked[cur_vc])) && rec_valid_i[cur_vc]
      && has_line && out_space;
  assign line_idx_o = first_beat ? cur_rec.first_line : line_q;

  // The link of a TLP's first line is looked up at both heads and selected
  // by the VC choice, which keeps the choice off the 256 links
  assign follow_idx_o = line_q;
  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_first_idx
    assign first_idx_o[v] = rec_i[v].first_line;
  end
  assign emit = cur_valid && out_space && (!has_line || line_gnt_i);

  always_comb begin
    rec_pop_o = '0;
    active_d  = active_q;
    vc_d      = vc_q;
    rr_d      = rr_q;
    beat_d    = beat_q;
    line_d    = line_q;
    route_d   = route_q;
    log_err_d = log_err_q;
    if (emit) begin
      if (last_beat) begin
        rec_pop_o[cur_vc] = 1'b1;
        active_d = 1'b0;
        beat_d = '0;
        rr_d = !cur_vc;
      end else begin
        active_d = 1'b1;
        vc_d = cur_vc;
        beat_d = beat_q + 3'd1;
        line_d = first_beat ? first_next_i[cur_vc] : follow_next_i;
        if (first_beat) begin
          route_d   = head_route;
          log_err_d = head_log_err;
        end
      end
    end
  end

  // Shares, the slot and the held request's arrival. A request that came back
  // arrives also when a link down met it, and then takes nothing, but gives
  // its reservation back all the same.
  assign take_o = emit && first_beat && head_counted[cur_vc] && !cur_hold;
  assign claim_o = first_beat && rec_valid_i[cur_vc] && head_counted[cur_vc] && !head_back[cur_vc];
  assign take_back_o = cur_marks.held;
  assign take_units_o = cur_rec.unit_count;
  assign take_flr_o = cur_rec.flr;
  assign take_stalled_o = !cur_rec.flr
      && (head_with_line[cur_vc] ? checked_stall_q[cur_vc] : head_stalled[cur_vc]);
  assign take_listed_o = !cur_rec.flr
      && (head_with_line[cur_vc] ? checked_listed_q[cur_vc] : head_listed[cur_vc]);
  assign release_o = NON_POSTED && emit && first_beat && cur_marks.held
      && cur_marks.reserved != 2'd0;
  assign release_units_o = cur_marks.reserved;
  assign hold_o = emit && first_beat && cur_hold;
  assign arrived_o = NON_POSTED && emit && first_beat && cur_marks.held;
  assign share_func_o = share_func(cur_rec);
  assign share_vc_o = cur_vc;
  assign free_o = NON_POSTED && emit && last_beat && !cur_hold;
  assign free_slot_o = rec_slot_i[cur_vc];

  // A held request that came back has reached its ticket, so the AXI manager
  // gets the posted progress of now, which is never ahead of its own count
  always_comb begin
    out_rec = cur_rec;
    if (cur_marks.held) begin
      out_rec.ticket = p_retired_i[cur_rec.hdr.vc];
    end
  end

  always_comb begin
    checked_d = checked_q;
    checked_hold_d = checked_hold_q;
    checked_stall_d = checked_stall_q;
    checked_listed_d = checked_listed_q;
    // Nothing is sent in a check cycle, so the check and the clear by a
    // take, a hold or a pop are selected by checking alone, which keeps the
    // room lookup and the emit apart
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (checking) begin
        if (unchecked[v] && !head_blocked[v]) begin
          checked_d[v] = 1'b1;
          checked_hold_d[v] = head_hold[v];
          checked_stall_d[v] = head_stalled[v];
          checked_listed_d[v] = head_listed[v];
        end
      end else if (rec_pop_o[v] || ((take_o || hold_o) && cur_vc != 1'(v))) begin
        checked_d[v] = 1'b0;
      end
    end
  end

  logic block_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q       <= '0;
      checked_hold_q  <= '0;
      checked_stall_q <= '0;
      checked_listed_q <= '0;
      blocked_q       <= '0;
      block_pick_q    <= 1'b0;
    end else begin
      checked_q       <= checked_d;
      checked_hold_q  <= checked_hold_d;
      checked_stall_q <= checked_stall_d;
      checked_listed_q <= checked_listed_d;
      blocked_q       <= rec_valid_i & head_blocked & ~rec_pop_o;
      block_pick_q    <= NON_POSTED && (checked_d & ~checked_hold_d) != '0;
    end
  end

  assign block_pick_o = block_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      vc_q      <= 1'b0;
      rr_q      <= 1'b0;
      beat_q    <= '0;
      line_q    <= '0;
      route_q   <= ROUTE_DROP;
      log_err_q <= 1'b0;
    end else begin
      active_q  <= active_d;
      vc_q      <= vc_d;
      rr_q      <= rr_d;
      beat_q    <= beat_d;
      line_q    <= line_d;
      route_q   <= route_d;
      log_err_q <= log_err_d;
    end
  end

  // Beat registers while the line store answers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= 1'b0;
      data_q <= 1'b0;
    end else begin
      emit_q <= emit;
      data_q <= emit_q;
    end
  end

  // Beat registers load every cycle, and the valid bits say which are live
  always_ff @(posedge clk_i) begin
    emit_item_q.route      <= cur_route;
    emit_item_q.log_err    <= first_beat ? head_log_err : log_err_q;
    emit_item_q.rec        <= out_rec;
    emit_item_q.slot       <= rec_slot_i[cur_vc];
    emit_item_q.marks      <= cur_marks;
    emit_item_q.counted    <= head_counted[cur_vc] && !cur_hold;
    emit_item_q.data       <= '0;
    emit_item_q.data_valid <= has_line;
    emit_item_q.sop        <= first_beat;
    emit_item_q.eop        <= last_beat;
    emit_bank_q            <= line_idx_o[RX_LINE_BANK_W-1:0];
  end

  always_ff @(posedge clk_i) begin
    data_item_q <= emit_item_q;
    data_bank_q <= emit_bank_q;
  end

  always_comb begin
    push_item = data_item_q;
    if (data_item_q.data_valid) begin
      push_item.data = line_rdata_i[data_bank_q];
    end
  end

  // Output queue. Two output registers take turns, and the consumer's pop
  // only moves the read side. A register is refilled at the earliest in the
  // cycle after it was popped, which keeps the pop off the load enables of the
  // wide item. Beats that find no empty register wait in a FIFO, which needs
  // two entries because a register popped in the cycle a beat arrives is not
  // yet empty. The valid and every field but the data of the read side are
  // also kept in a head register, loaded with the read side of the next cycle,
  // so the consumers decode flops and only the line data passes the select.
  localparam int unsigned SpillDepth = OUT_DEPTH - 1;

  logic [1:0] reg_valid_q, reg_valid_d;
  rx_item_t reg_item_q[2];
  rx_item_t reg_item_d[2];
  rx_item_t load_item;
  logic head_valid_q;
  rx_item_t head_q, head_d;
  logic [1:0] reg_filled;
  logic next_side;
  logic stale_seen_q;
  logic read_sel_q;
  logic write_sel_q;
  logic out_pop;
  logic reg_free;
  logic load;
  logic spill_valid;
  logic spill_push;
  logic spill_pop;
  rx_item_t spill_item;
  logic [$clog2(SpillDepth+1)-1:0] spill_count;

  assign out_valid_o = head_valid_q;
  assign out_pop = out_valid_o && out_ready_i;

  always_comb begin
    out_item_o = head_q;
    out_item_o.data = reg_item_q[read_sel_q].data;
  end

  // Older beats in the FIFO go first
  assign reg_free = !reg_valid_q[write_sel_q];
  assign load = reg_free && (spill_valid || data_q);
  assign spill_pop = reg_free && spill_valid;
  assign spill_push = data_q && !(reg_free && !spill_valid);

  fdl_fifo #(
      .WIDTH($bits(rx_item_t)),
      .DEPTH(SpillDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (spill_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_item),
      .out_valid_o(spill_valid),
      .out_ready_i(spill_pop),
      .out_data_o (spill_item),
      .count_o    (spill_count)
  );

  always_comb begin
    reg_valid_d = reg_valid_q;
    if (load) begin
      reg_valid_d[write_sel_q] = 1'b1;
    end
    if (out_pop) begin
      reg_valid_d[read_sel_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_valid_q <= '0;
      read_sel_q  <= 1'b0;
      write_sel_q <= 1'b0;
    end else begin
      reg_valid_q <= reg_valid_d;
      read_sel_q  <= read_sel_q ^ out_pop;
      write_sel_q <= write_sel_q ^ load;
    end
  end

  assign load_item = spill_valid ? spill_item : push_item;

  for (genvar r = 0; r < 2; r++) begin : gen_out_reg
    always_comb begin
      reg_item_d[r] = reg_item_q[r];
      if (load && write_sel_q == 1'(r)) begin
        reg_item_d[r] = load_item;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load && write_sel_q == 1'(r)) begin
        reg_item_q[r] <= load_item;
      end
    end
  end

  // Head register. The pop selects last, between the two registers' next
  // values, and the data bits stay zero.
  always_comb begin
    head_d = out_pop ? reg_item_d[!read_sel_q] : reg_item_d[read_sel_q];
    head_d.data = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= out_pop ? reg_valid_d[!read_sel_q] : reg_valid_d[read_sel_q];
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
  end

  // Reset mark. A TLP once queued before a reset of its function stays so
  // while it is queued, so the head keeps its own mark with the resets of the
  // cycle added, and a new head takes the lookup of the cycle before with the
  // same. The lookup is of the beat that a pop would bring, or of the one that
  // loads while the output is empty, so the pop only selects.
  always_comb begin
    for (int unsigned r = 0; r < 2; r++) begin
      reg_filled[r] = reg_valid_q[r] || (load && write_sel_q == 1'(r));
    end
  end

  assign next_side = read_sel_q ^ head_valid_q;
  assign next_known_o = reg_filled[next_side] && reg_item_d[next_side].rec.func_known;
  assign next_func_o = reg_item_d[next_side].rec.func;
  assign next_seq_o = reg_item_d[next_side].rec.seq;

  assign out_stale_o = head_q.rec.func_known
      && (func_in_reset_i[head_q.rec.func] || stale_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_seen_q <= 1'b0;
    end else begin
      stale_seen_q <= (head_valid_q && !out_pop) ? out_stale_o : next_stale_i;
    end
  end

  assign fifo_count = CountW'(reg_valid_q[0]) + CountW'(reg_valid_q[1]) + spill_count;

  `FDL_ASSERT(PushHasRoom, spill_push |-> fifo_in_ready)
  `FDL_ASSERT(LoadOnlyEmpty, load |-> !reg_valid_q[write_sel_q])
  `FDL_ASSERT(StoredWithinDepth,
              32'(reg_valid_q[0]) + 32'(reg_valid_q[1]) + 32'(spill_count) <= OUT_DEPTH)
  `FDL_ASSERT(RegistersInTurn, reg_valid_q[!read_sel_q] |-> reg_valid_q[read_sel_q])
  `FDL_ASSERT(HeadValidSame, head_valid_q == reg_valid_q[read_sel_q])
  `FDL_ASSERT(HeadItemSame, head_valid_q |-> out_item_o === reg_item_q[read_sel_q])
  `FDL_ASSERT(EarlyPopIsPop, out_early_pop_i |-> out_valid_o && out_ready_i)
  `FDL_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_item_o))
  `FDL_ASSERT(HeldVcStaysValid, active_q |-> rec_valid_i[vc_q])
  `FDL_ASSERT(BeatInRange, active_q |-> beat_q < tlp_num_lines(rec_i[vc_q].hdr))
  `FDL_ASSERT(GrantOnlyOnRequest, line_gnt_i |-> line_req_o)
  `FDL_ASSERT(CutShort, cur_valid && cur_rec.cut_off |-> num_lines < tlp_num_lines(cur_rec.hdr))
  `FDL_ASSERT_KNOWN(RouteKnown, !cur_valid || !$isunknown(cur_route))
  `FDL_ASSERT(HoldSingleBeat, emit && cur_hold |-> last_beat)
  `FDL_ASSERT(NothingSentInCheck, checking |-> !emit)
  `FDL_ASSERT(CheckedHeadHasLine, (checked_q & ~head_with_line) == '0)
  `FDL_ASSERT(BlockedHasNoLine,
              rec_valid_i[0] && head_blocked[0] && !rec_i[0].flr |-> head_lines[0] == 3'd0)
  // A line read frees the line, so a granted line must leave with its beat
  `FDL_ASSERT(GrantedLineSent, line_gnt_i |-> emit)
  `FDL_ASSERT(FlrNeverHeld, emit && cur_hold |-> !cur_rec.flr)
  `FDL_ASSERT(BackNeverHeld, emit && cur_hold |-> !cur_marks.held)
  // A stall, requests held or a list waiting for the total may begin after
  // the decision, which then stands. No list is picked beside the take, so
  // its room holds without the allowance for a pick.
  `FDL_ASSERT(
      CheckedStillRight,
      emit && first_beat && head_with_line[cur_vc] |-> checked_q[cur_vc] && (checked_hold_q[cur_vc] || !head_short[cur_vc]))
  `FDL_ASSERT(TakeClaimed, take_o && !take_back_o |-> claim_o)
  `FDL_ASSERT(BackWasReserved,
              emit && first_beat && cur_marks.held && !cur_marks.down
              |-> cur_marks.reserved != 2'd0)
  // The units reserved on the way back are the request's own
  `FDL_ASSERT(ReservedOwnUnits,
              emit && first_beat && cur_marks.held && cur_marks.reserved != 2'd0
              |-> cur_marks.reserved == cur_rec.unit_count)
  `FDL_ASSERT(QueuesOfTheirVcs,
              (!rec_valid_i[0] || rec_i[0].hdr.vc == 1'b0) && (!rec_valid_i[1] || rec_i[1].hdr.vc == 1'b1))
  `FDL_COVER(BothVcsWaiting, !active_q && rec_valid_i == 2'b11)
  `FDL_COVER(RequestHeld, emit && cur_hold)
  `FDL_COVER(ReadWaitsForTicket, !active_q && rec_valid_i[0] && head_blocked[0])
  `FDL_COVER(ConfigWriteHeld, emit && cur_hold && head_with_line[cur_vc])
  `FDL_COVER(FlrWaitsForTotal, rec_valid_i[0] && rec_i[0].flr && head_blocked[0])
  `FDL_COVER(FlrPastShare, take_o && take_flr_o && !fits_i[share_func_o][0])
  `FDL_COVER(HeldRequestBack, emit && cur_marks.held && !cur_hold)
  `FDL_COVER(HeldBehindHeld, emit && cur_hold && head_behind[cur_vc])
  `FDL_COVER(HeldWithRoom, emit && cur_hold && !head_short[cur_vc])
  `FDL_COVER(StalledTaken, take_o && !take_back_o && take_stalled_o)
  `FDL_COVER(StalledHeldAtHalf, emit && cur_hold && head_stalled[cur_vc] && !head_short[cur_vc]
             && !head_behind[cur_vc])
  `FDL_COVER(HeldForLists,
             emit && cur_hold && lists_ahead_i[0] && !head_short[cur_vc] && !head_behind[cur_vc])
  `FDL_COVER(HeldForListedLists,
             emit && cur_hold && !lists_ahead_i[0] && lists_ahead_i[1] && head_listed[cur_vc]
             && !head_short[cur_vc] && !head_behind[cur_vc])
  `FDL_COVER(TakeBesideReserve, take_o && !take_back_o && reserve_i)
  `FDL_COVER(ReleaseOfDown, release_o && !take_o)
  `FDL_COVER(MultiLineTlp, emit && !first_beat && last_beat)
  `FDL_COVER(CutOffDropped, emit && first_beat && cur_rec.cut_off)

endmodule
