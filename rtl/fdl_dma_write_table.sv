// Writes held from AW until B, with their lookups and ordering
//
// Each AW takes any free entry and reserves its parking blocks, subject to its
// function's limits, and a write that translates waits for a lookup id. Request fields and translations sit in RAM and are read
// when the entry is picked, while the per-entry control bits stay in flops. A
// write is picked once its beats are parked, its translation is back and, unless
// relaxed, every earlier write of its function and VC has been picked. B goes in
// AW order per ID, and an entry is freed once its B has gone and it has settled.

`include "fdl_assert.svh"

module fdl_dma_write_table #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned EntryW = fdl_dma_pkg::DMA_ENTRY_W,
    localparam int unsigned BlockW = fdl_dma_pkg::DMA_BLOCK_W,
    localparam int unsigned ReserveW = $clog2(fdl_dma_pkg::DMA_PARK_BURST_BLOCKS + 1),
    localparam int unsigned QueuedW = fdl_dma_pkg::DMA_QUEUED_W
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

    // Parking space
    output logic                          reserve_o,
    output logic [   fdl_pkg::FUNC_W-1:0] reserve_func_o,
    output logic [          ReserveW-1:0] reserve_blocks_o,
    input  logic                          park_room_i,
    input  logic [2**fdl_pkg::FUNC_W-1:0] park_func_room_i,
    output logic                          fill_o,
    output logic [            EntryW-1:0] fill_entry_o,
    output logic [                   4:0] fill_beat_o,
    output logic [            EntryW-1:0] first_entry_o,
    input  logic [            BlockW-1:0] first_block_i,

    output logic              lookup_valid_o,
    output fdl_pkg::atc_req_t lookup_o,
    input  logic              lookup_ready_i,
    input  logic              result_valid_i,
    input  fdl_pkg::atc_rsp_t result_i,

    output logic                                       pick_valid_o,
    output fdl_dma_pkg::dma_write_pick_t               pick_o,
    input  logic                                       pick_ready_i,
    input  logic                         [QueuedW-1:0] queued_lines_i[2],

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

  localparam int unsigned Entries = DMA_WRITE_ENTRIES;
  localparam int unsigned Funcs = 2 ** FUNC_W;
  localparam int unsigned OrderKeys = 2 ** (FUNC_W + 1);
  localparam int unsigned Ids = 2 ** AXI_ID_W;
  localparam int unsigned LineShift = $clog2(LINE_BYTES);

  typedef struct packed {
    logic [DMA_LINE_ADDR_W-1:0] line;
    logic [4:0]                 len;
  } request_word_t;

  typedef struct packed {
    logic [PAGE_W-1:0]  page;
    logic [EPOCH_W-1:0] epoch;
  } xlat_word_t;

  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic [7:0]        len;
    logic              bad;
  } fill_t;

  // Control bits of every entry
  logic [Entries-1:0] valid;
  logic [FUNC_W-1:0] func_q[Entries];
  logic [Entries-1:0] vc_q;
  logic [Entries-1:0] ro_q;
  logic [AXI_ID_W-1:0] id_q[Entries];
  logic [Entries-1:0] bad_q;
  logic [Entries-1:0] in_reset_q;
  logic [Entries-1:0] link_lost_q;
  logic [Entries-1:0] xlat_needed_q;
  logic [Entries-1:0] xlat_done_q;
  logic [Entries-1:0] xlat_ok_q;
  logic [Entries-1:0] lookup_wait_q;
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

  //--------------------------------------------------------------------------
  // AW intake, stage 1: registered AW, limits and order tables

  logic aw_valid_q;
  logic aw_in_reset_q;
  logic aw_link_lost_q;
  dma_axi_req_t aw_cur;
  logic [FUNC_W-1:0] aw_func;
  logic aw_vc;
  logic aw_bad;
  logic aw_lookup;
  logic [FUNC_W:0] aw_key;
  logic [ReserveW-1:0] aw_blocks;
  logic alloc;
  logic fill_push_ready;

  logic [EntryW-1:0] next_free;
  logic next_free_valid;
  logic [Funcs-1:0] func_entry_room;
  logic [EntryW-1:0] last_order_q[OrderKeys];
  logic [EntryW-1:0] last_id_q[Ids];

  assign aw_func = aw_cur.user[FUNC_W-1:0];
  assign aw_vc = tc_vc_map_i[aw_cur.user[8:6]];
  assign aw_bad = dma_bad_shape(aw_cur.addr[11:7], aw_cur.len, aw_cur.size, aw_cur.burst);
  assign aw_lookup = int'(aw_func) < NUM_FUNCTIONS && ats_enable_i[aw_func] && !aw_bad;
  assign aw_key = {aw_func, aw_vc};
  assign aw_blocks = aw_bad ? '0 : ReserveW'(aw_cur.len[4:2]) + 1'b1;

  // Ready comes from registers only: the AW register, the free entry and the room flags
  assign alloc = aw_valid_q && next_free_valid && park_room_i && park_func_room_i[aw_func] &&
      func_entry_room[aw_func];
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
        aw_cur <= aw_i;
        aw_in_reset_q  <= int'(aw_i.user[FUNC_W-1:0]) < NUM_FUNCTIONS &&
            func_in_reset_i[aw_i.user[FUNC_W-1:0]];
        aw_link_lost_q <= !link_up_i;
      end
    end else if (!link_up_i) begin
      aw_link_lost_q <= 1'b1;
    end
  end

  assign reserve_o = alloc;
  assign reserve_func_o = aw_func;
  assign reserve_blocks_o = aw_blocks;

  // Latest entry of each function and VC, and of each AWID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      last_order_q <= '{default: '0};
      last_id_q    <= '{default: '0};
    end else begin
      open_q <= 1'b1;
      if (alloc) begin
        last_order_q[aw_key] <= next_free;
        last_id_q[aw_cur.id] <= next_free;
      end
    end
  end

  //--------------------------------------------------------------------------
  // AW intake, stage 2: wait bits against the pointed-to entries, entry write

  logic i2_valid_q;
  logic [EntryW-1:0] i2_entry_q;
  dma_axi_req_t i2_req_q;
  logic [FUNC_W-1:0] i2_func_q;
  logic i2_vc_q;
  logic i2_bad_q;
  logic i2_lookup_q;
  logic i2_in_reset_q;
  logic i2_link_lost_q;
  logic [EntryW-1:0] i2_order_pred_q;
  logic [EntryW-1:0] i2_b_pred_q;
  logic [Entries-1:0] fast_settled;
  logic i2_order_wait;
  logic i2_b_wait;
  logic i2_in_reset;
  logic i2_link_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i2_valid_q      <= 1'b0;
      i2_entry_q      <= '0;
      i2_req_q        <= '0;
      i2_func_q       <= '0;
      i2_vc_q         <= 1'b0;
      i2_bad_q        <= 1'b0;
      i2_lookup_q     <= 1'b0;
      i2_in_reset_q   <= 1'b0;
      i2_link_lost_q  <= 1'b0;
      i2_order_pred_q <= '0;
      i2_b_pred_q     <= '0;
    end else begin
      i2_valid_q <= alloc;
      if (alloc) begin
        i2_entry_q <= next_free;
        i2_req_q <= aw_cur;
        i2_func_q <= aw_func;
        i2_vc_q <= aw_vc;
        i2_bad_q <= aw_bad;
        i2_lookup_q <= aw_lookup;
        i2_in_reset_q   <= aw_in_reset_q ||
            (int'(aw_func) < NUM_FUNCTIONS && func_in_reset_i[aw_func]);
        i2_link_lost_q <= aw_link_lost_q || !link_up_i;
        i2_order_pred_q <= last_order_q[aw_key];
        i2_b_pred_q <= last_id_q[aw_cur.id];
      end
    end
  end

  // The burst type and size only decide the shape, which is known by now
  logic unused_shape;
  assign unused_shape = ^{i2_req_q.size, i2_req_q.burst};

  // The tables are written as the entry is taken, so the next AW already sees
  // it. A pointer counts only while its entry still holds the same key.
  assign i2_order_wait = valid[i2_order_pred_q] && !fast_settled[i2_order_pred_q] &&
      func_q[i2_order_pred_q] == i2_func_q && vc_q[i2_order_pred_q] == i2_vc_q;
  assign i2_b_wait = valid[i2_b_pred_q] && !b_sent_q[i2_b_pred_q] &&
      id_q[i2_b_pred_q] == i2_req_q.id;
  assign i2_in_reset = i2_in_reset_q ||
      (int'(i2_func_q) < NUM_FUNCTIONS && func_in_reset_i[i2_func_q]);
  assign i2_link_lost = i2_link_lost_q || !link_up_i;

  //--------------------------------------------------------------------------
  // Request and translation RAMs

  logic pick_read;
  logic [EntryW-1:0] pick_entry;
  dma_write_pick_t pick_word;
  request_word_t request_word;
  xlat_word_t xlat_word;
  logic [Entries-1:0] lookup_granted;
  logic [EntryW-1:0] result_entry;

  fdl_ram_1r1w #(
      .WIDTH($bits(request_word_t)),
      .DEPTH(Entries)
  ) u_request_ram (
      .clk_i(clk_i),
      .we_i(i2_valid_q),
      .waddr_i(i2_entry_q),
      .wdata_i(request_word_t
'{line: i2_req_q.addr[AXI_ADDR_W-1:LineShift], len: i2_req_q.len[4:0]}
      ),
      .re_i(pick_read),
      .raddr_i(pick_entry),
      .rdata_o(request_word)
  );

  fdl_ram_1r1w #(
      .WIDTH($bits(xlat_word_t)),
      .DEPTH(Entries)
  ) u_xlat_ram (
      .clk_i  (clk_i),
      .we_i   (result_valid_i),
      .waddr_i(result_entry),
      .wdata_i(xlat_word_t'{page: result_i.page, epoch: result_i.epoch}),
      .re_i   (pick_read),
      .raddr_i(pick_entry),
      .rdata_o(xlat_word)
  );

  //--------------------------------------------------------------------------
  // W intake in AW order

  logic w_accept;
  logic fill_head_valid;
  fill_t fill_head;
  logic [EntryW:0] fill_count_unused;
  logic fill_last;
  logic [7:0] fill_beat_q;
  logic fill_done_q;
  logic [EntryW-1:0] fill_done_entry_q;

  fdl_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(Entries)
  ) u_fill_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc),
      .in_ready_o (fill_push_ready),
      .in_data_i  (fill_t'{entry: next_free, len: aw_cur.len, bad: aw_bad}),
      .out_valid_o(fill_head_valid),
      .out_ready_i(w_accept && fill_last),
      .out_data_o (fill_head),
      .count_o    (fill_count_unused)
  );

  assign w_ready_o = fill_head_valid;
  assign w_accept = w_valid_i && w_ready_o;
  assign fill_last = fill_beat_q == fill_head.len;

  // Beats of an unsupported burst own no blocks and are dropped. An entry counts
  // as filled only once its last beat has reached the RAM.
  assign fill_o = w_accept && !fill_head.bad;
  assign fill_entry_o = fill_head.entry;
  assign fill_beat_o = fill_beat_q[4:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_beat_q       <= '0;
      fill_done_q       <= 1'b0;
      fill_done_entry_q <= '0;
    end else begin
      fill_done_q <= w_accept && fill_last;
      if (w_accept) begin
        fill_done_entry_q <= fill_head.entry;
        fill_beat_q       <= fill_last ? '0 : fill_beat_q + 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Lookups

  fdl_dma_write_lookups u_lookups (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .new_valid_i   (i2_valid_q),
      .new_entry_i   (i2_entry_q),
      .new_page_i    (i2_req_q.addr[AXI_ADDR_W-1:PAGE_SHIFT]),
      .wait_i        (lookup_wait_q),
      .func_i        (func_q),
      .grant_o       (lookup_granted),
      .lookup_valid_o(lookup_valid_o),
      .lookup_o      (lookup_o),
      .lookup_ready_i(lookup_ready_i),
      .result_valid_i(result_valid_i),
      .result_id_i   (result_i.id),
      .result_entry_o(result_entry)
  );

  //--------------------------------------------------------------------------
  // Settle

  logic [Entries-1:0] order_clear;
  logic [Entries-1:0] b_clear;

  // A strict write is picked only when every earlier one of its function and VC
  // has been, so once picked it also stands for them
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      fast_settled[e] = settled_q[e] || (picked_q[e] && !ro_q[e]);
    end
    for (int e = 0; e < Entries; e++) begin
      order_clear[e] = !order_wait_q[e] || fast_settled[order_pred_q[e]];
      b_clear[e] = !b_wait_q[e] || b_sent_q[b_pred_q[e]];
    end
  end

  //--------------------------------------------------------------------------
  // Pick for the parking reader

  fdl_dma_write_pick #(
      .QUEUED_W(QueuedW)
  ) u_pick (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queued_lines_i(queued_lines_i),
      .valid_i       (valid),
      .picked_i      (picked_q),
      .filled_i      (filled_q),
      .xlat_needed_i (xlat_needed_q),
      .xlat_done_i   (xlat_done_q),
      .xlat_ok_i     (xlat_ok_q),
      .ro_i          (ro_q),
      .order_clear_i (order_clear),
      .order_pred_i  (order_pred_q),
      .func_i        (func_q),
      .vc_i          (vc_q),
      .in_reset_i    (in_reset_q),
      .link_lost_i   (link_lost_q),
      .bad_i         (bad_q),
      .read_o        (pick_read),
      .entry_o       (pick_entry),
      .line_i        (request_word.line),
      .len_i         (request_word.len),
      .page_i        (xlat_word.page),
      .epoch_i       (xlat_word.epoch),
      .first_block_i ('0),
      .pick_valid_o  (pick_valid_o),
      .pick_o        (pick_word),
      .pick_ready_i  (pick_ready_i)
  );

  // The first block is looked up at the pick FIFO's output, from a registered
  // entry, and not behind the arbiter's grant, where the lookup missed the clock.
  // It stays put until the write is done, because only the entry's next write
  // fills it again.
  assign first_entry_o = pick_word.entry;

  // Picks on their way to the reader at a link down fail like the entries still
  // waiting. The pick FIFO keeps order, so they are the oldest and a count is
  // enough.
  localparam int unsigned PickCountW = 3;

  logic [PickCountW-1:0] picks_q;
  logic [PickCountW-1:0] picks_d;
  logic [PickCountW-1:0] lost_picks_q;
  logic pick_pop;

  assign pick_pop = pick_valid_o && pick_ready_i;
  assign picks_d = picks_q + PickCountW'(pick_read) - PickCountW'(pick_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picks_q      <= '0;
      lost_picks_q <= '0;
    end else begin
      picks_q <= picks_d;
      if (!link_up_i) begin
        lost_picks_q <= picks_d;
      end else if (pick_pop && lost_picks_q != '0) begin
        lost_picks_q <= lost_picks_q - 1'b1;
      end
    end
  end

  always_comb begin
    pick_o = pick_word;
    pick_o.link_lost = pick_word.link_lost || lost_picks_q != '0;
    pick_o.first_block = first_block_i;
  end

  //--------------------------------------------------------------------------
  // B responses and freeing

  logic b_load;
  logic [EntryW-1:0] b_entry;
  logic free_valid;
  logic [EntryW-1:0] free_entry;

  fdl_dma_write_retire u_retire (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc),
      .alloc_func_i     (aw_func),
      .take_i           (i2_valid_q),
      .take_entry_i     (i2_entry_q),
      .next_free_o      (next_free),
      .next_free_valid_o(next_free_valid),
      .func_entry_room_o(func_entry_room),
      .valid_o          (valid),
      .done_i           (done_q),
      .settled_i        (settled_q),
      .b_sent_i         (b_sent_q),
      .b_clear_i        (b_clear),
      .b_pred_i         (b_pred_q),
      .id_i             (id_q),
      .resp_i           (resp_q),
      .func_i           (func_q),
      .b_load_o         (b_load),
      .b_entry_o        (b_entry),
      .b_id_o           (b_id_o),
      .b_resp_o         (b_resp_o),
      .b_valid_o        (b_valid_o),
      .b_ready_i        (b_ready_i),
      .free_valid_o     (free_valid),
      .free_entry_o     (free_entry)
  );

  //--------------------------------------------------------------------------
  // Entry updates

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      func_q        <= '{default: '0};
      vc_q          <= '0;
      ro_q          <= '0;
      id_q          <= '{default: '0};
      bad_q         <= '0;
      in_reset_q    <= '0;
      link_lost_q   <= '0;
      xlat_needed_q <= '0;
      xlat_done_q   <= '0;
      xlat_ok_q     <= '0;
      lookup_wait_q <= '0;
      filled_q      <= '0;
      picked_q      <= '0;
      settled_q     <= '0;
      order_wait_q  <= '0;
      order_pred_q  <= '{default: '0};
      done_q        <= '0;
      resp_q        <= '{default: '0};
      b_wait_q      <= '0;
      b_pred_q      <= '{default: '0};
      b_sent_q      <= '0;
    end else begin
      // Waits end when the entry waited on settles or sends its B
      for (int e = 0; e < Entries; e++) begin
        if (order_clear[e]) begin
          order_wait_q[e] <= 1'b0;
        end
        if (valid[e] && picked_q[e] && order_clear[e]) begin
          settled_q[e] <= 1'b1;
        end
        if (b_clear[e]) begin
          b_wait_q[e] <= 1'b0;
        end
      end

      if (fill_done_q) begin
        filled_q[fill_done_entry_q] <= 1'b1;
      end
      lookup_wait_q <= lookup_wait_q & ~lookup_granted;
      if (result_valid_i) begin
        xlat_done_q[result_entry] <= 1'b1;
        xlat_ok_q[result_entry]   <= result_i.ok;
      end
      if (pick_read) begin
        picked_q[pick_entry] <= 1'b1;
      end
      if (done_valid_i) begin
        done_q[done_entry_i] <= 1'b1;
        resp_q[done_entry_i] <= done_resp_i;
      end
      if (b_load) begin
        b_sent_q[b_entry] <= 1'b1;
      end

      // A reset that meets a write before it is picked fails it, also when the
      // reset has ended by then, and so does a link down, so that no write leaves
      // in the next link session with a translation of the one before
      for (int e = 0; e < Entries; e++) begin
        if (valid[e] && !picked_q[e] && int'(func_q[e]) < NUM_FUNCTIONS &&
            func_in_reset_i[func_q[e]]) begin
          in_reset_q[e] <= 1'b1;
        end
        if (valid[e] && !picked_q[e] && !link_up_i) begin
          link_lost_q[e] <= 1'b1;
        end
      end

      if (i2_valid_q) begin
        func_q[i2_entry_q]        <= i2_func_q;
        vc_q[i2_entry_q]          <= i2_vc_q;
        ro_q[i2_entry_q]          <= i2_req_q.user[9];
        id_q[i2_entry_q]          <= i2_req_q.id;
        bad_q[i2_entry_q]         <= i2_bad_q;
        in_reset_q[i2_entry_q]    <= i2_in_reset;
        link_lost_q[i2_entry_q]   <= i2_link_lost;
        xlat_needed_q[i2_entry_q] <= i2_lookup_q;
        xlat_done_q[i2_entry_q]   <= 1'b0;
        xlat_ok_q[i2_entry_q]     <= 1'b0;
        lookup_wait_q[i2_entry_q] <= i2_lookup_q;
        filled_q[i2_entry_q]      <= 1'b0;
        picked_q[i2_entry_q]      <= 1'b0;
        settled_q[i2_entry_q]     <= 1'b0;
        order_wait_q[i2_entry_q]  <= i2_order_wait;
        order_pred_q[i2_entry_q]  <= i2_order_pred_q;
        done_q[i2_entry_q]        <= 1'b0;
        b_wait_q[i2_entry_q]      <= i2_b_wait;
        b_pred_q[i2_entry_q]      <= i2_b_pred_q;
        b_sent_q[i2_entry_q]      <= 1'b0;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Busy functions

  // A write counts from AW until it is done in the stages, unless a reset of its
  // function met it before it was picked. Such a write holds nothing of the
  // function and may still wait for a lookup id.
  always_comb begin
    func_busy_o = '0;
    if (aw_valid_q && !aw_in_reset_q && int'(aw_func) < NUM_FUNCTIONS) begin
      func_busy_o[aw_func] = 1'b1;
    end
    if (i2_valid_q && !i2_in_reset_q && int'(i2_func_q) < NUM_FUNCTIONS) begin
      func_busy_o[i2_func_q] = 1'b1;
    end
    for (int e = 0; e < Entries; e++) begin
      if (valid[e] && !done_q[e] && !in_reset_q[e] && int'(func_q[e]) < NUM_FUNCTIONS) begin
        func_busy_o[func_q[e]] = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Checks

`ifndef SYNTHESIS
  // AW order of the entries, to check that a strict write is never picked ahead
  // of an earlier one of its function and VC
  int unsigned alloc_age[Entries];
  int unsigned age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= 0;
    end else if (i2_valid_q) begin
      age_q <= age_q + 1;
      alloc_age[i2_entry_q] <= age_q;
    end
  end

  logic wait_on_freed;
  always_comb begin
    wait_on_freed = 1'b0;
    if (free_valid) begin
      for (int e = 0; e < Entries; e++) begin
        if (valid[e] && ((order_wait_q[e] && order_pred_q[e] == free_entry) ||
                           (b_wait_q[e] && b_pred_q[e] == free_entry))) begin
          wait_on_freed = 1'b1;
        end
      end
    end
  end

  logic strict_behind_unpicked;
  always_comb begin
    strict_behind_unpicked = 1'b0;
    if (pick_read && !ro_q[pick_entry]) begin
      for (int e = 0; e < Entries; e++) begin
        if (valid[e] && !picked_q[e] && e != int'(pick_entry) &&
            func_q[e] == func_q[pick_entry] && vc_q[e] == vc_q[pick_entry] &&
            alloc_age[e] < alloc_age[pick_entry]) begin
          strict_behind_unpicked = 1'b1;
        end
      end
    end
  end
