// Held non-posted requests of the receive buffer. A held request waits here,
// in a linked list of header slots per function, and comes back to the tail
// of its VC's non-posted queue once three units fit in its function's share
// and its head's function and VC are not stalled. A round robin over the
// functions picks one list a cycle, the next cycle looks up its head slot and
// reserves its units, and the cycle after that links the slot back into the
// queue. Entries that a link down met come back whatever the room and are
// dropped there.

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

    // Room after this cycle's updates: functions with three units in the share
    // or in the reserve part, and whether three units fit in the busy total or
    // in the total besides the engine's take of this cycle
    input logic [NUM_FUNCTIONS-1:0] release_busy_i,
    input logic [NUM_FUNCTIONS-1:0] release_idle_i,
    input logic                     release_busy_total_i,
    input logic                     release_total_i,

    // Stalled functions, and a checked take that keeps every list back
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,
    input logic                                      block_i,

    // A list picked in this cycle, the reservation of the request picked in
    // the cycle before, and a reservation given up because a link down met it
    output logic                       pick_o,
    output logic                       reserve_o,
    output logic [fdl_pkg::FUNC_W-1:0] reserve_func_o,
    output logic                       cancel_o,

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


  localparam int unsigned LenW = $clog2(RX_HDR_CREDITS + 1);

  if (RX_SEQ_W != RX_SLOT_W + 1) begin : gen_word_check
    $error("fdl_rx_held: a slot's word must be a link and the next slot's VC");
  end

  // Per slot. The word is the link to the next slot of the list, with that
  // slot's VC on top, while the slot is held, and the slot's new record number
  // once it has come back.
  logic [RX_SEQ_W-1:0] word_q[RX_HDR_CREDITS];
  logic [RX_HDR_CREDITS-1:0] vc_q;
  logic [RX_HDR_CREDITS-1:0] held_q;
  logic [RX_HDR_CREDITS-1:0] down_q;
  logic [RX_HDR_CREDITS-1:0] reset_q;

  // Per list, with the number of entries at its head that a link down or a
  // reset of the function met
  logic [RX_SLOT_W-1:0] head_q[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0] head_vc_q;
  logic [NUM_FUNCTIONS-1:0] head_vc_d;
  logic [RX_SLOT_W-1:0] tail_q[NUM_FUNCTIONS];
  logic [LenW-1:0] len_q[NUM_FUNCTIONS];
  logic [LenW-1:0] len_d[NUM_FUNCTIONS];
  logic [LenW-1:0] down_count_q[NUM_FUNCTIONS];
  logic [LenW-1:0] reset_count_q[NUM_FUNCTIONS];

  // ---------------------------------------------------------------------------
  // Appends, registered on entry

  logic append_q;
  logic append_down_q;
  logic append_reset_q;
  logic [RX_SLOT_W-1:0] append_slot_q;
  logic [FUNC_W-1:0] append_func_q;
  logic append_vc_q;
  logic bounce;
  logic join_list;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_q <= 1'b0;
    end else begin
      append_q <= append_i;
    end
  end

  always_ff @(posedge clk_i) begin
    append_down_q  <= append_down_i;
    append_reset_q <= append_reset_i;
    append_slot_q  <= append_slot_i;
    append_func_q  <= append_func_i;
    append_vc_q    <= append_vc_i;
  end

  assign bounce = append_q && append_down_q;
  assign join_list = append_q && !append_down_q;

  // ---------------------------------------------------------------------------
  // Pick. A list with down entries at its head comes back whatever the room
  // and the stall. Which lists may be picked by each rule is registered, and
  // so is whether the rule's total has room, with the engine's take that the
  // counts do not hold yet. The round robin thus starts from flops behind a
  // gate or two. The picked list's head slot is registered with the pick.

  logic [NUM_FUNCTIONS-1:0] in_reset_q;
  logic look_q;
  logic look_bounce_q;
  logic [FUNC_W-1:0] look_func_q;
  logic [RX_SLOT_W-1:0] look_slot_q;
  logic look_vc_q;
  logic look_down_q;
  logic look_reset_q;

  logic [NUM_FUNCTIONS-1:0] down_ready_q, down_ready_d;
  logic [NUM_FUNCTIONS-1:0] busy_ready_q, busy_ready_d;
  logic [NUM_FUNCTIONS-1:0] idle_ready_q, idle_ready_d;
  logic busy_total_q;
  logic total_q;
  logic down_open;
  logic busy_open;
  logic idle_open;
  logic [NUM_FUNCTIONS-1:0] eligible;
  logic [LenW-1:0] down_count_d[NUM_FUNCTIONS];
  logic [LenW-1:0] reset_count_d[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0] grant;
  logic [FUNC_W-1:0] grant_func;
  logic grant_valid;
  logic [NUM_FUNCTIONS-1:0] pick;
  logic pick_valid;

  assign down_open = !block_i;
  assign busy_open = busy_total_q && !block_i;
  assign idle_open = total_q && !block_i;
  assign eligible = (down_ready_q & {NUM_FUNCTIONS{down_open}})
      | (busy_ready_q & {NUM_FUNCTIONS{busy_open}}) | (idle_ready_q & {NUM_FUNCTIONS{idle_open}});

  fdl_rr_arb #(
      .N(NUM_FUNCTIONS)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (!bounce),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_func),
      .gnt_valid_o(grant_valid)
  );

  // The picked list's head slot is selected by the grant bits themselves,
  // which keeps the grant's encoder off the path into the lookup register
  logic [RX_SLOT_W-1:0] pick_head;

  always_comb begin
    pick_head = '0;
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      pick_head |= {RX_SLOT_W{grant[f]}} & head_q[f];
    end
  end

  // A bounced request takes the lookup stage instead of a pick. Whether a list
  // is picked is formed beside the arbiter, for the share counts.
  assign pick = bounce ? '0 : grant;
  assign pick_valid = grant_valid && !bounce;
  assign pick_o = !bounce && ((down_open && down_ready_q != '0) || (busy_open && busy_ready_q != '0)
      || (idle_open && idle_ready_q != '0));

  // Whether the head of each list was marked when it was picked is kept for a
  // cycle. The reset mark is looked up with the list's number, which keeps it
  // off the grant. A list that may be picked has a head marked down exactly
  // when it is ready for that reason, so that mark comes with the grant, which
  // keeps a lookup off the reservation.
  logic look_head_down_q;
  logic [NUM_FUNCTIONS-1:0] head_reset_q;

  // List lengths and stale counts. The list only grows at its tail, so a link
  // down or a cycle of a reset marks the entries that are in it now. Each is
  // formed with and without a pick, and the pick selects last.
  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_list
    logic [LenW-1:0] len_kept;
    logic [LenW-1:0] len_picked;
    logic [LenW-1:0] down_kept;
    logic [LenW-1:0] down_picked;
    logic [LenW-1:0] reset_kept;
    logic [LenW-1:0] reset_picked;
    logic listed_next;
    logic ready_next;

    always_comb begin
      len_kept = len_q[f] + LenW'(join_list && append_func_q == FUNC_W'(f));
      len_picked = len_kept - LenW'(1);
      len_d[f] = pick[f] ? len_picked : len_kept;
      down_kept = link_down_i ? len_kept : down_count_q[f];
      down_picked = link_down_i ? len_picked
          : (down_count_q[f] != '0) ? down_count_q[f] - LenW'(1) : '0;
      down_count_d[f] = pick[f] ? down_picked : down_kept;
      reset_kept = func_in_reset_i[f] ? len_kept : reset_count_q[f];
      reset_picked = func_in_reset_i[f] ? len_picked
          : (reset_count_q[f] != '0) ? reset_count_q[f] - LenW'(1) : '0;
      reset_count_d[f] = pick[f] ? reset_picked : reset_kept;
      // A list is not picked in the cycle after its pick, when its head has
      // not moved on yet, so the pick only gates the result and its length
      // need not wait for the pick. A link down makes every entry down, so it
      // joins the eligibility on its own, late.
      listed_next = len_q[f] != '0 || (join_list && append_func_q == FUNC_W'(f));
      ready_next = listed_next && !pick[f];
      down_ready_d[f] = ready_next && (link_down_i || down_count_q[f] != '0);
      busy_ready_d[f] = ready_next && !posted_stall_i[head_vc_d[f]][f] && release_busy_i[f];
      idle_ready_d[f] = ready_next && !posted_stall_i[head_vc_d[f]][f] && release_idle_i[f];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        len_q[f]         <= '0;
        down_count_q[f]  <= '0;
        reset_count_q[f] <= '0;
        down_ready_q[f]  <= 1'b0;
        busy_ready_q[f]  <= 1'b0;
        idle_ready_q[f]  <= 1'b0;
      end else begin
        len_q[f]         <= len_d[f];
        down_count_q[f]  <= down_count_d[f];
        reset_count_q[f] <= reset_count_d[f];
        down_ready_q[f]  <= down_ready_d[f];
        busy_ready_q[f]  <= busy_ready_d[f];
        idle_ready_q[f]  <= idle_ready_d[f];
      end
    end

    `FDL_ASSERT(StaleWithinLength, down_count_q[f] <= len_q[f] && reset_count_q[f] <= len_q[f])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q       <= 1'b0;
      busy_total_q <= 1'b0;
      total_q      <= 1'b0;
    end else begin
      look_q       <= pick_valid || bounce;
      busy_total_q <= release_busy_total_i;
      total_q      <= release_total_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q       <= '0;
      look_head_down_q <= 1'b0;
      head_reset_q     <= '0;
    end else begin
      in_reset_q       <= func_in_reset_i;
      look_head_down_q <= (pick & down_ready_q) != '0;
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        head_reset_q[f] <= reset_count_q[f] != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    look_bounce_q <= bounce;
    look_func_q   <= bounce ? append_func_q : grant_func;
    look_slot_q   <= bounce ? append_slot_q : pick_head;
    look_vc_q     <= append_vc_q;
    look_down_q   <= bounce || link_down_i;
    look_reset_q  <= bounce && append_reset_q;
  end

  // ---------------------------------------------------------------------------
  // Lookup of the picked list's head, and the list's new head

  logic [RX_SLOT_W-1:0] look_slot;
  logic [RX_SLOT_W-1:0] look_next;
  logic look_next_vc;
  logic look_vc;
  logic look_down;
  logic look_reset;
  logic look_list;

  assign look_list = look_q && !look_bounce_q;
  assign look_slot = look_slot_q;
  assign look_next = word_q[look_slot][RX_SLOT_W-1:0];
  assign look_next_vc = word_q[look_slot][RX_SLOT_W];
  assign look_vc = look_bounce_q ? look_vc_q : vc_q[look_slot];
  assign look_down = look_down_q || link_down_i || (look_list && look_head_down_q);
  // A reset in the cycle of the pick is taken from a register here as well
  assign look_reset = look_reset_q || reset_q[look_slot] || func_in_reset_i[look_func_q]
      || in_reset_q[look_func_q] || (look_list && head_reset_q[look_func_q]);

  assign renumber_o = look_q;
  assign renumber_func_o = look_func_q;

  // A request that its pick did not find down reserves its three units now,
  // which the counts hold from the next cycle. A link down that marks it here
  // gives them up again, from a register, to keep the link-down input off the
  // counts' sums.
  assign reserve_o = look_list && !look_down_q && !look_head_down_q;
  assign reserve_func_o = look_func_q;
  assign cancel_o = reserve_o && link_down_i;

  // An append to an empty list sets its head. A list that still has entries
  // after the pick moves its head on, and an append to it only links the tail.
  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_ends
    logic join_here;
    logic head_set;
    logic head_moves;
    assign join_here = join_list && append_func_q == FUNC_W'(f);
    assign head_set = join_here && len_q[f] == '0;
    assign head_moves = look_list && look_func_q == FUNC_W'(f) && len_q[f] != '0;

    always_comb begin
      head_vc_d[f] = head_vc_q[f];
      if (head_set) begin
        head_vc_d[f] = append_vc_q;
      end else if (head_moves) begin
        head_vc_d[f] = look_next_vc;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[f]    <= '0;
        head_vc_q[f] <= 1'b0;
        tail_q[f]    <= '0;
      end else begin
        head_vc_q[f] <= head_vc_d[f];
        if (head_set) begin
          head_q[f] <= append_slot_q;
        end else if (head_moves) begin
          head_q[f] <= look_next;
        end
        if (join_here) begin
          tail_q[f] <= append_slot_q;
        end
      end
    end

    `FDL_ASSERT(HeadVcIsHeadSlot, len_q[f] != '0 && !(look_list && look_func_q == FUNC_W'(f))
                                  |-> head_vc_q[f] == vc_q[head_q[f]])
  end

  // ---------------------------------------------------------------------------
  // Slot state

  logic link_valid;
  logic [RX_SLOT_W-1:0] link_slot;
  logic free_q;
  logic [RX_SLOT_W-1:0] free_slot_q;

  assign link_valid = join_list && len_q[append_func_q] != '0;
  assign link_slot  = tail_q[append_func_q];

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
        word_q[s]  <= renumber_seq_i;
        down_q[s]  <= look_down;
        reset_q[s] <= look_reset;
      end else begin
        if (link_valid && link_slot == RX_SLOT_W'(s)) begin
          word_q[s] <= {append_vc_q, append_slot_q};
        end
        if (join_here) begin
          vc_q[s]    <= append_vc_q;
          reset_q[s] <= append_reset_q;
        end
      end
    end
  end

  // The marks of a slot that never came back are not written, so they count only with its
  // held bit
  assign read_marks_o = '{
          held: held_q[read_slot_i],
          down: held_q[read_slot_i] && down_q[read_slot_i],
          reset: held_q[read_slot_i] && reset_q[read_slot_i]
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
    back_vc_o   <= look_vc;
    back_slot_o <= look_slot;
  end

  // ---------------------------------------------------------------------------
  // Checks

`ifndef SYNTHESIS
  logic [RX_HDR_CREDITS-1:0] listed_q;
  int unsigned listed_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      if (join_list) listed_q[append_slot_q] <= 1'b1;
      if (look_list) listed_q[look_slot] <= 1'b0;
    end
  end

  always_comb begin
    listed_total = 0;
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      listed_total += int'(len_q[f]);
    end
  end

  `FDL_ASSERT(JoinNotListed, join_list |-> !listed_q[append_slot_q])
  `FDL_ASSERT(LookListed, look_list |-> listed_q[look_slot])
  `FDL_ASSERT(BounceNotListed, bounce |-> !listed_q[append_slot_q])
  // A length drops at the pick, a cycle before its head is looked up
  `FDL_ASSERT(LengthsMatchListed, listed_total + int'(look_list) == $countones(listed_q))
  `FDL_ASSERT(FreeNotListed, free_q |-> !listed_q[free_slot_q])
`endif

  `FDL_ASSERT(PickHasEntry, pick_valid |-> len_q[grant_func] != '0)
  `FDL_ASSERT(PickSeen, pick_o == pick_valid)
  `FDL_ASSERT(PickHeadSlot, pick_valid |-> pick_head == head_q[grant_func])
  `FDL_ASSERT(PickDownIsHeadDown,
              pick_valid |-> down_ready_q[grant_func] == (down_count_q[grant_func] != '0))
  `FDL_ASSERT(NoPickWhileBlocked, block_i |-> !pick_valid)
  // A request that came back is never held again, so never appended again
  `FDL_ASSERT(AppendNotBack, append_q |-> !held_q[append_slot_q])

`ifndef SYNTHESIS
  // The pick's bits were formed from the stall bits of the cycle before
  fdl_pkg::func_vec_t [NUM_VCS-1:0] stall_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_seen_q <= '0;
    end else begin
      stall_seen_q <= posted_stall_i;
    end
  end

  `FDL_ASSERT(StalledHeadNotPicked,
              pick_valid && !down_ready_q[grant_func]
              |-> !stall_seen_q[head_vc_q[grant_func]][grant_func])
`endif

  `FDL_ASSERT(JoinKnown, join_list |-> !$isunknown({append_slot_q, append_func_q}))
  `FDL_ASSERT_KNOWN(BackKnown, back_o)
  `FDL_COVER(BackForRoom, look_list && !look_down)
  `FDL_COVER(BackForLinkDown, look_list && look_down)
  `FDL_COVER(Bounced, bounce)
  `FDL_COVER(BackAfterReset, look_list && look_reset && !func_in_reset_i[look_func_q])
  `FDL_COVER(BackFromReserve, pick_valid && !down_ready_q[grant_func] && !busy_ready_q[grant_func])
  `FDL_COVER(ReserveCancelled, cancel_o)
  `FDL_COVER(HeadStalled, len_q[0] != '0 && posted_stall_i[head_vc_q[0]][0])

endmodule
