// Lookups of the translation cache waiting for a translation
//
// A lookup that misses waits here, indexed by its port and id, on the slot that will answer
// it or, when every slot is taken or its function holds its cap, for a slot it may take. An
// answer turns the slot's waiters into retries or failures, and a candidate register feeds
// them back into the lookup pipeline one at a time in round-robin order. A function reset,
// link down or a cleared enable bit fails its waiters without waiting for their answers.

`include "fdl_assert.svh"

module fdl_atc_waiters
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
#(
    parameter  int unsigned SLOTS   = NUM_SLOTS,
    parameter  int unsigned IDS     = 1 << ATC_ID_W,
    localparam int unsigned SlotW   = $clog2(SLOTS),
    localparam int unsigned Waiters = NUM_PORTS * IDS,
    localparam int unsigned WaiterW = $clog2(Waiters)
) (
    input logic clk_i,
    input logic rst_ni,

    // Update from the last pipeline stage
    input logic                            update_i,
    input logic              [WaiterW-1:0] update_index_i,
    input atc_waiter_state_e               update_state_i,
    input logic              [  SlotW-1:0] update_slot_i,
    input logic                            create_i,
    input logic              [ FUNC_W-1:0] create_func_i,
    input logic              [ PAGE_W-1:0] create_page_i,
    input logic                            create_write_i,

    // A slot was answered
    input logic             resolve_i,
    input logic [SlotW-1:0] resolve_slot_i,
    input logic             resolve_fail_i,

    input logic      free_slot_i,
    input func_vec_t capped_i,

    // Next waiter for the pipeline
    output logic               candidate_valid_o,
    output logic               candidate_fail_o,
    output logic               candidate_disabled_o,
    output logic [WaiterW-1:0] candidate_index_o,
    output logic [ FUNC_W-1:0] candidate_func_o,
    output logic [ PAGE_W-1:0] candidate_page_o,
    output logic               candidate_write_o,
    input  logic               candidate_take_i,

    input func_vec_t ats_enable_i,
    input func_vec_t func_in_reset_i,
    input logic      link_down_i
);

  atc_waiter_state_e state_q[Waiters];
  logic [SlotW-1:0] slot_q[Waiters];
  logic [FUNC_W-1:0] func_q[Waiters];
  logic [PAGE_W-1:0] page_q[Waiters];
  logic [Waiters-1:0] write_q;

  // Candidate pick, round robin. The request vector is registered to keep the pick off the
  // state compare, so the entry picked in the cycle before is masked out of it.
  logic candidate_valid_q;
  logic candidate_fail_q;
  logic candidate_disabled_q;
  logic [WaiterW-1:0] candidate_index_q;
  logic [Waiters-1:0] ready;
  logic [Waiters-1:0] noslot;
  logic [Waiters-1:0] may_take;
  logic [Waiters-1:0] failed;
  logic [Waiters-1:0] disabled;
  logic [Waiters-1:0] request_q;
  logic [Waiters-1:0] picked_q;
  logic [Waiters-1:0] request;
  logic [Waiters-1:0] pick_onehot;
  logic [WaiterW-1:0] pick_index;
  logic pick_valid;
  logic pick_slot_free;
  logic pick;

  always_comb begin
    for (int index = 0; index < Waiters; index++) begin
      disabled[index] = (state_q[index] == WAITER_DISABLED);
      failed[index] = (state_q[index] == WAITER_FAIL) || disabled[index];
      ready[index] = (state_q[index] == WAITER_RETRY) || failed[index];
      noslot[index] = (state_q[index] == WAITER_NOSLOT);
      may_take[index] = noslot[index] && !capped_i[func_q[index]];
    end
  end

  assign request = request_q & ~picked_q;
  assign pick_slot_free = !candidate_valid_q || candidate_take_i;
  assign pick = pick_valid && pick_slot_free;

  fdl_rr_arb #(
      .N(Waiters)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request),
      .advance_i  (pick_slot_free),
      .gnt_o      (pick_onehot),
      .gnt_idx_o  (pick_index),
      .gnt_valid_o(pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      picked_q <= '0;
      candidate_valid_q <= 1'b0;
      candidate_fail_q <= 1'b0;
      candidate_disabled_q <= 1'b0;
      candidate_index_q <= '0;
    end else begin
      // A waiter of a function at its cap stays out of the pipeline, because its miss would
      // only come back here
      request_q <= (ready != '0) ? ready : (free_slot_i ? may_take : '0);
      picked_q  <= pick ? pick_onehot : '0;
      if (pick_slot_free) begin
        candidate_valid_q <= pick_valid;
        if (pick_valid) begin
          candidate_fail_q <= (pick_onehot & failed) != '0;
          candidate_disabled_q <= (pick_onehot & disabled) != '0;
          candidate_index_q <= pick_index;
        end
      end
    end
  end

  assign candidate_valid_o = candidate_valid_q;
  assign candidate_fail_o = candidate_fail_q;
  assign candidate_disabled_o = candidate_disabled_q;
  assign candidate_index_o = candidate_index_q;
  assign candidate_func_o = func_q[candidate_index_q];
  assign candidate_page_o = page_q[candidate_index_q];
  assign candidate_write_o = write_q[candidate_index_q];

  // Entry state. The pipeline update comes first, then the pick, then the failure of a
  // function in reset or of link down, then a cleared enable bit, then the answer of a slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Waiters; index++) begin
        state_q[index] <= WAITER_IDLE;
        slot_q[index]  <= '0;
      end
    end else begin
      for (int index = 0; index < Waiters; index++) begin
        logic waiting;
        waiting = (state_q[index] == WAITER_WAIT) || (state_q[index] == WAITER_NOSLOT) ||
            (state_q[index] == WAITER_RETRY);
        if (update_i && update_index_i == WaiterW'(index)) begin
          state_q[index] <= update_state_i;
          slot_q[index]  <= update_slot_i;
        end else if (pick && pick_onehot[index]) begin
          state_q[index] <= WAITER_FLIGHT;
        end else if (waiting && (link_down_i || func_in_reset_i[func_q[index]])) begin
          state_q[index] <= WAITER_FAIL;
        end else if (waiting && !ats_enable_i[func_q[index]]) begin
          state_q[index] <= WAITER_DISABLED;
        end else if (resolve_i && state_q[index] == WAITER_WAIT && slot_q[index] == resolve_slot_i) begin
          state_q[index] <= resolve_fail_i ? WAITER_FAIL : WAITER_RETRY;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Waiters; index++) begin
      if (create_i && update_index_i == WaiterW'(index)) begin
        func_q[index]  <= create_func_i;
        page_q[index]  <= create_page_i;
        write_q[index] <= create_write_i;
      end
    end
  end

  // Checks
  `FDL_ASSERT(CreateIdle, create_i |-> update_i && state_q[update_index_i] == WAITER_IDLE)
  `FDL_ASSERT(UpdateInFlight, update_i && !create_i |-> state_q[update_index_i] == WAITER_FLIGHT)
  `FDL_ASSERT(NoCreateRelease, create_i |-> update_state_i != WAITER_IDLE)
  `FDL_ASSERT(CandidateInFlight, candidate_valid_q |-> state_q[candidate_index_q] == WAITER_FLIGHT)
  `FDL_ASSERT(UpdateNotPicked, update_i |-> !(pick && pick_onehot[update_index_i]))
  `FDL_ASSERT(PickPickable, pick |-> ((ready | noslot) & pick_onehot) != '0)
  `FDL_ASSERT_KNOWN(CandidateKnown, {candidate_valid_q, candidate_index_q})

endmodule
