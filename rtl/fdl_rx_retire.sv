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

  localparam int unsigned MaxAdvance = 2;

  logic [NUM_VCS-1:0][TICKET_W-1:0] appended_q, appended_d;
  logic [NUM_VCS-1:0][TICKET_W-1:0] retired_q, retired_d;
  logic [NUM_VCS-1:0][RETIRE_DEPTH-1:0] done_q, done_d;
  logic [NUM_VCS-1:0][RETIRE_DEPTH-1:0] open_q, open_d;

  // Occupancy is kept in its own register, so that the full flag needs no
  // subtraction in front of the dispatch that it gates
  logic [NUM_VCS-1:0][RETIRE_W:0] occupancy_q, occupancy_d;

  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_vc
    assign full_o[v] = occupancy_q[v][RETIRE_W];
    assign tail_slot_o[v] = appended_q[v][RETIRE_W-1:0];
    assign p_retired_o[v] = retired_q[v];

    always_comb begin
      logic stop;
      logic [RETIRE_W-1:0] slot;
      appended_d[v]  = appended_q[v];
      retired_d[v]   = retired_q[v];
      done_d[v]      = done_q[v];
      open_d[v]      = open_q[v];
      occupancy_d[v] = occupancy_q[v];

      // Advance over finished slots
      stop           = 1'b0;
      for (int unsigned k = 0; k < MaxAdvance; k++) begin
        slot = retired_q[v][RETIRE_W-1:0] + RETIRE_W'(k);
        if (!stop && open_q[v][slot] && done_q[v][slot]) begin
          open_d[v][slot] = 1'b0;
          done_d[v][slot] = 1'b0;
          retired_d[v]    = retired_d[v] + 1'b1;
          occupancy_d[v]  = occupancy_d[v] - 1'b1;
        end else begin
          stop = 1'b1;
        end
      end

      if (finish_i.valid && finish_i.vc == 1'(v)) begin
        done_d[v][finish_i.slot] = 1'b1;
      end

      if (append_i && append_vc_i == 1'(v)) begin
        slot = appended_q[v][RETIRE_W-1:0];
        open_d[v][slot] = 1'b1;
        done_d[v][slot] = append_done_i;
        appended_d[v] = appended_q[v] + 1'b1;
        occupancy_d[v] = occupancy_d[v] + 1'b1;
      end
    end

    `FDL_ASSERT(NoAppendWhenFull, append_i && append_vc_i == 1'(v) |-> !full_o[v])
    `FDL_ASSERT(FinishOpenSlot,
                finish_i.valid && finish_i.vc == 1'(v) |-> open_q[v][finish_i.slot]
                && !done_q[v][finish_i.slot])
    `FDL_ASSERT(RetiredBehindAppended, appended_q[v] - retired_q[v] <= TICKET_W'(RETIRE_DEPTH))
    `FDL_ASSERT(OccupancyMatches, TICKET_W'(occupancy_q[v]) == appended_q[v] - retired_q[v])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      appended_q  <= '0;
      retired_q   <= '0;
      done_q      <= '0;
      open_q      <= '0;
      occupancy_q <= '0;
    end else begin
      appended_q  <= appended_d;
      retired_q   <= retired_d;
      done_q      <= done_d;
      open_q      <= open_d;
      occupancy_q <= occupancy_d;
    end
  end

endmodule