`endif

  `FDL_ASSERT(FillRoom, alloc |-> fill_push_ready)
  `FDL_ASSERT(
      ResultForWaitingEntry,
      result_valid_i |-> valid[result_entry] && xlat_needed_q[result_entry] && !xlat_done_q[result_entry] && !lookup_wait_q[result_entry])
  `FDL_ASSERT(
      DoneForPicked,
      done_valid_i |-> valid[done_entry_i] && picked_q[done_entry_i] && !done_q[done_entry_i])
  `FDL_ASSERT(
      FillValid,
      w_accept |-> (i2_valid_q && i2_entry_q == fill_head.entry) || (valid[fill_head.entry] && !filled_q[fill_head.entry]))
  `FDL_ASSERT(FreeWhenDone,
              free_valid |-> valid[free_entry] && done_q[free_entry] && filled_q[free_entry])
  // Nothing still waits on an entry when it is freed
  `FDL_ASSERT(NoWaitOnFreed, !wait_on_freed)
  // A strict write never leaves before an earlier one of its function and VC
  `FDL_ASSERT(StrictInOrder, !strict_behind_unpicked)
  `FDL_ASSERT(PicksCounted, 32'(picks_q) <= 4 && lost_picks_q <= picks_q)
  `FDL_COVER(PickLostOnTheWay, pick_pop && link_up_i && lost_picks_q != '0)
  // Every write waiting through a link down stays marked to fail
  `FDL_ASSERT(LinkLossMarked, !link_up_i |=> ($past(valid & ~picked_q)
                              & valid & ~picked_q & ~link_lost_q) == '0)
  `FDL_ASSERT_KNOWN(AwReadyKnown, aw_ready_o)
  `FDL_ASSERT_KNOWN(WReadyKnown, w_ready_o)
  `FDL_COVER(RelaxedPassed, pick_read && ro_q[pick_entry] && order_wait_q[pick_entry])
  `FDL_COVER(StrictForwarded, pick_read && order_wait_q[pick_entry] && !ro_q[pick_entry])
  `FDL_COVER(FuncEntryLimit, aw_valid_q && !func_entry_room[aw_func] && open_q)
  `FDL_COVER(FuncBlockLimit, aw_valid_q && !park_func_room_i[aw_func] && open_q)

endmodule
