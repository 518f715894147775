// Posted retirement window: counts posted TLPs of each VC finished in order.
// Every dispatched posted TLP takes the next slot of its VC; a memory write
// stays open until its write response, anything else is finished at once.
// The retired count moves over finished slots, up to two a cycle.

`include "fdl_assert.svh"

module fdl_rx_retire
  import fdl_pkg::*;
  import fdl_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch of a posted TLP
    input  logic                             append_i,
    input  logic                             append_vc_i,
    input  logic                             append_done_i,
    output logic [NUM_VCS-1:0][RETIRE_W-1:0] tail_slot_o,
    output logic [NUM_VCS-1:0]               full_o,

    // Write response
    input mgr_retire_t finish_i,

    output logic [NUM_VCS-1:0][TICKET_W-1:0] p_retired_o
);

  logic [NUM_VCS-1:0][TICKET_W-1:0] appended_q, appended_d;
  logic [NUM_VCS-1:0][TICKET_W-1:0] retired_q, retired_d;

  // A done bit is set only inside the window and cleared when its slot
  // retires, so a set bit also marks the slot open and no open bits are kept.
  // That leaves the late append with a single bit array to write.
  logic [NUM_VCS-1:0][RETIRE_DEPTH-1:0] done_q, done_d;

  // Occupancy is kept in its own register, so that the full flag needs no
  // subtraction in front of the dispatch that it gates
  logic [NUM_VCS-1:0][RETIRE_W:0] occupancy_q, occupancy_d;

  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_vc
    logic [RETIRE_W-1:0] head_slot;
    logic [RETIRE_W-1:0] tail_slot;
    logic [RETIRE_DEPTH-1:0] finished;
    logic [RETIRE_DEPTH-1:0] finished_next;
    logic [RETIRE_DEPTH-1:0] head_onehot;
    logic [RETIRE_DEPTH-1:0] tail_onehot;
    logic [RETIRE_DEPTH-1:0] retire_mask;
    logic advance_one;
    logic advance_two;
    logic append_here;
    logic [RETIRE_W:0] occupancy_plus;
    logic [RETIRE_W:0] occupancy_minus;
    logic [RETIRE_W:0] occupancy_minus_two;
    logic [RETIRE_W:0] occupancy_down;
    logic [RETIRE_W:0] occupancy_stay;
    logic [RETIRE_W-1:0] finish_offset;
    logic [RETIRE_W-1:0] tail_offset;

    assign full_o[v] = occupancy_q[v][RETIRE_W];
    assign tail_slot_o[v] = tail_slot;
    assign p_retired_o[v] = retired_q[v];

    // Head and the slot after it
    // The second slot is read from a rotated copy of the finished vector with
    // the same index, so that no adder sits in front of the 64-way mux.
    assign head_slot = retired_q[v][RETIRE_W-1:0];
    assign tail_slot = appended_q[v][RETIRE_W-1:0];
    assign finished = done_q[v];
    assign finished_next = {finished[0], finished[RETIRE_DEPTH-1:1]};
    assign advance_one = finished[head_slot];
    assign advance_two = advance_one && finished_next[head_slot];

    // Each slot decides its own clearing from its neighbour, without the mux
    assign head_onehot = RETIRE_DEPTH'(1) << head_slot;
    assign tail_onehot = RETIRE_DEPTH'(1) << tail_slot;
    assign retire_mask = (head_onehot & finished)
        | ({head_onehot[RETIRE_DEPTH-2:0], head_onehot[RETIRE_DEPTH-1]}
        & {finished[RETIRE_DEPTH-2:0], finished[RETIRE_DEPTH-1]} & finished);

    assign append_here = append_i && append_vc_i == 1'(v);

    // Occupancy candidates
    assign occupancy_plus = occupancy_q[v] + (RETIRE_W + 1)'(1);
    assign occupancy_minus = occupancy_q[v] - (RETIRE_W + 1)'(1);
    assign occupancy_minus_two = occupancy_q[v] - (RETIRE_W + 1)'(2);
    assign occupancy_down = advance_two ? occupancy_minus_two :
        advance_one ? occupancy_minus : occupancy_q[v];
    assign occupancy_stay = advance_two ? occupancy_minus :
        advance_one ? occupancy_q[v] : occupancy_plus;

    always_comb begin
      done_d[v] = done_q[v] & ~retire_mask;

      // Retired count
      // Every candidate sum is formed from registers and the advance only
      // selects one, which keeps the carry chain off the mux path.
      if (advance_two) begin
        retired_d[v] = retired_q[v] + TICKET_W'(2);
      end else if (advance_one) begin
        retired_d[v] = retired_q[v] + TICKET_W'(1);
      end else begin
        retired_d[v] = retired_q[v];
      end

      if (finish_i.valid && finish_i.vc == 1'(v)) begin
        done_d[v][finish_i.slot] = 1'b1;
      end

      // Append
      // A slot that is not finished at once keeps its cleared done bit.
      appended_d[v] = appended_q[v];
      if (append_here) begin
        appended_d[v] = appended_q[v] + 1'b1;
        if (append_done_i) begin
          done_d[v] = done_d[v] | tail_onehot;
        end
      end

      // Occupancy
      // The append comes late from the dispatch decision, so it only picks
      // between two sums that were chosen by the advance before it.
      if (append_here) begin
        occupancy_d[v] = occupancy_stay;
      end else begin
        occupancy_d[v] = occupancy_down;
      end
    end

    // Window positions for the checks
    assign finish_offset = finish_i.slot - head_slot;
    assign tail_offset = tail_slot - head_slot;

    `FDL_ASSERT(NoAppendWhenFull, append_i && append_vc_i == 1'(v) |-> !full_o[v])
    `FDL_ASSERT(FinishOpenSlot,
                finish_i.valid && finish_i.vc == 1'(v) |->
                {1'b0, finish_offset} < occupancy_q[v] && !done_q[v][finish_i.slot])
    `FDL_ASSERT(FreeSlotsNotDone,
                tail_offset == occupancy_q[v][RETIRE_W-1:0]
                && (occupancy_q[v][RETIRE_W] || !done_q[v][tail_slot]))
    `FDL_ASSERT(RetiredBehindAppended, appended_q[v] - retired_q[v] <= TICKET_W'(RETIRE_DEPTH))
    `FDL_ASSERT(OccupancyMatches, TICKET_W'(occupancy_q[v]) == appended_q[v] - retired_q[v])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      appended_q  <= '0;
      retired_q   <= '0;
      done_q      <= '0;
      occupancy_q <= '0;
    end else begin
      appended_q  <= appended_d;
      retired_q   <= retired_d;
      done_q      <= done_d;
      occupancy_q <= occupancy_d;
    end
  end

endmodule
