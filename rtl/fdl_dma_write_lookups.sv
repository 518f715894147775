// Translation lookups of waiting DMA writes, with the pool of write lookup ids
//
// Any waiting write whose function holds fewer ids than its limit may be picked,
// one a cycle while an id is free, so a function whose misses hold its ids never
// keeps another function's hits waiting. The request vector is registered, so the
// limits are checked one grant behind. A function may be granted in back-to-back
// cycles while two ids are left, and its last id only after a cycle whose grant
// did not take a last id. The page of each entry sits in a RAM written at AW.

`include "fdl_assert.svh"

module fdl_dma_write_lookups #(
    localparam int unsigned Entries = fdl_dma_pkg::DMA_WRITE_ENTRIES,
    localparam int unsigned EntryW  = fdl_dma_pkg::DMA_ENTRY_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Page of a new entry
    input logic                       new_valid_i,
    input logic [         EntryW-1:0] new_entry_i,
    input logic [fdl_pkg::PAGE_W-1:0] new_page_i,

    // Entries waiting for a lookup, and the entry picked this cycle as a one-hot vector
    input  logic [        Entries-1:0] wait_i,
    input  logic [fdl_pkg::FUNC_W-1:0] func_i [Entries],
    output logic [        Entries-1:0] grant_o,

    output logic                                      lookup_valid_o,
    output fdl_pkg::atc_req_t                         lookup_o,
    input  logic                                      lookup_ready_i,
    input  logic                                      result_valid_i,
    input  logic              [fdl_pkg::ATC_ID_W-1:0] result_id_i,
    output logic              [           EntryW-1:0] result_entry_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned Lookups = DMA_WRITE_LOOKUPS;
  localparam int unsigned LookupW = $clog2(Lookups);
  localparam int unsigned Funcs = 2 ** FUNC_W;
  localparam int unsigned FuncLookupW = $clog2(DMA_WRITE_FUNC_LOOKUPS + 1);
  // Three words let a RAM read start every cycle while one word waits
  localparam int unsigned OutDepth = 3;

  logic [Lookups-1:0] id_busy_q;
  logic [EntryW-1:0] id_entry_q[Lookups];
  logic [FUNC_W-1:0] id_func_q[Lookups];
  logic [FuncLookupW-1:0] func_lookups_q[Funcs];
  logic [FuncLookupW-1:0] func_lookups_d[Funcs];
  logic [Funcs-1:0] func_full_q;
  logic [Funcs-1:0] func_last_q;
  logic [Funcs-1:0] func_near_q;
  logic [Funcs-1:0] func_full;
  logic [Funcs-1:0] func_last;
  logic [Entries-1:0] entry_last;
  logic last_grant;
  logic [LookupW-1:0] free_id;
  logic [Entries-1:0] request_d;
  logic [Entries-1:0] request_q;
  logic [FUNC_W-1:0] grant_func;
  logic [Entries-1:0] gnt;
  logic any;
  logic grant;
  logic [EntryW-1:0] entry;
  logic read_q;
  logic [LookupW-1:0] read_id_q;
  logic [FUNC_W-1:0] read_func_q;
  logic [PAGE_W-1:0] page;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_push_ready;
  logic [$bits(atc_req_t)-1:0] out_word;
  logic [LookupW-1:0] result_id;

  //--------------------------------------------------------------------------
  // Pick

  always_comb begin
    free_id = '0;
    for (int i = Lookups - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) free_id = LookupW'(i);
    end
  end

  // Limit state of each function with the grant of the last cycle, whose
  // function arrives in read_func_q
  always_comb begin
    for (int f = 0; f < Funcs; f++) begin
      if (read_q && read_func_q == FUNC_W'(f)) begin
        func_full[f] = func_last_q[f] || func_full_q[f];
        func_last[f] = func_near_q[f];
      end else begin
        func_full[f] = func_full_q[f];
        func_last[f] = func_last_q[f];
      end
    end
    for (int e = 0; e < Entries; e++) begin
      entry_last[e] = func_last[func_i[e]];
    end
  end

  // The grant of this cycle is not in any count yet. An entry on its function's
  // last id asks again only if this grant did not also take a last id, because
  // that grant may have been of the same function.
  assign last_grant = grant && (gnt & entry_last) != '0;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      request_d[e] = wait_i[e] && !(grant && gnt[e]) && !func_full[func_i[e]] &&
          !(entry_last[e] && last_grant);
    end
  end

  fdl_rr_arb #(
      .N    (Entries),
      .GROUP(DMA_GROUP_ENTRIES)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request_q),
      .advance_i  (grant),
      .gnt_o      (gnt),
      .gnt_idx_o  (entry),
      .gnt_valid_o(any)
  );

  assign grant   = any && !(&id_busy_q) && (32'(out_count) + 32'(read_q) < OutDepth);
  assign grant_o = grant ? gnt : '0;

  // Function of the grant from the one-hot vector, to keep the index encoder out
  // of its path
  always_comb begin
    grant_func = '0;
    for (int e = 0; e < Entries; e++) begin
      grant_func |= {FUNC_W{gnt[e]}} & func_i[e];
    end
  end

  //--------------------------------------------------------------------------
  // Ids and their count per function

  assign result_id = result_id_i[LookupW-1:0];
  assign result_entry_o = id_entry_q[result_id];

  always_comb begin
    for (int f = 0; f < Funcs; f++) begin
      func_lookups_d[f] = func_lookups_q[f];
      if (read_q && read_func_q == FUNC_W'(f)) begin
        func_lookups_d[f] = func_lookups_d[f] + 1'b1;
      end
      if (result_valid_i && id_func_q[result_id] == FUNC_W'(f)) begin
        func_lookups_d[f] = func_lookups_d[f] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q      <= '0;
      read_q         <= 1'b0;
      read_id_q      <= '0;
      read_func_q    <= '0;
      id_busy_q      <= '0;
      id_entry_q     <= '{default: '0};
      id_func_q      <= '{default: '0};
      func_lookups_q <= '{default: '0};
      func_full_q    <= '0;
      func_last_q    <= '0;
      func_near_q    <= '0;
    end else begin
      request_q <= request_d;
      read_q    <= grant;
      if (grant) begin
        read_id_q           <= free_id;
        read_func_q         <= grant_func;
        id_busy_q[free_id]  <= 1'b1;
        id_entry_q[free_id] <= entry;
      end
      if (read_q) begin
        id_func_q[read_id_q] <= read_func_q;
      end
      if (result_valid_i) begin
        id_busy_q[result_id] <= 1'b0;
      end
      func_lookups_q <= func_lookups_d;
      for (int f = 0; f < Funcs; f++) begin
        func_full_q[f] <= func_lookups_d[f] >= FuncLookupW'(DMA_WRITE_FUNC_LOOKUPS);
        func_last_q[f] <= func_lookups_d[f] == FuncLookupW'(DMA_WRITE_FUNC_LOOKUPS - 1);
        func_near_q[f] <= func_lookups_d[f] == FuncLookupW'(DMA_WRITE_FUNC_LOOKUPS - 2);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Page RAM and lookup FIFO

  fdl_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(Entries)
  ) u_page_ram (
      .clk_i  (clk_i),
      .we_i   (new_valid_i),
      .waddr_i(new_entry_i),
      .wdata_i(new_page_i),
      .re_i   (grant),
      .raddr_i(entry),
      .rdata_o(page)
  );

  // The RAM word is good only in the cycle after its read, so it goes straight
  // into the FIFO
  fdl_fifo #(
      .WIDTH($bits(atc_req_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (atc_req_t'{id: read_id_q, func: read_func_q, page: page, write: 1'b1}),
      .out_valid_o(lookup_valid_o),
      .out_ready_i(lookup_ready_i),
      .out_data_o (out_word),
      .count_o    (out_count)
  );

  assign lookup_o = atc_req_t'(out_word);

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(OutRoom, read_q |-> out_push_ready)
  `FDL_ASSERT(LookupHeld, lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable(lookup_o))
  `FDL_ASSERT(ResultForBusyId,
              result_valid_i |-> int'(result_id_i) < Lookups && id_busy_q[result_id])
  `FDL_ASSERT(CountWithinLimit,
              read_q |-> func_lookups_q[read_func_q] < FuncLookupW'(DMA_WRITE_FUNC_LOOKUPS))
  `FDL_ASSERT(GrantWaiting, grant |-> wait_i[entry])
  `FDL_ASSERT_KNOWN(LookupValidKnown, lookup_valid_o)
  `FDL_COVER(FuncAtLimit, (wait_i & ~request_d) != '0)
  `FDL_COVER(LastIdHeldBack, last_grant && (wait_i & entry_last & ~gnt) != '0)
  `FDL_COVER(IdsOut, any && (&id_busy_q))

endmodule
