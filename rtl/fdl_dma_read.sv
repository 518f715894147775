// DMA read path: AXI AR split into 256-byte read requests, one tag each
//
// Accepted reads wait in the read table for their translation and for earlier
// reads of their ARID and function. The splitter takes them one at a time from
// the table and cuts one chunk a cycle, each taking the tag that the completion
// tracker offers, so tags follow acceptance order within every ARID. A burst
// that fails, at the start or when its function enters reset or the link drops
// in the middle, takes one failed tag for all its remaining beats and issues no
// request, so the tracker still answers it in ID order.

`include "fdl_assert.svh"

module fdl_dma_read #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [fdl_pkg::AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [                    7:0] s_axi_arlen_i,
    input  logic [                    2:0] s_axi_arsize_i,
    input  logic [                    1:0] s_axi_arburst_i,
    input  logic [fdl_pkg::AXI_USER_W-1:0] s_axi_aruser_i,
    input  logic                           s_axi_arvalid_i,
    output logic                           s_axi_arready_o,

    input logic               [7:0] tc_vc_map_i,
    input logic                     link_up_i,
    input fdl_pkg::func_vec_t       func_in_reset_i,
    input fdl_pkg::func_vec_t       func_contained_i,
    input fdl_pkg::func_vec_t       bus_master_i,
    input fdl_pkg::func_vec_t       ats_enable_i,

    output logic               lookup_valid_o,
    output fdl_pkg::atc_req_t  lookup_o,
    input  logic               lookup_ready_i,
    input  logic               result_valid_i,
    input  fdl_pkg::atc_rsp_t  result_i,
    output logic               release_valid_o,
    output fdl_pkg::xlat_tag_t release_o,
    input  logic               release_ready_i,

    output logic               dma_rd_valid_o,
    output fdl_pkg::txq_desc_t dma_rd_o,
    input  logic               dma_rd_ready_i,

    input  logic                                           tag_valid_i,
    input  logic                      [fdl_pkg::TAG_W-1:0] tag_i,
    input  logic                      [fdl_pkg::GEN_W-1:0] tag_gen_i,
    output logic                                           tag_alloc_o,
    output fdl_dma_pkg::dma_tag_req_t                      tag_req_o,

    output fdl_pkg::err_event_t err_o,
    input  logic                err_ready_i,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned OutDepth = 2;
  localparam int unsigned PageW = 12;
  localparam int unsigned Slots = DMA_READ_SLOTS;
  localparam int unsigned SlotW = $clog2(Slots);

  dma_axi_req_t ar_in;
  func_vec_t blocked_funcs;
  logic next_valid, next_take;
  logic [SlotW-1:0] next_slot;
  dma_axi_req_t next_req;
  dma_xlat_t next_xlat;
  logic next_doomed;
  logic head_doomed_q;
  logic head_valid_q, head_pop;
  dma_axi_req_t head_q;
  dma_xlat_t head_xlat_q;
  logic [SlotW-1:0] head_slot_q;
  logic end_failed;

  assign ar_in = '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          size: s_axi_arsize_i,
          burst: s_axi_arburst_i,
          user: s_axi_aruser_i
      };

  assign blocked_funcs = func_in_reset_i | func_contained_i | ~bus_master_i | {$bits(
      func_vec_t
  ) {!link_up_i}};

  fdl_dma_read_table #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_valid_i     (s_axi_arvalid_i),
      .ar_ready_o     (s_axi_arready_o),
      .ar_i           (ar_in),
      .ats_enable_i   (ats_enable_i),
      .blocked_i      (blocked_funcs),
      .lookup_valid_o (lookup_valid_o),
      .lookup_o       (lookup_o),
      .lookup_ready_i (lookup_ready_i),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .next_valid_o   (next_valid),
      .next_slot_o    (next_slot),
      .next_req_o     (next_req),
      .next_xlat_o    (next_xlat),
      .next_doomed_o  (next_doomed),
      .next_take_i    (next_take),
      .end_valid_i    (head_pop),
      .end_slot_i     (head_slot_q),
      .end_failed_i   (end_failed),
      .release_valid_o(release_valid_o),
      .release_o      (release_o),
      .release_ready_i(release_ready_i),
      .func_busy_o    (func_busy_o)
  );

  // The splitter's own copy of the read, loaded as the previous one ends
  assign next_take = next_valid && (!head_valid_q || head_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_slot_q  <= '0;
      head_xlat_q  <= '0;
      head_doomed_q <= 1'b0;
    end else if (next_take) begin
      head_valid_q <= 1'b1;
      head_slot_q  <= next_slot;
      head_xlat_q  <= next_xlat;
      head_doomed_q <= next_doomed;
    end else if (head_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_take) begin
      head_q <= next_req;
    end
  end

  //--------------------------------------------------------------------------
  // Burst at the head

  logic [FUNC_W-1:0] func;
  logic bad_shape;
  logic blocked;
  logic translated;
  logic [PAGE_W-1:0] page;
  logic [5:0] end_line;
  logic [PageW-1:0] burst_end;
  logic [6:0] narrow_mask;

  assign func = head_q.user[FUNC_W-1:0];
  assign end_line = {1'b0, head_q.addr[11:7]} + {1'b0, head_q.len[4:0]};
  assign bad_shape = head_q.burst != AXI_BURST_INCR ||
      (head_q.size != AXI_SIZE_FULL && head_q.len != '0) ||
      (head_q.size == AXI_SIZE_FULL && (head_q.len[7:5] != '0 || end_line[5]));
  assign blocked = int'(func) >= NUM_FUNCTIONS || head_doomed_q || func_in_reset_i[func] ||
      func_contained_i[func] || !bus_master_i[func] || !link_up_i ||
      (head_xlat_q.needed && !(head_xlat_q.done && head_xlat_q.ok));
  assign translated = head_xlat_q.needed && head_xlat_q.done && head_xlat_q.ok;
  assign page = translated ? head_xlat_q.page : head_q.addr[AXI_ADDR_W-1:PAGE_SHIFT];

  // A narrow read ends at its size boundary, a full one at the end of its last line
  assign narrow_mask = 7'((8'd1 << head_q.size) - 1'b1);
  assign burst_end = (head_q.size == AXI_SIZE_FULL) ? {end_line[4:0], 7'h7F} :
      {head_q.addr[11:7], head_q.addr[6:0] | narrow_mask};

  //--------------------------------------------------------------------------
  // Splitter

  logic active_q;
  logic [PageW-1:0] cur_q;
  logic [8:0] beats_left_q;
  logic [PageW-1:0] cur;
  logic [8:0] beats_left;
  logic fail;
  logic [PageW-1:0] chunk_end;
  logic two_lines;
  logic chunk_last;
  logic [6:0] chunk_dw;
  logic [3:0] first_be, last_be;
  logic out_ready;
  logic go;
  tlp_hdr_t mrd_hdr;
  info_mem_t mrd_info;
  txq_desc_t mrd;
  logic [$clog2(OutDepth+1)-1:0] out_count_unused;
  logic err_pending_q;
  logic err_blocked;

  assign cur = active_q ? cur_q : head_q.addr[PageW-1:0];
  assign beats_left = active_q ? beats_left_q : 9'(head_q.len) + 9'd1;

  // A failing burst gives up at once, whichever chunk it has reached
  assign fail = bad_shape || blocked;

  assign chunk_end = (cur[PageW-1:8] == burst_end[PageW-1:8]) ? burst_end : {cur[PageW-1:8], 8'hFF};
  assign two_lines = chunk_end[7] != cur[7];
  assign chunk_last = fail || chunk_end == burst_end;
  assign chunk_dw = 7'(chunk_end[7:2] - cur[7:2]) + 7'd1;

  assign first_be = 4'hF << cur[1:0];
  assign last_be = 4'hF >> (2'd3 - chunk_end[1:0]);

  always_comb begin
    mrd_info = '0;
    mrd_info.addr_dw = {page, cur[PageW-1:2]};
    mrd_info.at = translated ? AT_TRANSLATED : AT_UNTRANSLATED;
    mrd_hdr = '0;
    mrd_hdr.tlp_type = TLP_MRD;
    mrd_hdr.len_dw = LEN_W'(chunk_dw);
    mrd_hdr.vc = tc_vc_map_i[head_q.user[8:6]];
    mrd_hdr.gen = tag_gen_i;
    mrd_hdr.req_id = 16'(func);
    mrd_hdr.tag = tag_i;
    mrd_hdr.info = 64'(mrd_info);
    if (chunk_dw == 7'd1) begin
      mrd_hdr.first_be = first_be & last_be;
      mrd_hdr.last_be  = 4'h0;
    end else begin
      mrd_hdr.first_be = first_be;
      mrd_hdr.last_be  = last_be;
    end
    mrd = '{xlat: '0, func: func, hdr: mrd_hdr};
    if (translated && chunk_last) begin
      mrd.xlat = '{valid: 1'b1, epoch: head_xlat_q.epoch};
    end
  end

  assign go = head_valid_q && tag_valid_i && (fail || out_ready) && !(fail && err_blocked);
  assign head_pop = go && chunk_last;
  assign end_failed = fail;

  always_comb begin
    tag_req_o.arid = head_q.id;
    tag_req_o.func = func;
    tag_req_o.len_dw = chunk_dw;
    tag_req_o.beats_m1 = fail ? BEAT_CNT_W'(beats_left - 9'd1) : BEAT_CNT_W'(two_lines);
    tag_req_o.last = chunk_last;
    tag_req_o.failed = fail;
  end
  assign tag_alloc_o = go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      cur_q        <= '0;
      beats_left_q <= '0;
    end else if (go) begin
      active_q     <= !chunk_last;
      cur_q        <= chunk_end + 1'b1;
      beats_left_q <= beats_left - (two_lines ? 9'd2 : 9'd1);
    end
  end

  fdl_fifo #(
      .WIDTH($bits(txq_desc_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (go && !fail),
      .in_ready_o (out_ready),
      .in_data_i  (mrd),
      .out_valid_o(dma_rd_valid_o),
      .out_ready_i(dma_rd_ready_i),
      .out_data_o (dma_rd_o),
      .count_o    (out_count_unused)
  );

  //--------------------------------------------------------------------------
  // Errors: a burst of unsupported shape is logged when it is failed

  err_event_t err_q;

  assign err_blocked = err_pending_q && bad_shape && !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
      err_q         <= '0;
    end else begin
      if (err_pending_q && err_ready_i) begin
        err_pending_q <= 1'b0;
      end
      if (go && bad_shape && !active_q) begin
        err_pending_q       <= 1'b1;
        err_q               <= '0;
        err_q.valid         <= 1'b1;
        err_q.func_known    <= int'(func) < NUM_FUNCTIONS;
        err_q.func          <= func;
        err_q.code          <= ERR_AXI_SUB_BURST;
        err_q.hdr.tlp_type  <= TLP_MRD;
        err_q.hdr.req_id    <= 16'(func);
        err_q.hdr.info      <= head_q.addr;
      end
    end
  end

  always_comb begin
    err_o = err_q;
    err_o.valid = err_pending_q;
  end

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(RdHeld, dma_rd_valid_o && !dma_rd_ready_i |=> dma_rd_valid_o && $stable(dma_rd_o))
  `FDL_ASSERT(ChunkWithin256, go && !fail |-> chunk_end[PageW-1:8] == cur[PageW-1:8])
  `FDL_ASSERT(BeatsCovered, go && !fail && chunk_last |-> beats_left == (two_lines ? 9'd2 : 9'd1))
  `FDL_ASSERT_KNOWN(ArReadyKnown, s_axi_arready_o)
  `FDL_ASSERT_KNOWN(TagAllocKnown, tag_alloc_o)
  `FDL_ASSERT(MarkOnLastOnly,
              dma_rd_valid_o && dma_rd_o.xlat.valid |-> dma_rd_o.hdr.info[1:0] == AT_TRANSLATED)
  `FDL_COVER(FailMidBurst, go && fail && active_q)
  `FDL_COVER(TranslatedRead, go && !fail && translated)

endmodule
