// B responses of the DMA write table in AW order per ID, and the freeing of its entries
//
// A write whose B response may go is registered in a ready vector in front of an
// arbiter, which loads one B a cycle. An entry is freed once its B response has
// been taken and it has settled, one entry a cycle, and the next free entry for
// the AW intake is chosen both with and without the AW in hand taking the current
// one. The valid bits and each function's count of entries live here, because
// only the take and the free change them.

`include "fdl_assert.svh"

module fdl_dma_write_retire #(
    localparam int unsigned Entries = fdl_dma_pkg::DMA_WRITE_ENTRIES,
    localparam int unsigned EntryW  = fdl_dma_pkg::DMA_ENTRY_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry taken at AW, and written one cycle later
    input  logic                          alloc_i,
    input  logic [   fdl_pkg::FUNC_W-1:0] alloc_func_i,
    input  logic                          take_i,
    input  logic [            EntryW-1:0] take_entry_i,
    output logic [            EntryW-1:0] next_free_o,
    output logic                          next_free_valid_o,
    output logic [2**fdl_pkg::FUNC_W-1:0] func_entry_room_o,
    output logic [           Entries-1:0] valid_o,

    // Entry state
    input logic [          Entries-1:0] done_i,
    input logic [          Entries-1:0] settled_i,
    input logic [          Entries-1:0] b_sent_i,
    input logic [          Entries-1:0] b_clear_i,
    input logic [           EntryW-1:0] b_pred_i [Entries],
    input logic [fdl_pkg::AXI_ID_W-1:0] id_i     [Entries],
    input logic [                  1:0] resp_i   [Entries],
    input logic [  fdl_pkg::FUNC_W-1:0] func_i   [Entries],

    output logic                         b_load_o,
    output logic [           EntryW-1:0] b_entry_o,
    output logic [fdl_pkg::AXI_ID_W-1:0] b_id_o,
    output logic [                  1:0] b_resp_o,
    output logic                         b_valid_o,
    input  logic                         b_ready_i,

    output logic              free_valid_o,
    output logic [EntryW-1:0] free_entry_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned Funcs = 2 ** FUNC_W;
  localparam int unsigned FuncEntryW = $clog2(DMA_WRITE_FUNC_ENTRIES + 1);

  logic [Entries-1:0] valid_q;

  //--------------------------------------------------------------------------
  // B in AW order per ID

  logic [Entries-1:0] b_ready_d;
  logic [Entries-1:0] b_ready_q;
  logic [Entries-1:0] b_request;
  logic [Entries-1:0] b_gnt;
  logic [EntryW-1:0] b_entry;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic b_any;
  logic b_load;
  logic b_valid_q;
  logic [EntryW-1:0] b_entry_q;
  logic [Entries-1:0] b_held_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;

  // Like the pick, the grant is passed to the next write of the same AWID
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      b_ready_d[e] = valid_q[e] && done_i[e] && !b_sent_i[e] &&
          (b_clear_i[e] || (b_load && b_pred_i[e] == b_entry)) && !(b_load && b_gnt[e]);
    end
  end

  assign b_request = b_ready_q;
  assign b_load = b_any && (!b_valid_q || b_ready_i);

  // The index for the successors' compares comes from its own tree, not from the grant
  dma_rr_t b_pick;
  logic [Entries-1:0] b_after_q;

  assign b_pick  = dma_rr_pick(b_request, b_after_q);
  assign b_any   = b_pick.found;
  assign b_gnt   = b_pick.grant;
  assign b_entry = b_pick.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_after_q <= '1;
    end else if (b_load) begin
      b_after_q <= b_pick.after;
    end
  end

  // The response is taken from the one-hot grant, which keeps the index encoder
  // out of the path into the B register
  always_comb begin
    b_id   = '0;
    b_resp = '0;
    for (int e = 0; e < Entries; e++) begin
      b_id |= {AXI_ID_W{b_gnt[e]}} & id_i[e];
      b_resp |= {2{b_gnt[e]}} & resp_i[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= '0;
      b_valid_q <= 1'b0;
      b_held_q  <= '0;
      b_entry_q <= '0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
    end else begin
      b_ready_q <= b_ready_d;
      if (b_load) begin
        b_valid_q <= 1'b1;
        b_held_q  <= b_gnt;
        b_entry_q <= b_entry;
        b_id_q    <= b_id;
        b_resp_q  <= b_resp;
      end else if (b_ready_i) begin
        b_valid_q <= 1'b0;
        b_held_q  <= '0;
      end
    end
  end

  assign b_load_o = b_load;
  assign b_entry_o = b_entry;
  assign b_valid_o = b_valid_q;
  assign b_id_o = b_id_q;
  assign b_resp_o = b_resp_q;

  //--------------------------------------------------------------------------
  // Freeing, one entry a cycle in any order

  logic [Entries-1:0] free_candidates;
  logic [Entries-1:0] freeing_q;
  logic free_valid_q;
  logic [EntryW-1:0] free_entry_q;
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] available;
  logic [Entries-1:0] available_after;
  logic [Entries-1:0] free_gnt;
  logic [EntryW-1:0] free_choice;
  dma_rr_t free_pick;
  logic [Entries-1:0] free_after_q;
  logic [EntryW-1:0] take_choice;
  logic [EntryW-1:0] after_choice;
  logic free_any;
  logic take_any;
  logic after_any;
  logic [EntryW-1:0] next_free_q;
  logic next_free_valid_q;
  logic [FuncEntryW-1:0] func_entries_q[Funcs];
  logic [FuncEntryW-1:0] func_entries_d[Funcs];
  logic [Funcs-1:0] func_entry_room_q;

  // An entry goes once its B has been taken and it has settled, so no wait on it
  // is left by then
  always_comb begin
    free_candidates = valid_q & b_sent_i & settled_i & ~b_held_q & ~freeing_q;
  end

  // Candidates are registered in front of the arbiter, so the entry granted in one
  // cycle can be granted again in the next. That second grant is dropped at the end
  // of the path rather than masked in front of the arbiter, which would close a loop
  // through it. It can only happen while the entry is the one request, so no free is
  // lost. A candidate stays one until it is freed.
  logic [Entries-1:0] free_request_q;
  logic free_again;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_request_q <= '0;
    end else begin
      free_request_q <= free_candidates;
    end
  end

  // The freed entry's number goes straight from its tree into free_entry_q. Taken from
  // the one-hot grant through an encoder, it missed the clock.
  assign free_pick = dma_rr_pick(free_request_q, free_after_q);
  assign free_again = free_valid_q && free_pick.entry == free_entry_q;
  assign free_any = free_pick.found && !free_again;
  assign free_gnt = free_pick.grant & ~freeing_q;
  assign free_choice = free_pick.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_after_q <= '1;
    end else if (free_pick.found) begin
      free_after_q <= free_pick.after;
    end
  end

  // Any free entry will do for the intake, so the two next-free choices take the
  // lowest one
  assign {take_any, take_choice}   = dma_first_entry(available);
  assign {after_any, after_choice} = dma_first_entry(available_after);

  // The entries taken and freed in a cycle are kept one-hot as well, from the
  // hand-out a cycle earlier and from the free arbiter's grant. Decoding
  // take_entry_i and free_entry_q put 128-way decoders in front of both
  // choices.
  logic [Entries-1:0] taking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taking_q  <= '0;
      freeing_q <= '0;
    end else begin
      taking_q <= '0;
      if (alloc_i) taking_q[next_free_q] <= 1'b1;
      freeing_q <= free_gnt;
    end
  end

  always_comb begin
    valid_d = (valid_q | taking_q) & ~freeing_q;
    available = ~valid_d;
    available_after = available;
    available_after[next_free_q] = 1'b0;
  end

  // The AW comes late in the cycle, so each count and room bit is worked out with and
  // without it, and it only selects. The freed entry's function is read through its
  // one-hot bit.
  logic [FUNC_W-1:0] freed_func;
  logic [Funcs-1:0] func_room_kept, func_room_added;

  always_comb begin
    freed_func = '0;
    for (int e = 0; e < Entries; e++) begin
      freed_func |= {FUNC_W{freeing_q[e]}} & func_i[e];
    end
  end

  always_comb begin
    for (int f = 0; f < Funcs; f++) begin
      logic [FuncEntryW-1:0] kept, added;
      kept = func_entries_q[f] - FuncEntryW'(free_valid_q && freed_func == FUNC_W'(f));
      added = kept + 1'b1;
      func_entries_d[f] = alloc_i && alloc_func_i == FUNC_W'(f) ? added : kept;
      func_room_kept[f] = kept < FuncEntryW'(DMA_WRITE_FUNC_ENTRIES);
      func_room_added[f] = added < FuncEntryW'(DMA_WRITE_FUNC_ENTRIES);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q           <= '0;
      free_valid_q      <= 1'b0;
      free_entry_q      <= '0;
      next_free_q       <= '0;
      next_free_valid_q <= 1'b0;
      func_entries_q    <= '{default: '0};
      func_entry_room_q <= '0;
    end else begin
      valid_q           <= valid_d;
      free_valid_q      <= free_any;
      free_entry_q      <= free_choice;
      // The AW in hand only selects between the two choices
      next_free_q       <= alloc_i ? after_choice : take_choice;
      next_free_valid_q <= alloc_i ? after_any : take_any;
      func_entries_q    <= func_entries_d;
      for (int f = 0; f < Funcs; f++) begin
        func_entry_room_q[f] <= alloc_i && alloc_func_i == FUNC_W'(f) ? func_room_added[f] :
            func_room_kept[f];
      end
    end
  end

  assign valid_o = valid_q;
  assign free_valid_o = free_valid_q;
  assign free_entry_o = free_entry_q;
  assign next_free_o = next_free_q;
  assign next_free_valid_o = next_free_valid_q;
  assign func_entry_room_o = func_entry_room_q;

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(EntriesWithinLimit,
              alloc_i |-> func_entries_q[alloc_func_i] < FuncEntryW'(DMA_WRITE_FUNC_ENTRIES))
  `FDL_ASSERT(BHeld, b_valid_o && !b_ready_i |=> b_valid_o && $stable({b_id_o, b_resp_o}))
  `FDL_ASSERT(BReady, b_load |-> valid_q[b_entry] && done_i[b_entry] && !b_sent_i[b_entry])
  `FDL_ASSERT(TakeFree, take_i |-> !valid_q[take_entry_i])
  `FDL_ASSERT(BHeldAsLoaded, b_held_q == (b_valid_q ? Entries'(1) << b_entry_q : '0))
  `FDL_ASSERT(FreeAsGranted, freeing_q == (free_valid_q ? Entries'(1) << free_entry_q : '0))
  `FDL_ASSERT(TakeAsHandedOut, taking_q == (take_i ? Entries'(1) << take_entry_i : '0))
  `FDL_ASSERT(BGrantIndex, b_any |-> b_gnt == Entries'(1) << b_entry)
  `FDL_ASSERT(FreeGrantIndex, free_gnt == (free_any ? Entries'(1) << free_choice : '0))
  `FDL_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `FDL_COVER(BHeldById, (valid_q & done_i & ~b_sent_i & ~b_clear_i) != '0)

endmodule
