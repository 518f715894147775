// Accepted reads waiting for their translation and their turn in the splitter
//
// Every AR takes a slot, whose index is also the id of its lookup. A slot is
// picked once its translation is back, or its function is blocked so that it
// will fail anyway, and no earlier unpicked read shares its ARID or function.
// A read whose function is blocked while it waits is marked to fail and stops
// counting as busy. A slot whose split failed before its result came is kept
// until that result,
// so the id is never reused early, and a translated read that queued no marked
// request gives its epoch back before the slot is freed.

`include "fdl_assert.svh"

module fdl_dma_read_table #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned Slots = fdl_dma_pkg::DMA_READ_SLOTS,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      ar_valid_i,
    output logic                      ar_ready_o,
    input  fdl_dma_pkg::dma_axi_req_t ar_i,
    input  fdl_pkg::func_vec_t        ats_enable_i,
    input  fdl_pkg::func_vec_t        blocked_i,

    output logic              lookup_valid_o,
    output fdl_pkg::atc_req_t lookup_o,
    input  logic              lookup_ready_i,
    input  logic              result_valid_i,
    input  fdl_pkg::atc_rsp_t result_i,

    // Next read for the splitter, and the end of its split
    output logic                                  next_valid_o,
    output logic                      [SlotW-1:0] next_slot_o,
    output fdl_dma_pkg::dma_axi_req_t             next_req_o,
    output fdl_dma_pkg::dma_xlat_t                next_xlat_o,
    output logic                                  next_doomed_o,
    input  logic                                  next_take_i,
    input  logic                                  end_valid_i,
    input  logic                      [SlotW-1:0] end_slot_i,
    input  logic                                  end_failed_i,

    output logic               release_valid_o,
    output fdl_pkg::xlat_tag_t release_o,
    input  logic               release_ready_i,

    output fdl_pkg::func_vec_t func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  dma_slot_state_e state_q[Slots];
  dma_axi_req_t req_q[Slots];
  dma_xlat_t xlat_q[Slots];
  logic [Slots-1:0] depend_q[Slots];
  logic [Slots-1:0] doomed_q;
  logic open_q;

  logic [Slots-1:0] free, waiting, missing, eligible, releasing, counted;
  logic [SlotW-1:0] alloc_slot;
  logic alloc;
  logic [FUNC_W-1:0] ar_func;
  logic ar_lookup;
  logic [Slots-1:0] alloc_depend;

  func_vec_t blocked_q;
  logic pick_enable, pick;
  logic [Slots-1:0] pick_gnt_unused;
  logic [SlotW-1:0] pick_slot;
  logic pick_valid;
  logic [1:0] next_count_q;
  logic [SlotW-1:0] next_slot_q[2];

  logic [Slots-1:0] release_gnt_unused;
  logic [SlotW-1:0] release_slot;
  logic release_take;


  // Slot states
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic [FUNC_W-1:0] func;
      func = req_q[s].user[FUNC_W-1:0];
      free[s] = state_q[s] == SLOT_FREE;
      releasing[s] = state_q[s] == SLOT_RELEASE;
      waiting[s] = state_q[s] == SLOT_WAIT;
      missing[s] = waiting[s] && xlat_q[s].needed && !xlat_q[s].done;
      eligible[s] = state_q[s] == SLOT_WAIT && depend_q[s] == '0 &&
          (!xlat_q[s].needed || xlat_q[s].done || blocked_q[func]);
      counted[s] = (waiting[s] && !doomed_q[s]) || state_q[s] == SLOT_PICKED;
    end
  end

  // A read marked to fail holds nothing of its function while it waits, and it
  // may wait behind another function's read of its ARID for a whole translation
  always_comb begin
    func_busy_o = '0;
    for (int s = 0; s < Slots; s++) begin
      if (counted[s] && int'(req_q[s].user[FUNC_W-1:0]) < NUM_FUNCTIONS) begin
        func_busy_o[req_q[s].user[FUNC_W-1:0]] = 1'b1;
      end
    end
  end

  // Lowest free slot
  always_comb begin
    alloc_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (free[s]) alloc_slot = SlotW'(s);
    end
  end

  assign ar_ready_o = open_q && free != '0;
  assign alloc = ar_valid_i && ar_ready_o;
  assign ar_func = ar_i.user[FUNC_W-1:0];
  assign ar_lookup = int'(ar_func) < NUM_FUNCTIONS && ats_enable_i[ar_func] && !dma_bad_shape(
      ar_i.addr[11:7], ar_i.len, ar_i.size, ar_i.burst
  );

  // A new read waits for every unpicked read of its ARID or its function
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      alloc_depend[s] = state_q[s] == SLOT_WAIT && !(pick && pick_slot == SlotW'(s)) &&
          (req_q[s].id == ar_i.id || req_q[s].user[FUNC_W-1:0] == ar_func);
    end
  end

  //--------------------------------------------------------------------------
  // Pick

  // Picks wait in a queue of two, so that the pick does not depend on the
  // splitter finishing this cycle. The blocked functions are taken a cycle late
  // for the same reason, which only delays when a held read gives up.
  assign pick_enable = next_count_q != 2'd2;
  assign pick = pick_enable && pick_valid;

  fdl_rr_arb #(
      .N(Slots)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (pick),
      .gnt_o      (pick_gnt_unused),
      .gnt_idx_o  (pick_slot),
      .gnt_valid_o(pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q    <= '0;
      next_count_q <= '0;
      next_slot_q  <= '{default: '0};
    end else begin
      blocked_q <= blocked_i;
      if (next_take_i) begin
        next_slot_q[0] <= next_slot_q[1];
      end
      if (pick) begin
        if (next_count_q == 2'd0 || (next_count_q == 2'd1 && next_take_i)) begin
          next_slot_q[0] <= pick_slot;
        end else begin
          next_slot_q[1] <= pick_slot;
        end
      end
      next_count_q <= next_count_q + 2'(pick) - 2'(next_take_i);
    end
  end

  assign next_valid_o = next_count_q != 2'd0;
  assign next_slot_o  = next_slot_q[0];
  assign next_req_o   = req_q[next_slot_q[0]];
  assign next_xlat_o  = xlat_q[next_slot_q[0]];
  assign next_doomed_o = doomed_q[next_slot_q[0]];

  //--------------------------------------------------------------------------
  // Releases, one a cycle

  fdl_rr_arb #(
      .N(Slots)
  ) u_release_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (releasing),
      .advance_i  (release_take),
      .gnt_o      (release_gnt_unused),
      .gnt_idx_o  (release_slot),
      .gnt_valid_o(release_valid_o)
  );

  assign release_take = release_valid_o && release_ready_i;
  assign release_o = '{valid: 1'b1, epoch: xlat_q[release_slot].epoch};

  //--------------------------------------------------------------------------
  // Slot updates

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      state_q  <= '{default: SLOT_FREE};
      xlat_q   <= '{default: '0};
      depend_q <= '{default: '0};
      doomed_q <= '0;
    end else begin
      open_q <= 1'b1;

      // Once blocked while waiting, a read fails whenever its turn comes
      for (int s = 0; s < Slots; s++) begin
        if (waiting[s] && blocked_q[req_q[s].user[FUNC_W-1:0]]) begin
          doomed_q[s] <= 1'b1;
        end
      end

      // Picked reads no longer hold later ones
      if (pick) begin
        state_q[pick_slot] <= SLOT_PICKED;
        for (int s = 0; s < Slots; s++) begin
          depend_q[s][pick_slot] <= 1'b0;
        end
      end

      if (alloc) begin
        state_q[alloc_slot]  <= SLOT_WAIT;
        xlat_q[alloc_slot]   <= '{needed: ar_lookup, done: 1'b0, ok: 1'b0, page: '0, epoch: '0};
        depend_q[alloc_slot] <= alloc_depend;
        doomed_q[alloc_slot] <= int'(ar_func) < NUM_FUNCTIONS && blocked_i[ar_func];
      end

      if (result_valid_i) begin
        xlat_q[result_i.id[SlotW-1:0]].done  <= 1'b1;
        xlat_q[result_i.id[SlotW-1:0]].ok    <= result_i.ok;
        xlat_q[result_i.id[SlotW-1:0]].page  <= result_i.page;
        xlat_q[result_i.id[SlotW-1:0]].epoch <= result_i.epoch;
      end

      // A result that arrives with the end of a failed split is seen next cycle
      if (end_valid_i) begin
        if (xlat_q[end_slot_i].needed && !xlat_q[end_slot_i].done) begin
          state_q[end_slot_i] <= SLOT_ORPHAN;
        end else if (xlat_q[end_slot_i].needed && xlat_q[end_slot_i].ok && end_failed_i) begin
          state_q[end_slot_i] <= SLOT_RELEASE;
        end else begin
          state_q[end_slot_i] <= SLOT_FREE;
        end
      end

      for (int s = 0; s < Slots; s++) begin
        if (state_q[s] == SLOT_ORPHAN && xlat_q[s].done) begin
          state_q[s] <= xlat_q[s].ok ? SLOT_RELEASE : SLOT_FREE;
        end
      end

      if (release_take) begin
        state_q[release_slot] <= SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      req_q[alloc_slot] <= ar_i;
    end
  end

  //--------------------------------------------------------------------------
  // Lookups in acceptance order

  fdl_dma_lookup_queue #(
      .SLOTS(Slots),
      .WRITE(1'b0)
  ) u_lookup_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (alloc && ar_lookup),
      .push_slot_i   (alloc_slot),
      .slot_req_i    (req_q),
      .lookup_valid_o(lookup_valid_o),
      .lookup_o      (lookup_o),
      .lookup_ready_i(lookup_ready_i)
  );

  //--------------------------------------------------------------------------
  // Checks

  for (genvar s = 0; s < Slots; s++) begin : gen_check
    `FDL_ASSERT(NoSelfDepend, !depend_q[s][s])
    `FDL_ASSERT(DependOnWaiting, waiting[s] |-> (depend_q[s] & ~waiting) == '0)
  end

  `FDL_ASSERT(
      ResultForWaitingSlot,
      result_valid_i |-> int'(result_i.id) < Slots && xlat_q[result_i.id[SlotW-1:0]].needed && !xlat_q[result_i.id[SlotW-1:0]].done && state_q[result_i.id[SlotW-1:0]] != SLOT_FREE)
  `FDL_ASSERT(EndOfPicked, end_valid_i |-> state_q[end_slot_i] == SLOT_PICKED)
  `FDL_ASSERT(NextIsPicked, next_valid_o |-> state_q[next_slot_q[0]] == SLOT_PICKED)
  `FDL_ASSERT(SecondIsPicked, next_count_q == 2'd2 |-> state_q[next_slot_q[1]] == SLOT_PICKED)
  `FDL_ASSERT(TakeOnlyOffered, next_take_i |-> next_valid_o)
  `FDL_ASSERT(NextCountInRange, next_count_q <= 2'd2)
  `FDL_ASSERT_KNOWN(ArReadyKnown, ar_ready_o)
  `FDL_COVER(PassedAMiss, pick && missing != '0)
  `FDL_COVER(DoomedBehindOther, (waiting & doomed_q & ~eligible) != '0)
  `FDL_COVER(Orphaned, end_valid_i && xlat_q[end_slot_i].needed && !xlat_q[end_slot_i].done)

endmodule
