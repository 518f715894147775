// DMA read table: accepted reads from their first piece until their last request
//
// Each entry holds one read whose pieces already have their tags. An entry that
// needs a translation takes a lookup id of its own, and it is handed to the
// sender once its result is back, or at once when it needs none or must fail.
// Only control bits sit in flops, and the request fields and pages are in RAMs
// read at the two picks. Per-function counters keep each function within its
// share of entries, lookup ids, tags and requests in the transmit queues, and the
// send pick passes over the reads of a function whose posted TLPs are stalled on the
// read's VC.

`include "fdl_assert.svh"

module fdl_dma_read_table #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned EntryW = fdl_dma_pkg::DMA_READ_ENTRY_W
) (
    input logic clk_i,
    input logic rst_ni,

    input fdl_pkg::func_vec_t                        blocked_i,
    input logic               [                 7:0] tc_vc_map_i,
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,

    // Allocation by the splitter
    output logic                                                             entry_valid_o,
    output logic                          [                      EntryW-1:0] entry_o,
    output fdl_pkg::func_vec_t                                               entries_full_o,
    output fdl_pkg::func_vec_t                                               tags_full_o,
    input  logic                                                             alloc_i,
    input  logic                          [                      EntryW-1:0] alloc_entry_i,
    input  logic                          [             fdl_pkg::FUNC_W-1:0] alloc_func_i,
    input  logic                                                             alloc_ats_i,
    input  logic                          [fdl_dma_pkg::DMA_CHUNK_IDX_W-1:0] alloc_chunks_m1_i,
    input  fdl_dma_pkg::dma_read_fields_t                                    alloc_fields_i,
    input  logic                                                             split_done_i,
    input  logic                          [                      EntryW-1:0] split_done_entry_i,

    output logic              lookup_valid_o,
    output fdl_pkg::atc_req_t lookup_o,
    input  logic              lookup_ready_i,
    input  logic              result_valid_i,
    input  fdl_pkg::atc_rsp_t result_i,

    // Sender
    output logic                                              send_valid_o,
    output fdl_dma_pkg::dma_read_send_t                       send_o,
    input  logic                                              send_room_i,
    input  logic                                              chunk_done_i,
    input  logic                        [fdl_pkg::FUNC_W-1:0] chunk_done_func_i,
    input  logic                                              end_valid_i,
    input  logic                        [         EntryW-1:0] end_entry_i,
    input  logic                                              end_marked_i,
    // Requests out of the non-posted store, and pieces of counted reads cancelled
    input  logic                                              np_done_i,
    input  logic                        [fdl_pkg::FUNC_W-1:0] np_done_func_i,
    input  logic                                              uncount_i,
    input  logic                        [fdl_pkg::FUNC_W-1:0] uncount_func_i,

    output logic               release_valid_o,
    output fdl_pkg::xlat_tag_t release_o,
    input  logic               release_ready_i,

    output fdl_pkg::func_vec_t func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned Entries = DMA_READ_ENTRIES;
  localparam int unsigned Ids = DMA_READ_LOOKUPS;
  localparam int unsigned IdW = $clog2(Ids);
  localparam int unsigned EntryCountW = $clog2(Entries + 1);
  localparam int unsigned IdCountW = $clog2(Ids + 1);
  localparam int unsigned TagCountW = $clog2(DMA_READ_FUNC_TAGS + 1);
  localparam int unsigned NpCountW = $clog2(DMA_READ_NP_SHARE + 1);
  localparam int unsigned NpTotalW = $clog2(DMA_READ_NP_TOTAL + 1);
  localparam int unsigned NpUnseen = 3 * DMA_READ_CHUNKS;
  localparam int unsigned NpShareOpen = DMA_READ_NP_SHARE - NpUnseen;
  localparam int unsigned NpTotalOpen = DMA_READ_NP_TOTAL - NpUnseen;
  localparam int unsigned NpReserveOpen = DMA_READ_NP_HOLDER_OPEN;
  localparam int unsigned LookupDepth = 4;

  // Lowest set bit, as {found, index}, through a balanced tree. Written as a
  // priority loop it was mapped to a chain that missed the clock.
  function automatic logic [EntryW:0] first_entry(logic [Entries-1:0] bits);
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

  function automatic logic [IdW:0] first_id(logic [Ids-1:0] bits);
    logic [IdW:0] result;
    result = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (bits[i]) result = {1'b1, IdW'(i)};
    end
    return result;
  endfunction

  dma_read_state_e state_q[Entries];
  logic [FUNC_W-1:0] func_q[Entries];
  logic [EPOCH_W-1:0] epoch_q[Entries];
  logic [Entries-1:0] doomed_q, ats_q, want_q, out_q, done_q, ok_q, vc_q;
  logic [Entries-1:0] lookup_limit_q;
  logic [DMA_CHUNK_IDX_W-1:0] chunks_m1_q[Entries];
  logic [Entries-1:0] np_limit_d;
  func_vec_t blocked_q;

  logic [Entries-1:0] free, waiting, sending, releasing, counted;
  logic [Entries-1:0] lookup_req, send_req;
  func_vec_t entries_full_q, tags_full_q;
  logic lookup1_valid_q;
  logic [FUNC_W-1:0] lookup1_func;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      free[e] = state_q[e] == READ_FREE;
      waiting[e] = state_q[e] == READ_SPLIT || state_q[e] == READ_WAIT;
      sending[e] = state_q[e] == READ_SEND;
      releasing[e] = state_q[e] == READ_RELEASE;
      counted[e] = (waiting[e] && !doomed_q[e]) || sending[e];
      lookup_req[e] = waiting[e] && want_q[e] && !doomed_q[e] && !lookup_limit_q[e];
      send_req[e] = state_q[e] == READ_WAIT && (!ats_q[e] || done_q[e] || doomed_q[e]);
    end
  end

  // A read marked to fail holds nothing of its function, and it is ended
  // without waiting for anything
  always_comb begin
    func_busy_o = '0;
    for (int e = 0; e < Entries; e++) begin
      if (counted[e] && int'(func_q[e]) < NUM_FUNCTIONS) begin
        func_busy_o[func_q[e]] = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Entry offered to the splitter. The entry offered last is left out of the
  // next search whether or not it was taken, which keeps the allocation off
  // the search path.

  logic offer_valid_q;
  logic [EntryW-1:0] offer_q;
  logic [Entries-1:0] offer_mask_q;
  logic [EntryW:0] offer_next;

  assign offer_next = first_entry(free & ~offer_mask_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
      offer_mask_q  <= '0;
    end else begin
      offer_valid_q <= offer_next[EntryW];
      offer_q       <= offer_next[EntryW-1:0];
      offer_mask_q  <= '0;
      if (offer_next[EntryW]) begin
        offer_mask_q[offer_next[EntryW-1:0]] <= 1'b1;
      end
    end
  end

  assign entry_valid_o = offer_valid_q;
  assign entry_o = offer_q;
  assign entries_full_o = entries_full_q;
  assign tags_full_o = tags_full_q;

  //--------------------------------------------------------------------------
  // Lookup pick, then the page read, into a small output queue

  logic [Ids-1:0] ids_free_q;
  logic id_offer_valid_q;
  logic [IdW-1:0] id_offer_q;
  logic [Ids-1:0] id_offer_mask_q;
  logic [IdW:0] id_next;
  logic [EntryW-1:0] id_entry_q[Ids];
  logic lookup_pick;
  logic lookup_pick_valid;
  logic [Entries-1:0] lookup_gnt;
  logic [EntryW-1:0] lookup_entry;
  logic [IdW-1:0] lookup1_id_q;
  logic [EntryW-1:0] lookup1_entry_q;
  logic lookup2_valid_q;
  logic [IdW-1:0] lookup2_id_q;
  logic [FUNC_W-1:0] lookup2_func_q;
  logic [PAGE_W-1:0] lookup2_page;
  logic lookup_queue_ready;
  logic [$clog2(LookupDepth+1)-1:0] lookup_count;

  assign id_next = first_id(ids_free_q & ~id_offer_mask_q);

  fdl_rr_arb #(
      .N    (Entries),
      .GROUP(DMA_GROUP_ENTRIES)
  ) u_lookup_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lookup_req),
      .advance_i  (lookup_pick),
      .gnt_o      (lookup_gnt),
      .gnt_idx_o  (lookup_entry),
      .gnt_valid_o(lookup_pick_valid)
  );

  // Room for the pick now and the two on their way. The page and the function
  // are read a cycle after the pick, to keep their multiplexers off the arbiter.
  // The entry cannot be freed or reallocated in between, because its lookup is
  // out until the result comes back.
  assign lookup_pick = lookup_pick_valid && id_offer_valid_q &&
      32'(lookup_count) + 32'(lookup1_valid_q) + 32'(lookup2_valid_q) < LookupDepth;

  fdl_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(Entries)
  ) u_lookup_page (
      .clk_i  (clk_i),
      .we_i   (alloc_i),
      .waddr_i(alloc_entry_i),
      .wdata_i(alloc_fields_i.page),
      .re_i   (lookup1_valid_q),
      .raddr_i(lookup1_entry_q),
      .rdata_o(lookup2_page)
  );

  // The picked entry's function comes from the registered one-hot grant, which
  // keeps a decoder of the entry number off the limit bits
  logic [Entries-1:0] lookup1_gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup1_gnt_q <= '0;
    end else begin
      lookup1_gnt_q <= lookup_pick ? lookup_gnt : '0;
    end
  end

  always_comb begin
    lookup1_func = '0;
    for (int e = 0; e < Entries; e++) begin
      lookup1_func |= {FUNC_W{lookup1_gnt_q[e]}} & func_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup1_valid_q  <= 1'b0;
      lookup1_id_q     <= '0;
      lookup1_entry_q  <= '0;
      lookup2_valid_q  <= 1'b0;
      lookup2_id_q     <= '0;
      lookup2_func_q   <= '0;
      id_offer_valid_q <= 1'b0;
      id_offer_q       <= '0;
      id_offer_mask_q  <= '0;
    end else begin
      lookup1_valid_q <= lookup_pick;
      if (lookup_pick) begin
        lookup1_id_q    <= id_offer_q;
        lookup1_entry_q <= lookup_entry;
      end
      lookup2_valid_q <= lookup1_valid_q;
      if (lookup1_valid_q) begin
        lookup2_id_q   <= lookup1_id_q;
        lookup2_func_q <= lookup1_func;
      end
      id_offer_valid_q <= id_next[IdW];
      id_offer_q       <= id_next[IdW-1:0];
      id_offer_mask_q  <= '0;
      if (id_next[IdW]) begin
        id_offer_mask_q[id_next[IdW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_pick) begin
      id_entry_q[id_offer_q] <= lookup_entry;
    end
  end

  atc_req_t lookup2;

  assign lookup2 = '{id: lookup2_id_q, func: lookup2_func_q, page: lookup2_page, write: 1'b0};

  fdl_fifo #(
      .WIDTH($bits(atc_req_t)),
      .DEPTH(LookupDepth)
  ) u_lookup_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (lookup2_valid_q),
      .in_ready_o (lookup_queue_ready),
      .in_data_i  (lookup2),
      .out_valid_o(lookup_valid_o),
      .out_ready_i(lookup_ready_i),
      .out_data_o (lookup_o),
      .count_o    (lookup_count)
  );

  //--------------------------------------------------------------------------
  // Results, registered on their way in with their entries. An id is held until
  // its result has been registered, so its entry cannot change in between.

  logic result1_valid_q;
  atc_rsp_t result1_q;
  logic [EntryW-1:0] result_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result1_valid_q <= 1'b0;
      result1_q       <= '0;
      result_entry_q  <= '0;
    end else begin
      result1_valid_q <= result_valid_i;
      if (result_valid_i) begin
        result1_q      <= result_i;
        result_entry_q <= id_entry_q[result_i.id];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Send pick, then the field and translation reads

  logic send_pick;
  logic send_pick_valid;
  logic [Entries-1:0] send_gnt;
  logic [EntryW-1:0] send_entry;
  logic send1_valid_q;
  dma_read_fields_t send1_fields;
  logic [PAGE_W-1:0] send1_page;

  // The ready bits are registered in front of the arbiter, and the entry just
  // picked is cleared from them on the way in. An entry leaves the wait state
  // only through this pick, so a registered bit is never stale.
  logic [Entries-1:0] send_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_req_q <= '0;
    end else begin
      send_req_q <= send_req & ~(send_pick ? send_gnt : '0) & ~np_limit_d;
    end
  end

  fdl_rr_arb #(
      .N    (Entries),
      .GROUP(DMA_GROUP_ENTRIES)
  ) u_send_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (send_req_q),
      .advance_i  (send_pick),
      .gnt_o      (send_gnt),
      .gnt_idx_o  (send_entry),
      .gnt_valid_o(send_pick_valid)
  );

  assign send_pick = send_pick_valid && send_room_i;

  fdl_ram_1r1w #(
      .WIDTH($bits(dma_read_fields_t)),
      .DEPTH(Entries)
  ) u_fields (
      .clk_i  (clk_i),
      .we_i   (alloc_i),
      .waddr_i(alloc_entry_i),
      .wdata_i(alloc_fields_i),
      .re_i   (send_pick),
      .raddr_i(send_entry),
      .rdata_o(send1_fields)
  );

  fdl_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(Entries)
  ) u_xlat_page (
      .clk_i  (clk_i),
      .we_i   (result1_valid_q),
      .waddr_i(result_entry_q),
      .wdata_i(result1_q.page),
      .re_i   (send_pick),
      .raddr_i(send_entry),
      .rdata_o(send1_page)
  );

  // The entry's control bits are read a cycle after the pick, beside its RAM
  // words, to keep their multiplexers off the arbiter. A bit that changed in
  // between can only make the read fail.
  logic [EntryW-1:0] send1_entry_q;
  logic send1_translated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send1_valid_q <= 1'b0;
      send1_entry_q <= '0;
    end else begin
      send1_valid_q <= send_pick;
      if (send_pick) begin
        send1_entry_q <= send_entry;
      end
    end
  end

  assign send1_translated = ats_q[send1_entry_q] && done_q[send1_entry_q] &&
      ok_q[send1_entry_q] && !doomed_q[send1_entry_q];

  always_comb begin
    send_o = '0;
    send_o.entry = send1_entry_q;
    send_o.func = func_q[send1_entry_q];
    send_o.fields = send1_fields;
    send_o.translated = send1_translated;
    send_o.epoch = epoch_q[send1_entry_q];
    send_o.fail = doomed_q[send1_entry_q] ||
        (ats_q[send1_entry_q] && !(done_q[send1_entry_q] && ok_q[send1_entry_q]));
    if (send1_translated) begin
      send_o.fields.page = send1_page;
    end
  end
  assign send_valid_o = send1_valid_q;

  //--------------------------------------------------------------------------
  // Epochs given back, one a cycle

  logic [Entries-1:0] release_gnt;
  logic [EntryW-1:0] release_entry_unused;
  logic release_take;
  logic [FUNC_W-1:0] release_func;
  logic [EPOCH_W-1:0] release_epoch;

  fdl_rr_arb #(
      .N    (Entries),
      .GROUP(DMA_GROUP_ENTRIES)
  ) u_release_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (releasing),
      .advance_i  (release_take),
      .gnt_o      (release_gnt),
      .gnt_idx_o  (release_entry_unused),
      .gnt_valid_o(release_valid_o)
  );

  assign release_take = release_valid_o && release_ready_i;

  // Fields of the released entry straight from the one-hot grant, which skips
  // the index encoder in front of a 128-way multiplexer
  always_comb begin
    release_func  = '0;
    release_epoch = '0;
    for (int e = 0; e < Entries; e++) begin
      release_func |= {FUNC_W{release_gnt[e]}} & func_q[e];
      release_epoch |= {EPOCH_W{release_gnt[e]}} & epoch_q[e];
    end
  end

  assign release_o = '{valid: 1'b1, epoch: release_epoch};

  //--------------------------------------------------------------------------
  // Entry updates

  // A read that ends with its lookup still out waits for the result. A result
  // in the same cycle as the end is taken into account here. A good translation
  // whose epoch did not ride on the read's last request is given back.
  logic result_now_for_end;
  logic end_xlat_ok;
  logic end_to_free, result_to_free;
  dma_read_state_e end_state;

  assign result_now_for_end = result1_valid_q && result_entry_q == end_entry_i;
  assign end_xlat_ok = result_now_for_end ? result1_q.ok :
      (ats_q[end_entry_i] && done_q[end_entry_i] && ok_q[end_entry_i]);

  always_comb begin
    if (out_q[end_entry_i] && !result_now_for_end) begin
      end_state = READ_ORPHAN;
    end else if (end_xlat_ok && !end_marked_i) begin
      end_state = READ_RELEASE;
    end else begin
      end_state = READ_FREE;
    end
  end

  assign end_to_free = end_valid_i && end_state == READ_FREE;
  assign result_to_free = result1_valid_q && state_q[result_entry_q] == READ_ORPHAN && !result1_q.ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: READ_FREE};
      func_q      <= '{default: '0};
      chunks_m1_q <= '{default: '0};
      epoch_q     <= '{default: '0};
      doomed_q    <= '0;
      ats_q       <= '0;
      want_q      <= '0;
      out_q       <= '0;
      done_q      <= '0;
      ok_q        <= '0;
      vc_q        <= '0;
      blocked_q   <= '0;
      ids_free_q  <= '1;
    end else begin
      blocked_q <= blocked_i;

      // Once blocked while it waits, a read fails whenever its turn comes
      for (int e = 0; e < Entries; e++) begin
        if (waiting[e] && blocked_q[func_q[e]]) begin
          doomed_q[e] <= 1'b1;
        end
      end

      if (alloc_i) begin
        state_q[alloc_entry_i]     <= split_done_i ? READ_WAIT : READ_SPLIT;
        func_q[alloc_entry_i]      <= alloc_func_i;
        chunks_m1_q[alloc_entry_i] <= alloc_chunks_m1_i;
        doomed_q[alloc_entry_i]    <= 1'b0;
        ats_q[alloc_entry_i]       <= alloc_ats_i;
        want_q[alloc_entry_i]      <= alloc_ats_i;
        done_q[alloc_entry_i]      <= 1'b0;
        ok_q[alloc_entry_i]        <= 1'b0;
        vc_q[alloc_entry_i]        <= tc_vc_map_i[alloc_fields_i.tc];
      end else if (split_done_i) begin
        state_q[split_done_entry_i] <= READ_WAIT;
      end

      for (int e = 0; e < Entries; e++) begin
        if (lookup_pick && lookup_gnt[e]) begin
          want_q[e] <= 1'b0;
          out_q[e]  <= 1'b1;
        end
      end
      if (lookup_pick) begin
        ids_free_q[id_offer_q] <= 1'b0;
      end

      if (result1_valid_q) begin
        out_q[result_entry_q]    <= 1'b0;
        done_q[result_entry_q]   <= 1'b1;
        ok_q[result_entry_q]     <= result1_q.ok;
        epoch_q[result_entry_q]  <= result1_q.epoch;
        ids_free_q[result1_q.id] <= 1'b1;
        if (state_q[result_entry_q] == READ_ORPHAN) begin
          state_q[result_entry_q] <= result1_q.ok ? READ_RELEASE : READ_FREE;
        end
      end

      // A read that never sent its lookup drops it when picked
      for (int e = 0; e < Entries; e++) begin
        if (send_pick && send_gnt[e]) begin
          state_q[e] <= READ_SEND;
          want_q[e]  <= 1'b0;
        end
      end

      if (end_valid_i) begin
        state_q[end_entry_i] <= end_state;
      end

      for (int e = 0; e < Entries; e++) begin
        if (release_take && release_gnt[e]) begin
          state_q[e] <= READ_FREE;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Per-function counters. Each limit bit is registered from the count as it
  // will be after this cycle. A lookup is counted a cycle after its pick, so a
  // function stops one id short of its limit, which leaves room for the pick in
  // between. Frees and results are counted a cycle late, which only holds a
  // limit a cycle longer. The allocation comes late in the cycle, so counts and
  // limit bits are worked out with and without it, and it only selects.

  logic [EntryCountW-1:0] entries_count_q[NUM_FUNCTIONS];
  logic [IdCountW-1:0] lookups_count_q[NUM_FUNCTIONS];
  logic [TagCountW-1:0] tags_count_q[NUM_FUNCTIONS];
  logic [EntryCountW-1:0] entries_count_d[NUM_FUNCTIONS];
  logic [IdCountW-1:0] lookups_count_d[NUM_FUNCTIONS];
  logic [TagCountW-1:0] tags_count_d[NUM_FUNCTIONS];
  func_vec_t entries_full_d, tags_full_d;
  func_vec_t lookups_full_kept, lookups_full_added;
  logic [Entries-1:0] lookup_limit_d;
  logic freed_end_q, freed_result_q, freed_release_q, answered_q;
  logic [FUNC_W-1:0] freed_end_func_q, freed_result_func_q, freed_release_func_q;
  logic [FUNC_W-1:0] answered_func_q;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_end_q          <= 1'b0;
      freed_result_q       <= 1'b0;
      freed_release_q      <= 1'b0;
      answered_q           <= 1'b0;
      freed_end_func_q     <= '0;
      freed_result_func_q  <= '0;
      freed_release_func_q <= '0;
      answered_func_q      <= '0;
    end else begin
      freed_end_q          <= end_to_free;
      freed_result_q       <= result_to_free;
      freed_release_q      <= release_take;
      answered_q           <= result1_valid_q;
      freed_end_func_q     <= func_q[end_entry_i];
      freed_result_func_q  <= func_q[result_entry_q];
      freed_release_func_q <= release_func;
      answered_func_q      <= func_q[result_entry_q];
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      logic [1:0] freed;
      logic [EntryCountW-1:0] entries_kept, entries_added;
      logic [TagCountW-1:0] tags_kept, tags_added;
      logic [IdCountW-1:0] lookups_kept, lookups_added;
      logic allocated;

      freed = 2'(freed_end_q && int'(freed_end_func_q) == f) +
          2'(freed_result_q && int'(freed_result_func_q) == f) +
          2'(freed_release_q && int'(freed_release_func_q) == f);
      entries_kept = entries_count_q[f] - EntryCountW'(freed);
      entries_added = entries_kept + 1'b1;
      tags_kept = tags_count_q[f] - TagCountW'(chunk_done_i && int'(chunk_done_func_i) == f);
      tags_added = tags_kept + TagCountW'(alloc_chunks_m1_i) + 1'b1;
      allocated = alloc_i && int'(alloc_func_i) == f;

      entries_count_d[f] = allocated ? entries_added : entries_kept;
      entries_full_d[f] = allocated ? entries_added >= EntryCountW'(DMA_READ_FUNC_ENTRIES) :
          entries_kept >= EntryCountW'(DMA_READ_FUNC_ENTRIES);
      tags_count_d[f] = allocated ? tags_added : tags_kept;
      tags_full_d[f] = allocated ?
          tags_added > TagCountW'(DMA_READ_FUNC_TAGS - DMA_READ_CHUNKS) :
          tags_kept > TagCountW'(DMA_READ_FUNC_TAGS - DMA_READ_CHUNKS);

      lookups_kept = lookups_count_q[f] - IdCountW'(answered_q && int'(answered_func_q) == f);
      lookups_added = lookups_kept + 1'b1;
      lookups_full_kept[f] = lookups_kept >= IdCountW'(DMA_READ_FUNC_LOOKUPS - 1);
      lookups_full_added[f] = lookups_added >= IdCountW'(DMA_READ_FUNC_LOOKUPS - 1);
      lookups_count_d[f] = lookup1_valid_q && int'(lookup1_func) == f ? lookups_added :
          lookups_kept;
    end
  end

  // Every entry keeps its own copy of its function's id limit bit, to keep the
  // multiplexer over the functions out of the lookup pick. The function of the
  // pick in flight arrives late through its own multiplexer, so it only selects
  // between limit bits worked out with and without that pick.
  logic pick_full;

  assign pick_full = lookups_full_added[lookup1_func];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      lookup_limit_d[e] = lookup1_valid_q && func_q[e] == lookup1_func ? pick_full :
          lookups_full_kept[func_q[e]];
    end
    if (alloc_i) begin
      lookup_limit_d[alloc_entry_i] = lookup1_valid_q && alloc_func_i == lookup1_func ?
          pick_full : lookups_full_kept[alloc_func_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_count_q <= '{default: '0};
      lookups_count_q <= '{default: '0};
      tags_count_q    <= '{default: '0};
      entries_full_q  <= '0;
      tags_full_q     <= '0;
      lookup_limit_q  <= '0;
    end else begin
      entries_count_q <= entries_count_d;
      lookups_count_q <= lookups_count_d;
      tags_count_q    <= tags_count_d;
      entries_full_q  <= entries_full_d;
      tags_full_q     <= tags_full_d;
      lookup_limit_q  <= lookup_limit_d;
    end
  end

  //--------------------------------------------------------------------------
  // Non-posted shares
  //
  // The count takes a read two cycles after its pick and the mask reaches the arbiter a
  // cycle later, so a pick sees neither itself nor the two picks before it. We therefore
  // mask 48 short of the share and of the total, room for three reads of 16 pieces. A
  // function that holds pieces is also masked past a total of DMA_READ_NP_HOLDER_OPEN, so
  // such functions hold at most 48 more than that. The limit is 112 and not the 96 that
  // would keep them within the 144 open to the others, because at 96 the reads that wait
  // behind their own function's writes masked every function in plain traffic. A read
  // that will fail is never masked and takes nothing, so a reset never waits for the
  // store. The mask leaves out the requests given back in the cycle, to keep their
  // subtraction off its path, which only holds a read a cycle longer.
  //
  // The stall mask takes an entry's VC from the TC to VC map at its acceptance, while the
  // sender maps the TC again at each piece. A map changed while a read waits therefore only
  // makes the mask look at the VC that the read had.

  logic [NpCountW-1:0] np_count_q[NUM_FUNCTIONS], np_count_d[NUM_FUNCTIONS];
  logic [NpTotalW-1:0] np_total_q, np_total_d;
  func_vec_t np_full_d, np_holds_d;
  logic np_total_full_d, np_reserve_d;
  logic np_take_q;
  logic [FUNC_W-1:0] np_take_func_q;
  logic [DMA_CHUNK_IDX_W:0] np_take_pieces, np_take_pieces_q;
  logic [NpCountW-1:0] np_share_open_q;
  logic [NpTotalW-1:0] np_total_open_q, np_reserve_open_q;
  logic np_done_q;
  logic [FUNC_W-1:0] np_done_func_q;
  func_vec_t [NUM_VCS-1:0] stall_q, closed;
  logic [Entries-1:0] will_fail;

  assign np_take_pieces = (DMA_CHUNK_IDX_W + 1)'(chunks_m1_q[send1_entry_q]) + 1'b1;

  // The requests read back are registered at the port before they are counted, and the
  // stalls where they enter, since they come from the far side of the transmit queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_take_q         <= 1'b0;
      np_take_func_q    <= '0;
      np_take_pieces_q  <= '0;
      np_share_open_q   <= NpCountW'(NpShareOpen);
      np_total_open_q   <= NpTotalW'(NpTotalOpen);
      np_reserve_open_q <= NpTotalW'(NpReserveOpen);
      np_done_q         <= 1'b0;
      np_done_func_q    <= '0;
      stall_q           <= '0;
    end else begin
      np_take_q         <= send1_valid_q && !send_o.fail;
      np_take_func_q    <= send_o.func;
      np_take_pieces_q  <= np_take_pieces;
      np_share_open_q   <= NpCountW'(NpShareOpen) - NpCountW'(np_take_pieces);
      np_total_open_q   <= NpTotalW'(NpTotalOpen) - NpTotalW'(np_take_pieces);
      np_reserve_open_q <= NpTotalW'(NpReserveOpen) - NpTotalW'(np_take_pieces);
      np_done_q         <= np_done_i;
      np_done_func_q    <= np_done_func_i;
      stall_q           <= posted_stall_i;
    end
  end

  // The full bits compare the counts with the open limit less the pieces of the read
  // taken in the cycle, which is registered a cycle ahead, so no add sits between np_take_q
  // and the send ready bits. Within the bounds checked below, count + pieces > limit is the
  // same as count > limit - pieces. A select between the sums with and without the take
  // was folded back into the add by synthesis. The two total bits join each entry's bit
  // after its function's bits are selected, because ANDed into those the reserve bit
  // took some 400 ps of the mask's slack.
  always_comb begin
    logic [NpTotalW-1:0] total_taken;
    total_taken = np_total_q + (np_take_q ? NpTotalW'(np_take_pieces_q) : '0);
    np_total_d = total_taken - NpTotalW'(np_done_q) - NpTotalW'(uncount_i);
    np_total_full_d = np_take_q ? np_total_q > np_total_open_q :
        np_total_q > NpTotalW'(NpTotalOpen);
    np_reserve_d = np_take_q ? np_total_q > np_reserve_open_q :
        np_total_q > NpTotalW'(NpReserveOpen);
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      logic [NpCountW-1:0] taken;
      logic take;
      take = np_take_q && int'(np_take_func_q) == f;
      taken = np_count_q[f] + (take ? NpCountW'(np_take_pieces_q) : '0);
      np_count_d[f] = taken - NpCountW'(np_done_q && int'(np_done_func_q) == f) -
          NpCountW'(uncount_i && int'(uncount_func_i) == f);
      np_full_d[f] = take ? np_count_q[f] > np_share_open_q :
          np_count_q[f] > NpCountW'(NpShareOpen);
      np_holds_d[f] = take || np_count_q[f] != '0;
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      closed[vc] = np_full_d | stall_q[vc];
    end
    for (int e = 0; e < Entries; e++) begin
      will_fail[e] = doomed_q[e] || (ats_q[e] && done_q[e] && !ok_q[e]);
      np_limit_d[e] = (closed[vc_q[e]][func_q[e]] || np_total_full_d ||
                       (np_reserve_d && np_holds_d[func_q[e]])) && !will_fail[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_count_q <= '{default: '0};
      np_total_q <= '0;
    end else begin
      np_count_q <= np_count_d;
      np_total_q <= np_total_d;
    end
  end

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_np_check
    `FDL_ASSERT(NpFullAsSum,
                np_full_d[f] == (32'(np_count_q[f]) +
                (np_take_q && int'(np_take_func_q) == f ? 32'(np_take_pieces_q) : 0) > NpShareOpen))
    `FDL_ASSERT(NpSharesBounded, np_count_q[f] <= NpCountW'(DMA_READ_NP_SHARE))
    `FDL_ASSERT(NpShareReturned,
                np_count_q[f] >= NpCountW'(np_done_q && int'(np_done_func_q) == f) +
                    NpCountW'(uncount_i && int'(uncount_func_i) == f))
  end
  `FDL_ASSERT(NpTotalBounded, np_total_q <= NpTotalW'(DMA_READ_NP_TOTAL))
  `FDL_ASSERT(
      NpTotalFullAsSum,
      np_total_full_d == (32'(np_total_q) + (np_take_q ? 32'(np_take_pieces_q) : 0) > NpTotalOpen))
  `FDL_ASSERT(NpTotalReturned, np_total_q >= NpTotalW'(np_done_q) + NpTotalW'(uncount_i))
  `FDL_ASSERT(
      NpReserveAsSum,
      np_reserve_d == (32'(np_total_q) + (np_take_q ? 32'(np_take_pieces_q) : 0) > NpReserveOpen))
  `FDL_COVER(FunctionAtNpShare, (send_req & np_limit_d) != '0)
  `FDL_COVER(NpReserveClosed, np_reserve_d && !np_total_full_d && (np_holds_d & ~np_full_d) != '0)

`ifndef SYNTHESIS
  // A read of a stalled function and VC that is not failing is never picked a cycle later
  logic [Entries-1:0] stalled_entry, stalled_entry_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      stalled_entry[e] = stall_q[vc_q[e]][func_q[e]] && !will_fail[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_entry_q <= '0;
    end else begin
      stalled_entry_q <= stalled_entry;
    end
  end

  `FDL_ASSERT(StalledReadNotPicked, send_pick |-> !stalled_entry_q[send_entry])
  `FDL_COVER(StalledReadWaits, (send_req & stalled_entry) != '0)

  // A counted read of a function that held pieces when its mask bit was formed, two cycles
  // before it reaches the sender, leaves the total at most 48 above the holders' limit once
  // it is counted. The two reads picked just before it are already in the count or the take
  // by then.
  func_vec_t holds_as_sum, holds_as_sum_q, holds_at_pick_q;
  logic [31:0] total_once_counted;

  always_comb begin
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      holds_as_sum[f] = 32'(np_count_q[f]) +
          (np_take_q && int'(np_take_func_q) == f ? 32'(np_take_pieces_q) : 0) != 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_as_sum_q  <= '0;
      holds_at_pick_q <= '0;
    end else begin
      holds_as_sum_q  <= holds_as_sum;
      holds_at_pick_q <= holds_as_sum_q;
    end
  end

  assign total_once_counted = 32'(np_total_q) + (np_take_q ? 32'(np_take_pieces_q) : 0) +
      32'(np_take_pieces);

  `FDL_ASSERT(HeldPickWithinReserve,
              send1_valid_q && !send_o.fail && holds_at_pick_q[send_o.func] |->
                  total_once_counted <= NpReserveOpen + NpUnseen)
  `FDL_COVER(HeldPickAtReserve,
             send1_valid_q && !send_o.fail && holds_at_pick_q[send_o.func] &&
                 total_once_counted > NpReserveOpen + 2 * DMA_READ_CHUNKS)
  `FDL_COVER(HeldPickPastTotalOpen,
             send1_valid_q && !send_o.fail && holds_at_pick_q[send_o.func] &&
                 total_once_counted > NpTotalOpen)
  `FDL_COVER(ReserveTakenByIdle,
             send1_valid_q && !send_o.fail && !holds_at_pick_q[send_o.func] &&
                 total_once_counted > NpTotalOpen)
`endif

  //--------------------------------------------------------------------------
  // Checks

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_count_check
    `FDL_ASSERT(EntriesWithinLimit, entries_count_q[f] <= EntryCountW'(DMA_READ_FUNC_ENTRIES))
    `FDL_ASSERT(LookupsWithinLimit, lookups_count_q[f] <= IdCountW'(DMA_READ_FUNC_LOOKUPS))
    `FDL_ASSERT(TagsWithinLimit, tags_count_q[f] <= TagCountW'(DMA_READ_FUNC_TAGS))
  end

  `FDL_ASSERT(AllocFree, alloc_i |-> state_q[alloc_entry_i] == READ_FREE)
  `FDL_ASSERT(AllocOffered, alloc_i |-> entry_valid_o && alloc_entry_i == entry_o)
  `FDL_ASSERT(SplitDoneOfSplit,
              split_done_i && !alloc_i |-> state_q[split_done_entry_i] == READ_SPLIT)
  `FDL_ASSERT(ResultForOutEntry,
              result1_valid_q |-> !ids_free_q[result1_q.id] && out_q[result_entry_q])
  `FDL_ASSERT(EndOfSending, end_valid_i |-> state_q[end_entry_i] == READ_SEND)
  `FDL_ASSERT(SendPickAfterSplit, send_pick |-> state_q[send_entry] == READ_WAIT)
  `FDL_ASSERT(LookupQueueRoom, lookup2_valid_q |-> lookup_queue_ready)
  `FDL_ASSERT(LookupGrantHeld,
              lookup1_gnt_q == (lookup1_valid_q ? Entries'(1) << lookup1_entry_q : '0))
  `FDL_ASSERT(PickedEntryHeld, lookup1_valid_q |-> out_q[lookup1_entry_q] && !free[lookup1_entry_q])
  `FDL_ASSERT(OutOnlyWhileHeld, (out_q & free) == '0)
  `FDL_ASSERT_KNOWN(EntryValidKnown, entry_valid_o)
  `FDL_COVER(PassedAMiss, send_pick && (waiting & ats_q & ~done_q) != '0)
  `FDL_COVER(Orphaned, end_valid_i && end_state == READ_ORPHAN)
  `FDL_COVER(MarkedWhileSplit, split_done_i && !alloc_i && doomed_q[split_done_entry_i])
  `FDL_COVER(FunctionAtEntryLimit, entries_full_q != '0)
  `FDL_COVER(FunctionAtLookupLimit, (waiting & want_q & ~doomed_q & lookup_limit_q) != '0)

endmodule
