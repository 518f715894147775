// Writes held from AW until B, with their parking space, lookups and ordering
//
// Entries form a ring in AW order. Each reserves its lines of the parking ring
// when its AW is taken, gets a lookup id from a pool of 32 when it needs one, and
// is picked for the parking reader once its beats are in, its translation is back
// and, unless relaxed, every earlier write of its function and VC has been picked.
// B responses go in AW order per ID, and the ring head is freed after its own.

`include "fdl_assert.svh"

module fdl_dma_write_table #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned Entries = fdl_dma_pkg::DMA_WRITE_ENTRIES,
    localparam int unsigned EntryW = $clog2(Entries),
    localparam int unsigned ParkW = $clog2(fdl_dma_pkg::DMA_PARK_LINES)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      aw_valid_i,
    output logic                      aw_ready_o,
    input  fdl_dma_pkg::dma_axi_req_t aw_i,
    input  logic                      w_valid_i,
    output logic                      w_ready_o,

    input logic               [7:0] tc_vc_map_i,
    input logic                     link_up_i,
    input fdl_pkg::func_vec_t       func_in_reset_i,
    input fdl_pkg::func_vec_t       ats_enable_i,

    // Registered parking write, one cycle after its beat
    output logic             park_we_o,
    output logic [ParkW-1:0] park_waddr_o,

    output logic              lookup_valid_o,
    output fdl_pkg::atc_req_t lookup_o,
    input  logic              lookup_ready_i,
    input  logic              result_valid_i,
    input  fdl_pkg::atc_rsp_t result_i,

    output logic                         pick_valid_o,
    output fdl_dma_pkg::dma_write_pick_t pick_o,
    input  logic                         pick_ready_i,

    // End of a write in the stages, its TLPs queued or dropped
    input logic              done_valid_i,
    input logic [EntryW-1:0] done_entry_i,
    input logic [       1:0] done_resp_i,

    output logic [fdl_pkg::AXI_ID_W-1:0] b_id_o,
    output logic [                  1:0] b_resp_o,
    output logic                         b_valid_o,
    input  logic                         b_ready_i,

    output fdl_pkg::func_vec_t func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned Lookups = DMA_WRITE_LOOKUPS;
  localparam int unsigned LookupW = $clog2(Lookups);
  localparam int unsigned ParkLines = DMA_PARK_LINES;
  localparam int unsigned OrderKeys = 2 ** (FUNC_W + 1);
  localparam int unsigned Ids = 2 ** AXI_ID_W;

  // Entry state
  logic [Entries-1:0] valid_q;
  dma_axi_req_t req_q[Entries];
  dma_xlat_t xlat_q[Entries];
  logic [Entries-1:0] vc_q;
  logic [Entries-1:0] in_reset_q;
  logic [Entries-1:0] link_lost_q;
  logic [Entries-1:0] bad_q;
  logic [ParkW-1:0] base_q[Entries];
  logic [Entries-1:0] filled_q;
  logic [Entries-1:0] picked_q;
  logic [Entries-1:0] settled_q;
  logic [Entries-1:0] order_wait_q;
  logic [EntryW-1:0] order_pred_q[Entries];
  logic [Entries-1:0] done_q;
  logic [1:0] resp_q[Entries];
  logic [Entries-1:0] b_wait_q;
  logic [EntryW-1:0] b_pred_q[Entries];
  logic [Entries-1:0] b_sent_q;

  logic open_q;
  logic [EntryW-1:0] head_q, tail_q, fill_q;
  logic [EntryW:0] count_q, fill_count_q;
  logic [7:0] fill_beat_q;
  logic [ParkW-1:0] park_alloc_q;
  logic [ParkW:0] park_used_q;
  logic park_room_q;
  logic [EntryW-1:0] last_order_q[OrderKeys];
  logic [EntryW-1:0] last_id_q[Ids];

  //--------------------------------------------------------------------------
  // AW intake

  logic alloc;
  logic aw_valid_q;
  logic aw_in_reset_q;
  logic aw_link_lost_q;
  dma_axi_req_t aw_cur;
  logic [FUNC_W-1:0] aw_func;
  logic aw_vc;
  logic aw_bad;
  logic aw_lookup;
  logic [FUNC_W:0] aw_key;
  logic [EntryW-1:0] aw_order_pred, aw_b_pred;
  logic aw_order_wait, aw_b_wait;
  logic [8:0] aw_lines;

  assign aw_func = aw_cur.user[FUNC_W-1:0];
  assign aw_vc = tc_vc_map_i[aw_cur.user[8:6]];
  assign aw_bad = dma_bad_shape(aw_cur.addr[11:7], aw_cur.len, aw_cur.size, aw_cur.burst);
  assign aw_lookup = int'(aw_func) < NUM_FUNCTIONS && ats_enable_i[aw_func] && !aw_bad;
  assign aw_key = {aw_func, aw_vc};
  assign aw_lines = aw_bad ? 9'd0 : 9'(aw_cur.len) + 9'd1;

  // The AW is registered before it takes an entry, which keeps the ID and
  // function lookups of the order tables off the input pins. Ready comes from
  // registers only.
  assign alloc = aw_valid_q && count_q != (EntryW + 1)'(Entries) && park_room_q;
  assign aw_ready_o = open_q && (!aw_valid_q || alloc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q     <= 1'b0;
      aw_in_reset_q  <= 1'b0;
      aw_link_lost_q <= 1'b0;
      aw_cur         <= '0;
    end else if (aw_ready_o) begin
      aw_valid_q <= aw_valid_i;
      if (aw_valid_i) begin
        aw_cur         <= aw_i;
        aw_in_reset_q  <= int'(aw_i.user[FUNC_W-1:0]) < NUM_FUNCTIONS &&
            func_in_reset_i[aw_i.user[FUNC_W-1:0]];
        aw_link_lost_q <= !link_up_i;
      end
    end else if (!link_up_i) begin
      aw_link_lost_q <= 1'b1;
    end
  end

  // The latest earlier entry of the same function and VC, and of the same ID,
  // while it still holds back the new one
  assign aw_order_pred = last_order_q[aw_key];
  assign aw_order_wait = valid_q[aw_order_pred] && !settled_q[aw_order_pred] &&
      {req_q[aw_order_pred].user[FUNC_W-1:0], vc_q[aw_order_pred]} == aw_key;
  assign aw_b_pred = last_id_q[aw_cur.id];
  assign aw_b_wait = valid_q[aw_b_pred] && !b_sent_q[aw_b_pred] &&
      req_q[aw_b_pred].id == aw_cur.id;

  //--------------------------------------------------------------------------
  // W intake into the parking ring

  logic w_accept;
  logic fill_last;
  logic park_we_q;
  logic [ParkW-1:0] park_waddr_q;
  logic fill_done_q;
  logic [EntryW-1:0] fill_done_entry_q;

  assign w_ready_o = fill_count_q != '0;
  assign w_accept = w_valid_i && w_ready_o;
  assign fill_last = fill_beat_q == req_q[fill_q].len;

  // An entry counts as filled only once its last write has reached the RAM, so
  // the reader never reads a line in the cycle it is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q            <= '0;
      fill_beat_q       <= '0;
      park_we_q         <= 1'b0;
      park_waddr_q      <= '0;
      fill_done_q       <= 1'b0;
      fill_done_entry_q <= '0;
    end else begin
      park_we_q   <= w_accept && !bad_q[fill_q];
      fill_done_q <= w_accept && fill_last;
      if (w_accept) begin
        park_waddr_q      <= base_q[fill_q] + ParkW'(fill_beat_q);
        fill_done_entry_q <= fill_q;
        fill_beat_q       <= fill_last ? '0 : fill_beat_q + 1'b1;
        if (fill_last) begin
          fill_q <= fill_q + 1'b1;
        end
      end
    end
  end

  assign park_we_o = park_we_q;
  assign park_waddr_o = park_waddr_q;

  //--------------------------------------------------------------------------
  // Lookups in AW order, each with an id from the pool

  logic lookup_push_ready;
  logic lookup_head_valid;
  logic [EntryW-1:0] lookup_head;
  logic [EntryW:0] lookup_count_unused;
  logic [Lookups-1:0] id_busy_q;
  logic [EntryW-1:0] id_entry_q[Lookups];
  logic [LookupW-1:0] free_id;
  logic lookup_load;
  logic lookup_valid_q;
  atc_req_t lookup_q;
  logic [EntryW-1:0] result_entry;

  fdl_fifo #(
      .WIDTH(EntryW),
      .DEPTH(Entries)
  ) u_lookup_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc && aw_lookup),
      .in_ready_o (lookup_push_ready),
      .in_data_i  (tail_q),
      .out_valid_o(lookup_head_valid),
      .out_ready_i(lookup_load),
      .out_data_o (lookup_head),
      .count_o    (lookup_count_unused)
  );

  always_comb begin
    free_id = '0;
    for (int i = Lookups - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) free_id = LookupW'(i);
    end
  end

  // The lookup is registered with its id, so it stays put while the cache waits
  assign lookup_load = lookup_head_valid && !(&id_busy_q) &&
      (!lookup_valid_q || lookup_ready_i);
  assign result_entry = id_entry_q[result_i.id[LookupW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_q       <= '0;
      id_busy_q      <= '0;
      id_entry_q     <= '{default: '0};
    end else begin
      if (lookup_load) begin
        lookup_valid_q      <= 1'b1;
        lookup_q            <= '{
            id: free_id,
            func: req_q[lookup_head].user[FUNC_W-1:0],
            page: req_q[lookup_head].addr[AXI_ADDR_W-1:PAGE_SHIFT],
            write: 1'b1
        };
        id_busy_q[free_id]  <= 1'b1;
        id_entry_q[free_id] <= lookup_head;
      end else if (lookup_ready_i) begin
        lookup_valid_q <= 1'b0;
      end
      if (result_valid_i) begin
        id_busy_q[result_i.id[LookupW-1:0]] <= 1'b0;
      end
    end
  end

  assign lookup_valid_o = lookup_valid_q;
  assign lookup_o = lookup_q;

  //--------------------------------------------------------------------------
  // Pick for the parking reader

  logic [Entries-1:0] fast_settled;
  logic [Entries-1:0] order_clear;
  logic [Entries-1:0] b_clear;
  logic [Entries-1:0] ready_to_go;
  logic [Entries-1:0] pick_gnt_unused;
  logic [EntryW-1:0] pick_entry;
  logic pick_any;
  logic pick_load;
  logic pick_valid_q;
  dma_write_pick_t pick_q;

  // A strict write is picked only when every earlier one of its function and VC
  // has been, so once picked it also stands for them. That lets the next strict
  // write go in the following cycle instead of waiting for the settle register.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      fast_settled[e] = settled_q[e] || (picked_q[e] && !req_q[e].user[9]);
    end
    for (int e = 0; e < Entries; e++) begin
      order_clear[e] = !order_wait_q[e] || fast_settled[order_pred_q[e]];
      b_clear[e] = !b_wait_q[e] || b_sent_q[b_pred_q[e]];
      ready_to_go[e] = valid_q[e] && !picked_q[e] && filled_q[e] &&
          (!xlat_q[e].needed || xlat_q[e].done) && (req_q[e].user[9] || order_clear[e]);
    end
  end

  assign pick_load = pick_any && (!pick_valid_q || pick_ready_i);

  fdl_rr_arb #(
      .N(Entries)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready_to_go),
      .advance_i  (pick_load),
      .gnt_o      (pick_gnt_unused),
      .gnt_idx_o  (pick_entry),
      .gnt_valid_o(pick_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
    end else if (pick_load) begin
      pick_valid_q <= 1'b1;
      pick_q       <= '{
          entry: pick_entry,
          req: req_q[pick_entry],
          vc: vc_q[pick_entry],
          xlat: xlat_q[pick_entry],
          base: base_q[pick_entry],
          in_reset: in_reset_q[pick_entry],
          link_lost: link_lost_q[pick_entry],
          bad_shape: bad_q[pick_entry]
      };
    end else if (pick_ready_i) begin
      pick_valid_q <= 1'b0;
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_o = pick_q;

  //--------------------------------------------------------------------------
  // B in AW order per ID

  logic [Entries-1:0] b_ready_to_go;
  logic [Entries-1:0] b_gnt_unused;
  logic [EntryW-1:0] b_entry;
  logic b_any;
  logic b_load;
  logic b_valid_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;

  assign b_ready_to_go = valid_q & done_q & ~b_sent_q & b_clear;
  assign b_load = b_any && (!b_valid_q || b_ready_i);

  fdl_rr_arb #(
      .N(Entries)
  ) u_b_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (b_ready_to_go),
      .advance_i  (b_load),
      .gnt_o      (b_gnt_unused),
      .gnt_idx_o  (b_entry),
      .gnt_valid_o(b_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_id_q    <= req_q[b_entry].id;
      b_resp_q  <= resp_q[b_entry];
    end else if (b_ready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_id_o = b_id_q;
  assign b_resp_o = b_resp_q;

  //--------------------------------------------------------------------------
  // Ring

  logic head_free;
  logic [8:0] head_lines;
  logic [ParkW:0] park_used_d;

  assign head_free = valid_q[head_q] && b_sent_q[head_q] && settled_q[head_q] && filled_q[head_q];
  assign head_lines = bad_q[head_q] ? 9'd0 : 9'(req_q[head_q].len) + 9'd1;
  assign park_used_d = park_used_q + (ParkW + 1)'(alloc ? aw_lines : 9'd0) -
      (ParkW + 1)'(head_free ? head_lines : 9'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      fill_count_q <= '0;
      park_alloc_q <= '0;
      park_used_q  <= '0;
      park_room_q  <= 1'b0;
      last_order_q <= '{default: '0};
      last_id_q    <= '{default: '0};
    end else begin
      open_q       <= 1'b1;
      park_used_q  <= park_used_d;
      park_room_q  <= park_used_d <= (ParkW + 1)'(ParkLines - DMA_PARK_BURST);
      count_q      <= count_q + (EntryW + 1)'(alloc) - (EntryW + 1)'(head_free);
      fill_count_q <= fill_count_q + (EntryW + 1)'(alloc) -
          (EntryW + 1)'(w_accept && fill_last);
      if (alloc) begin
        tail_q                 <= tail_q + 1'b1;
        park_alloc_q           <= park_alloc_q + aw_lines;
        last_order_q[aw_key]   <= tail_q;
        last_id_q[aw_cur.id]     <= tail_q;
      end
      if (head_free) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Entry updates

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      xlat_q       <= '{default: '0};
      vc_q         <= '0;
      in_reset_q   <= '0;
      link_lost_q  <= '0;
      bad_q        <= '0;
      base_q       <= '{default: '0};
      filled_q     <= '0;
      picked_q     <= '0;
      settled_q    <= '0;
      order_wait_q <= '0;
      order_pred_q <= '{default: '0};
      done_q       <= '0;
      resp_q       <= '{default: '0};
      b_wait_q     <= '0;
      b_pred_q     <= '{default: '0};
      b_sent_q     <= '0;
    end else begin
      // Waits end when the entry waited on settles or sends its B
      for (int e = 0; e < Entries; e++) begin
        if (order_clear[e]) begin
          order_wait_q[e] <= 1'b0;
        end
        if (valid_q[e] && picked_q[e] && order_clear[e]) begin
          settled_q[e] <= 1'b1;
        end
        if (b_clear[e]) begin
          b_wait_q[e] <= 1'b0;
        end
      end

      if (fill_done_q) begin
        filled_q[fill_done_entry_q] <= 1'b1;
      end
      if (pick_load) begin
        picked_q[pick_entry] <= 1'b1;
      end
      if (done_valid_i) begin
        done_q[done_entry_i] <= 1'b1;
        resp_q[done_entry_i] <= done_resp_i;
      end
      if (b_load) begin
        b_sent_q[b_entry] <= 1'b1;
      end
      if (result_valid_i) begin
        xlat_q[result_entry].done  <= 1'b1;
        xlat_q[result_entry].ok    <= result_i.ok;
        xlat_q[result_entry].page  <= result_i.page;
        xlat_q[result_entry].epoch <= result_i.epoch;
      end
      if (head_free) begin
        valid_q[head_q] <= 1'b0;
      end

      // A reset that meets a write before it is picked fails it, also when the
      // reset has ended by then
      for (int e = 0; e < Entries; e++) begin
        if (valid_q[e] && !picked_q[e] && int'(req_q[e].user[FUNC_W-1:0]) < NUM_FUNCTIONS &&
            func_in_reset_i[req_q[e].user[FUNC_W-1:0]]) begin
          in_reset_q[e] <= 1'b1;
        end
      end

      // Likewise a link down, so that no write leaves in the next link session
      // with a translation or a lookup of the one before
      for (int e = 0; e < Entries; e++) begin
        if (valid_q[e] && !picked_q[e] && !link_up_i) begin
          link_lost_q[e] <= 1'b1;
        end
      end

      if (alloc) begin
        valid_q[tail_q]      <= 1'b1;
        xlat_q[tail_q]       <= '{needed: aw_lookup, done: 1'b0, ok: 1'b0, page: '0, epoch: '0};
        vc_q[tail_q]         <= aw_vc;
        in_reset_q[tail_q]   <= aw_in_reset_q ||
            (int'(aw_func) < NUM_FUNCTIONS && func_in_reset_i[aw_func]);
        link_lost_q[tail_q]  <= aw_link_lost_q || !link_up_i;
        bad_q[tail_q]        <= aw_bad;
        base_q[tail_q]       <= park_alloc_q;
        filled_q[tail_q]     <= 1'b0;
        picked_q[tail_q]     <= 1'b0;
        settled_q[tail_q]    <= 1'b0;
        order_wait_q[tail_q] <= aw_order_wait;
        order_pred_q[tail_q] <= aw_order_pred;
        done_q[tail_q]       <= 1'b0;
        b_wait_q[tail_q]     <= aw_b_wait;
        b_pred_q[tail_q]     <= aw_b_pred;
        b_sent_q[tail_q]     <= 1'b0;
      end
    end
  end

  // Reset so that synthesis keeps the entries in flops, which many ports read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '{default: '0};
    end else if (alloc) begin
      req_q[tail_q] <= aw_cur;
    end
  end

  //--------------------------------------------------------------------------
  // Busy functions

  // A write counts from AW until it is done in the stages, unless a reset of its
  // function met it before it was picked. Such a write holds nothing of the
  // function and may wait for a lookup id behind other functions' misses.
  always_comb begin
    func_busy_o = '0;
    if (aw_valid_q && !aw_in_reset_q && int'(aw_func) < NUM_FUNCTIONS) begin
      func_busy_o[aw_func] = 1'b1;
    end
    for (int e = 0; e < Entries; e++) begin
      if (valid_q[e] && !done_q[e] && !in_reset_q[e] &&
          int'(req_q[e].user[FUNC_W-1:0]) < NUM_FUNCTIONS) begin
        func_busy_o[req_q[e].user[FUNC_W-1:0]] = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(LookupPushRoom, alloc && aw_lookup |-> lookup_push_ready)
  `FDL_ASSERT(LookupHeld, lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable(lookup_o))
  `FDL_ASSERT(ResultForBusyId,
              result_valid_i |-> int'(result_i.id) < Lookups && id_busy_q[result_i.id[LookupW-1:0]])
  `FDL_ASSERT(ResultForWaitingEntry,
              result_valid_i |-> valid_q[result_entry] && xlat_q[result_entry].needed && !xlat_q[result_entry].done)
  `FDL_ASSERT(PickHeld, pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(pick_o))
  `FDL_ASSERT(BHeld, b_valid_o && !b_ready_i |=> b_valid_o && $stable({b_id_o, b_resp_o}))
  `FDL_ASSERT(DoneForPicked,
              done_valid_i |-> valid_q[done_entry_i] && picked_q[done_entry_i] && !done_q[done_entry_i])
  `FDL_ASSERT(TailFree, alloc |-> !valid_q[tail_q])
  `FDL_ASSERT(FillBehindTail, w_accept |-> valid_q[fill_q] && !filled_q[fill_q])
  `FDL_ASSERT(ParkNeverOver, park_used_q <= (ParkW + 1)'(ParkLines))
  `FDL_ASSERT(CountInRange, count_q <= (EntryW + 1)'(Entries) && fill_count_q <= count_q)
  `FDL_ASSERT(FreeWhenDone, head_free |-> done_q[head_q])
  // A strict write never leaves before an earlier one of its function and VC
  // Every write waiting through a link down stays marked to fail
  `FDL_ASSERT(LinkLossMarked,
              !link_up_i |=> ($past(valid_q & ~picked_q) & valid_q & ~picked_q & ~link_lost_q) == '0)
  `FDL_ASSERT(StrictInOrder, pick_load |-> req_q[pick_entry].user[9] || order_clear[pick_entry])
  `FDL_ASSERT_KNOWN(AwReadyKnown, aw_ready_o)
  `FDL_ASSERT_KNOWN(WReadyKnown, w_ready_o)
  `FDL_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `FDL_COVER(PassedAMiss, pick_load && (valid_q & ~picked_q & filled_q & ~done_q) != ready_to_go)
  `FDL_COVER(RelaxedPassed, pick_load && req_q[pick_entry].user[9] && order_wait_q[pick_entry])
  `FDL_COVER(BHeldById, (valid_q & done_q & ~b_sent_q & ~b_clear) != '0)
  `FDL_COVER(ParkFull, aw_valid_q && !park_room_q && open_q)
  `FDL_COVER(LookupIdsOut, lookup_head_valid && (&id_busy_q))

endmodule
