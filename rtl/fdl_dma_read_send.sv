// DMA read sender: the pieces of a picked read, one a cycle
//
// Picked reads wait in a short queue. The walker steps through the head read's
// pieces and reads each piece's tag from the chunk RAM, and the stage after it
// either queues the memory read request or, when the read must fail or its
// function is blocked by then, cancels the tag. Every piece tells the tracker
// which of the two happened.

`include "fdl_assert.svh"

module fdl_dma_read_send #(
    localparam int unsigned EntryW = fdl_dma_pkg::DMA_READ_ENTRY_W,
    localparam int unsigned WordAddrW = EntryW + fdl_dma_pkg::DMA_CHUNK_IDX_W - 2,
    localparam int unsigned WordW = fdl_dma_pkg::DMA_CHUNKS_PER_WORD * $bits(
        fdl_dma_pkg::dma_chunk_tag_t
    )
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               [7:0] tc_vc_map_i,
    input logic                     link_up_i,
    input fdl_pkg::func_vec_t       blocked_i,

    input  logic                        load_valid_i,
    input  fdl_dma_pkg::dma_read_send_t load_i,
    output logic                        load_room_o,

    output logic                 chunk_re_o,
    output logic [WordAddrW-1:0] chunk_raddr_o,
    input  logic [    WordW-1:0] chunk_rdata_i,

    output logic               dma_rd_valid_o,
    output fdl_pkg::txq_desc_t dma_rd_o,
    input  logic               dma_rd_ready_i,

    output logic                       sent_valid_o,
    output logic [ fdl_pkg::TAG_W-1:0] sent_tag_o,
    output logic [fdl_pkg::FUNC_W-1:0] sent_func_o,
    output logic                       cancel_valid_o,
    output logic [ fdl_pkg::TAG_W-1:0] cancel_tag_o,

    output logic                       uncount_o,
    output logic [fdl_pkg::FUNC_W-1:0] uncount_func_o,
    output logic                       chunk_done_o,
    output logic [fdl_pkg::FUNC_W-1:0] chunk_done_func_o,
    output logic                       end_valid_o,
    output logic [         EntryW-1:0] end_entry_o,
    output logic                       end_marked_o,

    output fdl_pkg::func_vec_t func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned TagBits = $bits(dma_chunk_tag_t);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  //--------------------------------------------------------------------------
  // Picked reads

  logic queue_valid;
  dma_read_send_t head;
  logic head_pop;
  logic [QueueCountW-1:0] queue_count;
  logic queue_ready_unused;

  fdl_fifo #(
      .WIDTH($bits(dma_read_send_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load_valid_i),
      .in_ready_o (queue_ready_unused),
      .in_data_i  (load_i),
      .out_valid_o(queue_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  // Reads that a link down met here fail even if the link is up by their turn.
  // The queue keeps its order, so they are the oldest and a count is enough. The
  // count is also taken a cycle after the link is back, for a read picked in the
  // last cycle of a short link down, whose entry the table could not mark yet.
  logic link_up_q;
  logic [QueueCountW-1:0] doomed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
      doomed_q  <= '0;
    end else begin
      link_up_q <= link_up_i;
      if (!link_up_i || !link_up_q) begin
        doomed_q <= queue_count - QueueCountW'(head_pop) + QueueCountW'(load_valid_i);
      end else if (head_pop && doomed_q != '0) begin
        doomed_q <= doomed_q - 1'b1;
      end
    end
  end

  // The table's pick and its RAM read may both be on their way
  assign load_room_o = 32'(queue_count) + 2 <= QueueDepth;

  //--------------------------------------------------------------------------
  // Walker

  logic active_q;
  logic [PAGE_SHIFT-1:0] cur_q;
  logic [DMA_CHUNK_IDX_W-1:0] index_q;
  logic [PAGE_SHIFT-1:0] cur;
  logic [DMA_CHUNK_IDX_W-1:0] index;
  dma_read_chunk_t chunk;
  logic step;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_ready;

  typedef struct packed {
    logic [EntryW-1:0]     entry;
    logic [FUNC_W-1:0]     func;
    logic [PAGE_W-1:0]     page;
    logic [PAGE_SHIFT-1:0] cur;
    logic [2:0]            tc;
    logic                  translated;
    logic [EPOCH_W-1:0]    epoch;
    logic                  fail;
    logic                  counted;
    logic                  first;
    logic [1:0]            slot;
    dma_read_chunk_t       chunk;
  } piece_t;

  logic   piece_valid_q;
  piece_t piece_q;

  assign cur   = active_q ? cur_q : head.fields.first;
  assign index = active_q ? index_q : '0;
  assign chunk = dma_read_chunk(cur, head.fields.last);

  // A piece pushes a cycle after its step, so the step leaves room for the
  // piece ahead of it too. A piece that will be cancelled needs no room, so a
  // reset or a link down ends the queued reads without waiting for the
  // transmit queues.
  logic will_fail;

  assign will_fail = head.fail || doomed_q != '0 || blocked_i[head.func];
  assign step = queue_valid && (will_fail || 32'(out_count) + 32'(piece_valid_q) < OutDepth);
  assign head_pop = step && chunk.last;

  assign chunk_re_o = step;
  assign chunk_raddr_o = {head.entry, index[DMA_CHUNK_IDX_W-1:2]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      cur_q         <= '0;
      index_q       <= '0;
      piece_valid_q <= 1'b0;
      piece_q       <= '0;
    end else begin
      piece_valid_q <= step;
      if (step) begin
        active_q <= !chunk.last;
        cur_q <= chunk.end_byte + 1'b1;
        index_q <= index + 1'b1;
        piece_q <= '{
            entry: head.entry,
            func: head.func,
            page: head.fields.page,
            cur: cur,
            tc: head.fields.tc,
            translated: head.translated,
            epoch: head.epoch,
            fail: will_fail,
            counted: !head.fail,
            first: !active_q,
            slot: index[1:0],
            chunk: chunk
        };
      end
    end
  end

  //--------------------------------------------------------------------------
  // Send or cancel

  dma_chunk_tag_t piece_tag;
  logic failed_q;
  logic fail;
  logic send;
  tlp_hdr_t mrd_hdr;
  info_mem_t mrd_info;
  txq_desc_t mrd;

  assign piece_tag = chunk_rdata_i[piece_q.slot*TagBits+:TagBits];

  // Once a piece fails, the rest of its read fails too
  assign fail = piece_q.fail || (failed_q && !piece_q.first) || blocked_i[piece_q.func];
  assign send = piece_valid_q && !fail;

  always_comb begin
    mrd_info = '0;
    mrd_info.addr_dw = {piece_q.page, piece_q.cur[PAGE_SHIFT-1:2]};
    mrd_info.at = piece_q.translated ? AT_TRANSLATED : AT_UNTRANSLATED;
    mrd_hdr = '0;
    mrd_hdr.tlp_type = TLP_MRD;
    mrd_hdr.len_dw = LEN_W'(piece_q.chunk.len_dw);
    mrd_hdr.vc = tc_vc_map_i[piece_q.tc];
    mrd_hdr.gen = piece_tag.gen;
    mrd_hdr.req_id = 16'(piece_q.func);
    mrd_hdr.tag = piece_tag.tag;
    mrd_hdr.info = 64'(mrd_info);
    mrd_hdr.first_be = piece_q.chunk.first_be;
    mrd_hdr.last_be = piece_q.chunk.last_be;
    mrd = '{xlat: '0, func: piece_q.func, hdr: mrd_hdr};
    if (piece_q.translated && piece_q.chunk.last) begin
      mrd.xlat = '{valid: 1'b1, epoch: piece_q.epoch};
    end
  end

  fdl_fifo #(
      .WIDTH($bits(txq_desc_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (send),
      .in_ready_o (out_ready),
      .in_data_i  (mrd),
      .out_valid_o(dma_rd_valid_o),
      .out_ready_i(dma_rd_ready_i),
      .out_data_o (dma_rd_o),
      .count_o    (out_count)
  );

  // Functions of the requests waiting in the output queue, kept beside it. The
  // read's entry is freed once its last piece is judged, so these keep a reset
  // from ending before the transmit queues have taken the requests.
  localparam int unsigned OutIdxW = $clog2(OutDepth);

  logic [OutDepth-1:0] out_held_q;
  logic [  FUNC_W-1:0] out_func_q [OutDepth];
  logic [OutIdxW-1:0] out_write_q, out_read_q;
  logic out_pop;

  assign out_pop = dma_rd_valid_o && dma_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_held_q  <= '0;
      out_write_q <= '0;
      out_read_q  <= '0;
    end else begin
      if (out_pop) begin
        out_held_q[out_read_q] <= 1'b0;
        out_read_q <= out_read_q + 1'b1;
      end
      if (send) begin
        out_held_q[out_write_q] <= 1'b1;
        out_write_q <= out_write_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_func_q[out_write_q] <= piece_q.func;
    end
  end

  always_comb begin
    func_busy_o = '0;
    for (int slot = 0; slot < OutDepth; slot++) begin
      if (out_held_q[slot]) begin
        func_busy_o[out_func_q[slot]] = 1'b1;
      end
    end
  end

  // Tracker strobes and table updates leave from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q          <= 1'b0;
      sent_valid_o      <= 1'b0;
      sent_tag_o        <= '0;
      sent_func_o       <= '0;
      cancel_valid_o    <= 1'b0;
      cancel_tag_o      <= '0;
      uncount_o         <= 1'b0;
      uncount_func_o    <= '0;
      chunk_done_o      <= 1'b0;
      chunk_done_func_o <= '0;
      end_valid_o       <= 1'b0;
      end_entry_o       <= '0;
      end_marked_o      <= 1'b0;
    end else begin
      if (piece_valid_q) begin
        failed_q <= fail;
      end
      sent_valid_o      <= send;
      sent_tag_o        <= piece_tag.tag;
      sent_func_o       <= piece_q.func;
      cancel_valid_o    <= piece_valid_q && fail;
      cancel_tag_o      <= piece_tag.tag;
      uncount_o         <= piece_valid_q && fail && piece_q.counted;
      uncount_func_o    <= piece_q.func;
      chunk_done_o      <= piece_valid_q;
      chunk_done_func_o <= piece_q.func;
      end_valid_o       <= piece_valid_q && piece_q.chunk.last;
      end_entry_o       <= piece_q.entry;
      end_marked_o      <= send && piece_q.translated;
    end
  end

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(LoadFits, load_valid_i |-> 32'(queue_count) < QueueDepth)
  `FDL_ASSERT(PieceFits, send |-> out_ready)
  `FDL_ASSERT(DoomedQueued, 32'(doomed_q) <= 32'(queue_count))
  `FDL_ASSERT(OutHeldCounted, $countones(out_held_q) == 32'(out_count))
  `FDL_ASSERT(OutFuncAtHead,
              dma_rd_valid_o |-> out_held_q[out_read_q] && out_func_q[out_read_q] == dma_rd_o.func)
  `FDL_ASSERT(RdHeld, dma_rd_valid_o && !dma_rd_ready_i |=> dma_rd_valid_o && $stable(dma_rd_o))
  `FDL_ASSERT(MarkOnLastOnly,
              dma_rd_valid_o && dma_rd_o.xlat.valid |-> dma_rd_o.hdr.info[1:0] == AT_TRANSLATED)
  `FDL_ASSERT_KNOWN(SentKnown, sent_valid_o)
  `FDL_ASSERT_KNOWN(CancelKnown, cancel_valid_o)
  `FDL_COVER(FailMidRead, piece_valid_q && fail && !piece_q.first && !piece_q.fail)
  `FDL_COVER(TranslatedPiece, send && piece_q.translated)
  `FDL_COVER(FailAfterLinkBack, step && link_up_i && link_up_q && doomed_q != '0)

endmodule
