// Held non-posted requests of the receive buffer. A held request waits here,
// in a linked list of header slots per function and VC, and comes back to the
// tail of its VC's non-posted queue once its own units fit in its function's
// share and in the total and the list's function and VC are not stalled. A
// list with posted TLPs listed on its function and VC needs room in the
// smaller total. A
// round robin over the lists picks one a cycle, the next cycle looks up its
// head slot and reserves its units, and the cycle after that links the slot
// back into the queue. Entries that a link down met come back whatever the
// room and are dropped there.

`include "fdl_assert.svh"

module fdl_rx_held #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     link_down_i,
    input logic [NUM_FUNCTIONS-1:0] func_in_reset_i,

    // Held request from the dispatch, with the staleness it found. One that a
    // link down met is sent straight back.
    input logic                             append_i,
    input logic                             append_down_i,
    input logic                             append_reset_i,
    input logic [fdl_rx_pkg::RX_SLOT_W-1:0] append_slot_i,
    input logic [      fdl_pkg::FUNC_W-1:0] append_func_i,
    input logic                             append_vc_i,
    input logic [                      1:0] append_units_i,

    // Room after this cycle's updates, for a pick in the next cycle: in
    // each function's share for one to six units, and in the total for one,
    // two and three units with the largest head of its kind below, for each
    // number of units of the engine's new request, for lists without and with
    // posted TLPs listed, without and with a pick in this cycle. Also whether
    // the largest head of each kind does not fit in its total.
    input  logic [NUM_FUNCTIONS-1:0][5:0] share_fit_i,
    input  logic [3:0][1:0][1:0][2:0]     total_room_i,
    input  logic [                 1:0] total_wait_i,
    // The engine's new request at its head, whose units the room allows for
    // whether it is taken or not
    input  logic                       claim_i,
    input  logic [                1:0] claim_units_i,
    input  logic [fdl_pkg::FUNC_W-1:0] claim_func_i,
    // The units of the largest head among the lists that have room in their
    // function's share and are not stalled, none if zero, for each kind
    output logic [                 1:0][1:0] largest_o,

    // Stalled functions, those with posted TLPs listed, and a checked take
    // that keeps every list back
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_listed_i,
    input logic                                      block_i,

    // A list picked in this cycle, and the reservation of the request picked
    // in the cycle before, with its function also as one bit per function
    output logic                       pick_o,
    output logic                       reserve_o,
    output logic [fdl_pkg::FUNC_W-1:0] reserve_func_o,
    output logic [  NUM_FUNCTIONS-1:0] reserve_funcs_o,
    output logic [                1:0] reserve_units_o,

    // For the engine: functions that may have a list picked in this cycle,
    // any list that may, and a list of each kind that waits for room in its
    // total alone
    output logic [NUM_FUNCTIONS-1:0] func_ready_o,
    output logic                     lists_ready_o,
    output logic [              1:0] lists_ahead_o,

    // A request coming back takes a new record number
    output logic                            renumber_o,
    output logic [     fdl_pkg::FUNC_W-1:0] renumber_func_o,
    input  logic [fdl_rx_pkg::RX_SEQ_W-1:0] renumber_seq_i,

    // Slot going back to the tail of its VC's non-posted queue
    output logic                             back_o,
    output logic                             back_vc_o,
    output logic [fdl_rx_pkg::RX_SLOT_W-1:0] back_slot_o,

    // Marks and number of a slot that the header store reads
    input  logic                  [fdl_rx_pkg::RX_SLOT_W-1:0] read_slot_i,
    output fdl_rx_pkg::rx_marks_t                             read_marks_o,
    output logic                  [ fdl_rx_pkg::RX_SEQ_W-1:0] read_seq_o,

    // Slot freed by the non-posted engine
    input logic                             free_i,
    input logic [fdl_rx_pkg::RX_SLOT_W-1:0] free_slot_i
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  // List l holds the requests of function l % NUM_FUNCTIONS on VC l / NUM_FUNCTIONS
  localparam int unsigned NumLists = NUM_VCS * NUM_FUNCTIONS;
  localparam int unsigned ListW = $clog2(NumLists);
  localparam int unsigned LenW = $clog2(RX_HDR_CREDITS + 1);
  localparam int unsigned PickGroup = 16;

  if (RX_SEQ_W < RX_SLOT_W) begin : gen_word_check
    $error("fdl_rx_held: a slot's word must hold a link");
  end

  if (NUM_FUNCTIONS != 1 << FUNC_W || NumLists % PickGroup != 0) begin : gen_list_check
    $error("fdl_rx_held: a list's number must be its VC above its function");
  end

  // Per slot. The word is the link to the next slot of the list while the
  // slot is held, and the slot's new record number once it has come back.
  logic [RX_SEQ_W-1:0] word_q[RX_HDR_CREDITS];
  logic [RX_HDR_CREDITS-1:0] held_q;
  logic [RX_HDR_CREDITS-1:0] down_q;
  logic [RX_HDR_CREDITS-1:0] reset_q;
  logic [1:0] reserved_q[RX_HDR_CREDITS];
  // Units of the slot that the link names, kept beside the link
  logic [1:0] next_units_q[RX_HDR_CREDITS];

  // Per list, with the number of entries at its head that a link down or a
  // reset of the function met
  logic [RX_SLOT_W-1:0] head_q[NumLists];
  logic [1:0] head_units_q[NumLists];
  logic [1:0] head_units_d[NumLists];
  logic [RX_SLOT_W-1:0] tail_q[NumLists];
  logic [LenW-1:0] len_q[NumLists];
  logic [LenW-1:0] len_d[NumLists];
  logic [LenW-1:0] down_count_q[NumLists];
  logic [LenW-1:0] reset_count_q[NumLists];

  // ---------------------------------------------------------------------------
  // Appends, registered on entry

  logic append_q;
  logic append_down_q;
  logic append_reset_q;
  logic [RX_SLOT_W-1:0] append_slot_q;
  logic [FUNC_W-1:0] append_func_q;
  logic append_vc_q;
  logic [1:0] append_units_q;
  logic [ListW-1:0] append_list;
  logic [NumLists-1:0] join_lists_q;
  logic bounce;
  logic join_list;

  // The list that an append joins is decoded before its register, which
  // keeps the decode off the paths into the lists' ready bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_q     <= 1'b0;
      join_lists_q <= '0;
    end else begin
      append_q <= append_i;
      for (int unsigned l = 0; l < NumLists; l++) begin
        join_lists_q[l] <= append_i && !append_down_i && {append_vc_i, append_func_i} == ListW'(l);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    append_down_q  <= append_down_i;
    append_reset_q <= append_reset_i;
    append_slot_q  <= append_slot_i;
    append_func_q  <= append_func_i;
    append_vc_q    <= append_vc_i;
    append_units_q <= append_units_i;
  end

  assign append_list = {append_vc_q, append_func_q};
  assign bounce = append_q && append_down_q;
  assign join_list = append_q && !append_down_q;

  // ---------------------------------------------------------------------------
  // Pick. A list with down entries at its head comes back whatever the room
  // and the stall. Which lists may be picked by each rule is registered, with
  // the room of the head's own units in the share and the total, so the round
  // robin starts from flops behind one gate. A checked take of the engine or
  // a bounce keeps the pick back only at the grant, which keeps the engine's
  // block_pick_q off the arbiter. The picked list's head slot and units are
  // registered with the pick.

  logic [NUM_FUNCTIONS-1:0] in_reset_q;
  logic look_q;
  logic look_bounce_q;
  logic [ListW-1:0] look_list_q;
  logic [NumLists-1:0] look_lists_q;
  logic [RX_SLOT_W-1:0] look_slot_q;
  logic [1:0] look_units_q;
  logic look_vc_q;
  logic look_down_q;
  logic look_reset_q;
  logic look_list;
  logic [RX_SLOT_W-1:0] look_slot;
  logic [RX_SLOT_W-1:0] look_next;
  logic [1:0] look_next_units;

  logic [NumLists-1:0] down_ready_q, down_ready_d;
  logic [NumLists-1:0] share_ready_q, share_ready_d;
  logic [NumLists-1:0][1:0][2:0] wanting;
  logic [1:0][2:0] wanting_any;
  logic [1:0][1:0] largest_q;
  logic [NUM_FUNCTIONS-1:0] func_ready_q, func_ready_d;
  logic [1:0] ahead_q;
  logic [NumLists-1:0] ready_d;
  logic [NumLists-1:0] open_d;
  logic pick_open;
  logic [NumLists-1:0] eligible;
  logic [LenW-1:0] down_count_d[NumLists];
  logic [LenW-1:0] reset_count_d[NumLists];
  logic [NumLists-1:0] grant;
  logic [ListW-1:0] grant_list;
  logic grant_valid;
  logic [NumLists-1:0] pick;
  logic [NUM_FUNCTIONS-1:0] pick_func;
  logic pick_valid;

  assign look_list = look_q && !look_bounce_q;
  assign look_slot = look_slot_q;
  assign look_next = word_q[look_slot][RX_SLOT_W-1:0];
  assign look_next_units = next_units_q[look_slot];

  assign pick_open = !bounce && !block_i;
  assign eligible = down_ready_q | share_ready_q;

  fdl_rr_arb #(
      .N    (NumLists),
      .GROUP(PickGroup)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (pick_open),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_list),
      .gnt_valid_o(grant_valid)
  );

  // The picked list's head slot and units are selected by the grant bits
  // themselves, which keeps the grant's encoder off the path into the lookup
  // registers
  logic [RX_SLOT_W-1:0] pick_head;
  logic [1:0] pick_units;

  always_comb begin
    pick_head  = '0;
    pick_units = '0;
    for (int unsigned l = 0; l < NumLists; l++) begin
      pick_head  |= {RX_SLOT_W{grant[l]}} & head_q[l];
      pick_units |= {2{grant[l]}} & head_units_q[l];
    end
  end

  // A bounced request takes the lookup stage instead of a pick. Whether a list
  // is picked is formed beside the arbiter, for the share counts.
  assign pick = grant & {NumLists{pick_open}};
  assign pick_valid = grant_valid && pick_open;
  assign pick_o = pick_open && eligible != '0;

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_pick_func
    assign pick_func[f] = pick[f] || pick[NUM_FUNCTIONS+f];
  end

  // Whether the head of each list was marked when it was picked is kept for a
  // cycle. The reset mark is looked up with the list's number, which keeps it
  // off the grant. A list that may be picked has a head marked down exactly
  // when it is ready for that reason, so that mark comes with the grant, which
  // keeps a lookup off the reservation.
  logic look_head_down_q;
  logic [NumLists-1:0] head_reset_q;

  // Room bits for one, two or three units, by the units of a list's head
  function automatic logic units_fit(logic [2:0] fits, logic [1:0] units);
    unique case (units)
      2'd1: return fits[0];
      2'd2: return fits[1];
      2'd3: return fits[2];
      default: return 1'b0;
    endcase
  endfunction

  // List lengths and stale counts. The list only grows at its tail, so a link
  // down or a cycle of a reset marks the entries that are in it now. Each is
  // formed with and without a pick, and the pick selects last.
  for (genvar l = 0; l < NumLists; l++) begin : gen_list
    localparam int unsigned Func = l % NUM_FUNCTIONS;
    localparam int unsigned Vc = l / NUM_FUNCTIONS;
    logic join_here;
    logic head_set;
    logic head_moves;
    logic [LenW-1:0] len_kept;
    logic [LenW-1:0] len_picked;
    logic [LenW-1:0] down_kept;
    logic [LenW-1:0] down_picked;
    logic [LenW-1:0] reset_kept;
    logic [LenW-1:0] reset_picked;
    logic listed_next;

    // An append to an empty list sets its head. A list that still has
    // entries after its pick moves its head on at the lookup, and an append
    // to it only links the tail.
    assign join_here = join_lists_q[l];
    assign head_set = join_here && len_q[l] == '0;
    assign head_moves = look_lists_q[l] && len_q[l] != '0;

    always_comb begin
      len_kept = len_q[l] + LenW'(join_here);
      len_picked = len_kept - LenW'(1);
      len_d[l] = pick[l] ? len_picked : len_kept;
      down_kept = link_down_i ? len_kept : down_count_q[l];
      down_picked = link_down_i ? len_picked
          : (down_count_q[l] != '0) ? down_count_q[l] - LenW'(1) : '0;
      down_count_d[l] = pick[l] ? down_picked : down_kept;
      reset_kept = func_in_reset_i[Func] ? len_kept : reset_count_q[l];
      reset_picked = func_in_reset_i[Func] ? len_picked
          : (reset_count_q[l] != '0) ? reset_count_q[l] - LenW'(1) : '0;
      reset_count_d[l] = pick[l] ? reset_picked : reset_kept;
      head_units_d[l] = head_set ? append_units_q
          : head_moves ? look_next_units : head_units_q[l];
      // Neither list of a function is picked in the cycle after a pick of
      // either. The picked list's head has not moved on yet, and the share
      // bits of the function do not hold the pick's reservation yet. The pick
      // thus only gates the result. A link down makes every entry down, so it
      // joins the eligibility on its own, late.
      listed_next = len_q[l] != '0 || join_here;
      ready_d[l] = listed_next && !pick_func[Func];
      open_d[l] = listed_next && !posted_stall_i[Vc][Func];
      down_ready_d[l] = ready_d[l] && (link_down_i || down_count_q[l] != '0);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        len_q[l]         <= '0;
        down_count_q[l]  <= '0;
        reset_count_q[l] <= '0;
        down_ready_q[l]  <= 1'b0;
        share_ready_q[l] <= 1'b0;
        head_reset_q[l]  <= 1'b0;
        head_q[l]        <= '0;
        head_units_q[l]  <= '0;
        tail_q[l]        <= '0;
      end else begin
        len_q[l]         <= len_d[l];
        down_count_q[l]  <= down_count_d[l];
        reset_count_q[l] <= reset_count_d[l];
        down_ready_q[l]  <= down_ready_d[l];
        share_ready_q[l] <= share_ready_d[l];
        head_reset_q[l]  <= reset_count_q[l] != '0;
        head_units_q[l]  <= head_units_d[l];
        if (head_set) begin
          head_q[l] <= append_slot_q;
        end else if (head_moves) begin
          head_q[l] <= look_next;
        end
        if (join_here) begin
          tail_q[l] <= append_slot_q;
        end
      end
    end

    `FDL_ASSERT(StaleWithinLength, down_count_q[l] <= len_q[l] && reset_count_q[l] <= len_q[l])
    `FDL_ASSERT(ListedHasUnits, len_q[l] != '0 |-> head_units_q[l] != '0)
  end

  // Room of each list's head, for lists that are not stalled. A list with
  // posted TLPs listed on its function and VC is checked against the smaller
  // total, and its head counts among the largest heads of that kind. The
  // room is formed for every number of units of the engine's new request,
  // with the request of this list's function or of another, and the request
  // selects last because it comes from the header store's read late in the
  // cycle. The pick of this cycle selects the room in the total before it.
  logic [1:0] claim_units;
  logic [NumLists-1:0][3:0] ready_own;
  logic [NumLists-1:0][3:0] ready_other;

  assign claim_units = claim_i ? claim_units_i : 2'd0;

  for (genvar l = 0; l < NumLists; l++) begin : gen_fit
    localparam int unsigned Func = l % NUM_FUNCTIONS;
    localparam int unsigned Vc = l / NUM_FUNCTIONS;
    logic kind;

    // A pick of the function in this cycle gates last, since it comes from
    // the round robin
    always_comb begin
      kind = posted_listed_i[Vc][Func];
      for (int unsigned t = 0; t < 4; t++) begin
        logic room;
        room = pick_o ? units_fit(total_room_i[t][1][kind], head_units_d[l])
            : units_fit(total_room_i[t][0][kind], head_units_d[l]);
        ready_own[l][t] = open_d[l] && units_fit(share_fit_i[Func][t+:3], head_units_d[l])
            && room;
        ready_other[l][t] = open_d[l] && units_fit(share_fit_i[Func][2:0], head_units_d[l])
            && room;
      end
      share_ready_d[l] = !pick_func[Func] && ((claim_func_i == FUNC_W'(Func))
          ? ready_own[l][claim_units] : ready_other[l][claim_units]);
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned k = 0; k < 3; k++) begin
          wanting[l][c][k] = open_d[l] && kind == 1'(c) && head_units_d[l] == 2'(k + 1)
              && share_fit_i[Func][k];
        end
      end
    end
  end

  // The engine allows for a pick of its request's function in the cycle of
  // its take
  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_func_ready
    logic [3:0] own;
    logic [3:0] other;

    assign own = ready_own[f] | ready_own[NUM_FUNCTIONS+f];
    assign other = ready_other[f] | ready_other[NUM_FUNCTIONS+f];
    assign func_ready_d[f] = !pick_func[f]
        && ((claim_func_i == FUNC_W'(f)) ? own[claim_units] : other[claim_units]);
  end

  // The largest head among the lists that want only room in the total, with
  // room in the share whatever the engine takes in this cycle, for each kind
  // of function. While it does not fit in the total of its kind, no list of
  // that kind is picked and the lists wait for the total in their round
  // robin's turn, since smaller heads would otherwise take every unit that
  // comes back.
  always_comb begin
    wanting_any = '0;
    for (int unsigned l = 0; l < NumLists; l++) begin
      wanting_any |= wanting[l];
    end
  end

  // The looked-up list is also kept as one bit per list, which keeps the
  // decode of its number off the heads and the reservation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q       <= 1'b0;
      look_lists_q <= '0;
      ahead_q      <= '0;
      largest_q    <= '0;
      func_ready_q <= '0;
    end else begin
      look_q       <= pick_valid || bounce;
      look_lists_q <= pick;
      ahead_q      <= total_wait_i;
      for (int unsigned c = 0; c < 2; c++) begin
        largest_q[c] <= wanting_any[c][2] ? 2'd3
            : wanting_any[c][1] ? 2'd2 : wanting_any[c][0] ? 2'd1 : 2'd0;
      end
      func_ready_q <= func_ready_d;
    end
  end

  assign func_ready_o  = func_ready_q;
  assign lists_ready_o = share_ready_q != '0;
  assign lists_ahead_o = ahead_q;
  assign largest_o     = largest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q       <= '0;
      look_head_down_q <= 1'b0;
    end else begin
      in_reset_q       <= func_in_reset_i;
      look_head_down_q <= (pick & down_ready_q) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    look_bounce_q <= bounce;
    look_list_q   <= bounce ? append_list : grant_list;
    look_slot_q   <= bounce ? append_slot_q : pick_head;
    look_units_q  <= pick_units;
    look_vc_q     <= bounce ? append_vc_q : grant_list[ListW-1];
    look_down_q   <= bounce || link_down_i;
    look_reset_q  <= bounce && append_reset_q;
  end

  // ---------------------------------------------------------------------------
  // Lookup of the picked list's head

  logic [FUNC_W-1:0] look_func;
  logic look_down;
  logic look_reset;

  assign look_func = look_list_q[FUNC_W-1:0];
  assign look_down = look_down_q || link_down_i || (look_list && look_head_down_q);
  // A reset in the cycle of the pick is taken from a register here as well
  assign look_reset = look_reset_q || reset_q[look_slot] || func_in_reset_i[look_func]
      || in_reset_q[look_func] || (look_list && head_reset_q[look_list_q]);

  assign renumber_o = look_q;
  assign renumber_func_o = look_func;

  // A request whose pick did not find it down reserves its own units now,
  // which the counts hold from the next cycle. The slot keeps them, and the
  // engine gives them back as the request leaves it, also when a link down in
  // the cycle of the pick or of this lookup marks it down.
  assign reserve_o = look_list && !look_head_down_q;
  assign reserve_func_o = look_func;
  assign reserve_units_o = look_units_q;

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_reserve_func
    assign reserve_funcs_o[f] = look_lists_q[f] || look_lists_q[NUM_FUNCTIONS+f];
  end

  // ---------------------------------------------------------------------------
  // Slot state

  logic link_valid;
  logic [RX_SLOT_W-1:0] link_slot;
  logic free_q;
  logic [RX_SLOT_W-1:0] free_slot_q;

  assign link_valid = join_list && len_q[append_list] != '0;
  assign link_slot  = tail_q[append_list];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else begin
      free_q <= free_i;
    end
  end

  always_ff @(posedge clk_i) begin
    free_slot_q <= free_slot_i;
  end

  for (genvar s = 0; s < RX_HDR_CREDITS; s++) begin : gen_slot
    logic look_here;
    logic join_here;
    assign look_here = look_q && look_slot == RX_SLOT_W'(s);
    assign join_here = join_list && append_slot_q == RX_SLOT_W'(s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[s] <= 1'b0;
      end else if (look_here) begin
        held_q[s] <= 1'b1;
      end else if (free_q && free_slot_q == RX_SLOT_W'(s)) begin
        held_q[s] <= 1'b0;
      end
    end

    // Read only while the held bit is set, or after a join wrote them
    always_ff @(posedge clk_i) begin
      if (look_here) begin
        word_q[s]     <= renumber_seq_i;
        down_q[s]     <= look_down;
        reset_q[s]    <= look_reset;
        reserved_q[s] <= reserve_o ? look_units_q : 2'd0;
      end else begin
        if (link_valid && link_slot == RX_SLOT_W'(s)) begin
          word_q[s]       <= RX_SEQ_W'(append_slot_q);
          next_units_q[s] <= append_units_q;
        end
        if (join_here) begin
          reset_q[s] <= append_reset_q;
        end
      end
    end
  end

  // The marks of a slot that never came back are not written, so they count
  // only with its held bit
  assign read_marks_o = '{
          held: held_q[read_slot_i],
          down: held_q[read_slot_i] && down_q[read_slot_i],
          reset: held_q[read_slot_i] && reset_q[read_slot_i],
          reserved: held_q[read_slot_i] ? reserved_q[read_slot_i] : 2'd0
      };
  assign read_seq_o = word_q[read_slot_i];

  // ---------------------------------------------------------------------------
  // Back into the queue

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_o <= 1'b0;
    end else begin
      back_o <= look_q;
    end
  end

  always_ff @(posedge clk_i) begin
    back_vc_o   <= look_vc_q;
    back_slot_o <= look_slot;
  end

  // ---------------------------------------------------------------------------
  // Checks

`ifndef SYNTHESIS
  logic [RX_HDR_CREDITS-1:0] listed_q;
  logic [ListW-1:0] slot_list_q[RX_HDR_CREDITS];
  logic [1:0] slot_units_q[RX_HDR_CREDITS];
  int unsigned listed_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      if (join_list) listed_q[append_slot_q] <= 1'b1;
      if (look_list) listed_q[look_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_list) begin
      slot_list_q[append_slot_q]  <= append_list;
      slot_units_q[append_slot_q] <= append_units_q;
    end
  end

  always_comb begin
    listed_total = 0;
    for (int unsigned l = 0; l < NumLists; l++) begin
      listed_total += int'(len_q[l]);
    end
  end

  `FDL_ASSERT(JoinNotListed, join_list |-> !listed_q[append_slot_q])
  `FDL_ASSERT(JoinOneList, join_lists_q == (join_list ? NumLists'(1) << append_list : '0))
  `FDL_ASSERT(LookListed, look_list |-> listed_q[look_slot])
  `FDL_ASSERT(LookOwnList, look_list |-> slot_list_q[look_slot] == look_list_q)
  `FDL_ASSERT(LookListsDecoded, look_lists_q == (look_list ? NumLists'(1) << look_list_q : '0))
  `FDL_ASSERT(ReserveOwnUnits, reserve_o |-> look_units_q == slot_units_q[look_slot])
  `FDL_ASSERT(BounceNotListed, bounce |-> !listed_q[append_slot_q])
  // A length drops at the pick, a cycle before its head is looked up
  `FDL_ASSERT(LengthsMatchListed, listed_total + int'(look_list) == $countones(listed_q))
  `FDL_ASSERT(FreeNotListed, free_q |-> !listed_q[free_slot_q])

  // The pick's bits were formed from the stall bits of the cycle before, and
  // no list of a function is picked in the cycle after a pick of either
  fdl_pkg::func_vec_t [NUM_VCS-1:0] stall_seen_q;
  logic [NUM_FUNCTIONS-1:0] picked_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_seen_q    <= '0;
      picked_before_q <= '0;
    end else begin
      stall_seen_q    <= posted_stall_i;
      picked_before_q <= pick_func;
    end
  end

  `FDL_ASSERT(StalledListNotPicked,
              pick_valid && !down_ready_q[grant_list]
              |-> !stall_seen_q[grant_list[ListW-1]][grant_list[FUNC_W-1:0]])
  `FDL_ASSERT(FunctionPickSpaced, (pick_func & picked_before_q) == '0)
  `FDL_ASSERT(ReserveMeansReady, reserve_o |-> !func_ready_q[reserve_func_o])
`endif

  `FDL_ASSERT(PickHasEntry, pick_valid |-> len_q[grant_list] != '0)
  `FDL_ASSERT(PickSeen, pick_o == pick_valid)
  `FDL_ASSERT(PickHeadSlot, pick_valid |-> pick_head == head_q[grant_list])
  `FDL_ASSERT(PickDownIsHeadDown,
              pick_valid |-> down_ready_q[grant_list] == (down_count_q[grant_list] != '0))
  `FDL_ASSERT(NoPickWhileBlocked, block_i |-> !pick_valid)
  // A request that came back is never held again, so never appended again
  `FDL_ASSERT(AppendNotBack, append_q |-> !held_q[append_slot_q])

  `FDL_ASSERT(JoinKnown, join_list |-> !$isunknown({append_slot_q, append_func_q}))
  `FDL_ASSERT(JoinOfUnits, join_list |-> append_units_q != 2'd0)
  `FDL_ASSERT_KNOWN(BackKnown, back_o)
  `FDL_COVER(BackForRoom, look_list && !look_down)
  `FDL_COVER(BackForLinkDown, look_list && look_down)
  `FDL_COVER(ReservedAndDown, reserve_o && look_down)
  `FDL_COVER(OneUnitReserved, reserve_o && reserve_units_o == 2'd1)
  `FDL_COVER(Bounced, bounce)
  `FDL_COVER(BackAfterReset, look_list && look_reset && !func_in_reset_i[look_func])
  `FDL_COVER(ListStalled, len_q[0] != '0 && posted_stall_i[0][0])
  `FDL_COVER(ListsAhead, ahead_q[0])
  `FDL_COVER(ListedListsAhead, !ahead_q[0] && ahead_q[1])
  `FDL_COVER(BothListsHeld, len_q[1] != '0 && len_q[NUM_FUNCTIONS+1] != '0)

endmodule
