// Held non-posted requests of the receive buffer. A request whose function has
// no room in its completion share waits here, in a linked list of header slots
// per function, and comes back to the tail of its VC's non-posted queue once
// its function has room again. A round robin over the functions picks one
// list a cycle, the next cycle looks up its head slot, and the cycle after
// that links the slot back into the queue. Entries that a link down met come
// back whatever the room and are dropped there.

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

    // Functions with room for one more request to come back, in the next cycle
    input logic [NUM_FUNCTIONS-1:0] release_room_i,

    // A request coming back takes a new record number
    output logic                            renumber_o,
    output logic [     fdl_pkg::FUNC_W-1:0] renumber_func_o,
    input  logic [fdl_rx_pkg::RX_SEQ_W-1:0] renumber_seq_i,

    // A request coming back that will need room, for the share counts
    output logic                       coming_o,
    output logic [fdl_pkg::FUNC_W-1:0] coming_func_o,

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

  // Per slot. The word is the link to the next slot of the list while the slot
  // is held, and the slot's new record number once it has come back.
  logic [RX_SEQ_W-1:0] word_q[RX_HDR_CREDITS];
  logic [RX_HDR_CREDITS-1:0] vc_q;
  logic [RX_HDR_CREDITS-1:0] held_q;
  logic [RX_HDR_CREDITS-1:0] down_q;
  logic [RX_HDR_CREDITS-1:0] reset_q;

  // Per list, with the number of entries at its head that a link down or a
  // reset of the function met
  logic [RX_SLOT_W-1:0] head_q[NUM_FUNCTIONS];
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
  // Pick. A list with down entries at its head comes back whatever the room.
  // Which lists may be picked is registered, so the round robin starts from
  // flops, and the picked list's head slot is registered with the pick.

  logic [NUM_FUNCTIONS-1:0] in_reset_q;
  logic look_q;
  logic look_bounce_q;
  logic [FUNC_W-1:0] look_func_q;
  logic [RX_SLOT_W-1:0] look_slot_q;
  logic look_vc_q;
  logic look_down_q;
  logic look_reset_q;

  logic [NUM_FUNCTIONS-1:0] eligible_q;
  logic [NUM_FUNCTIONS-1:0] eligible_d;
  logic [LenW-1:0] down_count_d[NUM_FUNCTIONS];
  logic [LenW-1:0] reset_count_d[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0] grant;
  logic [FUNC_W-1:0] grant_func;
  logic grant_valid;
  logic [NUM_FUNCTIONS-1:0] pick;
  logic pick_valid;

  fdl_rr_arb #(
      .N(NUM_FUNCTIONS)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible_q),
      .advance_i  (!bounce),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_func),
      .gnt_valid_o(grant_valid)
  );

  // A bounced request takes the lookup stage instead of a pick
  assign pick = bounce ? '0 : grant;
  assign pick_valid = grant_valid && !bounce;

  // Whether the head of each list was marked when it was picked is kept for a
  // cycle and looked up with the list's number, which keeps it off the grant
  logic [NUM_FUNCTIONS-1:0] head_down_q;
  logic [NUM_FUNCTIONS-1:0] head_reset_q;

  // List lengths and stale counts. The list only grows at its tail, so a link
  // down or a cycle of a reset marks the entries that are in it now.
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      len_d[f] = len_q[f] - LenW'(pick[f]) + LenW'(join_list && append_func_q == FUNC_W'(f));
    end
  end

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_list
    always_comb begin
      down_count_d[f] = down_count_q[f];
      if (link_down_i) begin
        down_count_d[f] = len_d[f];
      end else if (pick[f] && down_count_q[f] != '0) begin
        down_count_d[f] = down_count_q[f] - 1'b1;
      end
      reset_count_d[f] = reset_count_q[f];
      if (func_in_reset_i[f]) begin
        reset_count_d[f] = len_d[f];
      end else if (pick[f] && reset_count_q[f] != '0) begin
        reset_count_d[f] = reset_count_q[f] - 1'b1;
      end
      // A list is not picked in the cycle after its pick, when its head has
      // not moved on yet. A link down makes every entry down, so it joins the
      // eligibility on its own, late.
      eligible_d[f] = len_d[f] != '0 && !pick[f]
          && (link_down_i || down_count_q[f] != '0 || release_room_i[f]);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        len_q[f]         <= '0;
        down_count_q[f]  <= '0;
        reset_count_q[f] <= '0;
        eligible_q[f]    <= 1'b0;
      end else begin
        len_q[f]         <= len_d[f];
        down_count_q[f]  <= down_count_d[f];
        reset_count_q[f] <= reset_count_d[f];
        eligible_q[f]    <= eligible_d[f];
      end
    end

    `FDL_ASSERT(StaleWithinLength, down_count_q[f] <= len_q[f] && reset_count_q[f] <= len_q[f])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= 1'b0;
    end else begin
      look_q <= pick_valid || bounce;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q   <= '0;
      head_down_q  <= '0;
      head_reset_q <= '0;
    end else begin
      in_reset_q <= func_in_reset_i;
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        head_down_q[f]  <= down_count_q[f] != '0;
        head_reset_q[f] <= reset_count_q[f] != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    look_bounce_q <= bounce;
    look_func_q   <= bounce ? append_func_q : grant_func;
    look_slot_q   <= bounce ? append_slot_q : head_q[grant_func];
    look_vc_q     <= append_vc_q;
    look_down_q   <= bounce || link_down_i;
    look_reset_q  <= bounce && append_reset_q;
  end

  // ---------------------------------------------------------------------------
  // Lookup of the picked list's head, and the list's new head

  logic [RX_SLOT_W-1:0] look_slot;
  logic [RX_SLOT_W-1:0] look_next;
  logic look_vc;
  logic look_down;
  logic look_reset;
  logic look_list;

  assign look_list = look_q && !look_bounce_q;
  assign look_slot = look_slot_q;
  assign look_next = word_q[look_slot][RX_SLOT_W-1:0];
  assign look_vc = look_bounce_q ? look_vc_q : vc_q[look_slot];
  assign look_down = look_down_q || link_down_i || (look_list && head_down_q[look_func_q]);
  // A reset in the cycle of the pick is taken from a register here as well
  assign look_reset = look_reset_q || reset_q[look_slot] || func_in_reset_i[look_func_q]
      || in_reset_q[look_func_q] || (look_list && head_reset_q[look_func_q]);

  assign renumber_o = look_q;
  assign renumber_func_o = look_func_q;

  // An append to an empty list sets its head. A list that still has entries
  // after the pick moves its head on, and an append to it only links the tail.
  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_ends
    logic join_here;
    assign join_here = join_list && append_func_q == FUNC_W'(f);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[f] <= '0;
        tail_q[f] <= '0;
      end else begin
        if (join_here && len_q[f] == '0) begin
          head_q[f] <= append_slot_q;
        end else if (look_list && look_func_q == FUNC_W'(f) && len_q[f] != '0) begin
          head_q[f] <= look_next;
        end
        if (join_here) begin
          tail_q[f] <= append_slot_q;
        end
      end
    end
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
          word_q[s] <= RX_SEQ_W'(append_slot_q);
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

  // The share counts learn of a request that needs room as it is enqueued,
  // from registers, which keeps the link-down input off their sums. The
  // counts then lag the pick by two cycles, and a list picked in the cycle
  // after may bring back one request that is held again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_o   <= 1'b0;
      coming_o <= 1'b0;
    end else begin
      back_o   <= look_q;
      coming_o <= look_q && !look_down;
    end
  end

  always_ff @(posedge clk_i) begin
    back_vc_o     <= look_vc;
    back_slot_o   <= look_slot;
    coming_func_o <= look_func_q;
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
  `FDL_ASSERT(JoinKnown, join_list |-> !$isunknown({append_slot_q, append_func_q}))
  `FDL_ASSERT_KNOWN(BackKnown, back_o)
  `FDL_COVER(BackForRoom, look_list && !look_down)
  `FDL_COVER(BackForLinkDown, look_list && look_down)
  `FDL_COVER(Bounced, bounce)
  `FDL_COVER(BackAfterReset, look_list && look_reset && !func_in_reset_i[look_func_q])

endmodule
