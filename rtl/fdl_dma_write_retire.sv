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

  fdl_rr_arb #(
      .N(Entries)
  ) u_b_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (b_request),
      .advance_i  (b_load),
      .gnt_o      (b_gnt),
      .gnt_idx_o  (b_entry),
      .gnt_valid_o(b_any)
  );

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

  // Candidates are registered in front of the arbiter, less the entry granted
  // in the cycle. A candidate stays one until it is freed.
  logic [Entries-1:0] free_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_request_q <= '0;
    end else begin
      free_request_q <= free_candidates & ~(free_any ? free_gnt : '0);
    end
  end

  fdl_rr_arb #(
      .N(Entries)
  ) u_free_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (free_request_q),
      .advance_i  (1'b1),
      .gnt_o      (free_gnt),
      .gnt_idx_o  (free_choice),
      .gnt_valid_o(free_any)
  );

  // Any free entry will do for the intake, so the two next-free choices take the
  // lowest one through a balanced tree. The round-robin arbiter here was mapped
  // to a long chain that missed the clock.
  function automatic logic [EntryW:0] lowest_free(input logic [Entries-1:0] bits);
    logic [Entries-1:0] any;
    logic [EntryW-1:0] index[Entries];
    for (int e = 0; e < Entries; e++) begin
      any[e] = bits[e];
      index[e] = '0;
    end
    for (int level = 0; level < EntryW; level++) begin
      for (int node = 0; node < (Entries >> (level + 1)); node++) begin
        index[node] = any[2*node] ? index[2*node] : (index[2*node+1] | (EntryW'(1) << level));
        any[node] = any[2*node] || any[2*node+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  assign {take_any, take_choice} = lowest_free(available);
  assign {after_any, after_choice} = lowest_free(available_after);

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
      freeing_q <= free_any ? free_gnt : '0;
    end
  end

  always_comb begin
    valid_d = (valid_q | taking_q) & ~freeing_q;
    available = ~valid_d;
    available_after = available;
    available_after[next_free_q] = 1'b0;
  end

  always_comb begin
    for (int f = 0; f < Funcs; f++) begin
      func_entries_d[f] = func_entries_q[f];
      if (alloc_i && alloc_func_i == FUNC_W'(f)) begin
        func_entries_d[f] = func_entries_d[f] + 1'b1;
      end
      if (free_valid_q && func_i[free_entry_q] == FUNC_W'(f)) begin
        func_entries_d[f] = func_entries_d[f] - 1'b1;
      end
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
        func_entry_room_q[f] <= func_entries_d[f] < FuncEntryW'(DMA_WRITE_FUNC_ENTRIES);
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
  `FDL_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `FDL_COVER(BHeldById, (valid_q & done_i & ~b_sent_i & ~b_clear_i) != '0)

endmodule
