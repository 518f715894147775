// DMA read splitter: reads cut into 256-byte pieces as they are accepted
//
// Accepted ARs wait in a queue of two. The head takes a read-table entry and
// then one tracker tag a cycle for each of its pieces, so tags follow
// acceptance order in every ARID before any translation is known. The tags are
// gathered four to a word for the chunk RAM. A read that fails at acceptance
// takes one failed tag for its whole burst and no entry.

`include "fdl_assert.svh"

module fdl_dma_read_split #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned EntryW = fdl_dma_pkg::DMA_READ_ENTRY_W,
    localparam int unsigned WordAddrW = EntryW + fdl_dma_pkg::DMA_CHUNK_IDX_W - 2,
    localparam int unsigned WordW = fdl_dma_pkg::DMA_CHUNKS_PER_WORD * $bits(
        fdl_dma_pkg::dma_chunk_tag_t
    )
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      ar_valid_i,
    output logic                      ar_ready_o,
    input  fdl_dma_pkg::dma_axi_req_t ar_i,
    input  fdl_pkg::func_vec_t        ats_enable_i,
    input  fdl_pkg::func_vec_t        blocked_i,

    // Entry offered by the table, and the functions at their limits
    input  logic                                                             entry_valid_i,
    input  logic                          [                      EntryW-1:0] entry_i,
    input  fdl_pkg::func_vec_t                                               entries_full_i,
    input  fdl_pkg::func_vec_t                                               tags_full_i,
    output logic                                                             alloc_o,
    output logic                          [                      EntryW-1:0] alloc_entry_o,
    output logic                          [             fdl_pkg::FUNC_W-1:0] alloc_func_o,
    output logic                                                             alloc_ats_o,
    output logic                          [fdl_dma_pkg::DMA_CHUNK_IDX_W-1:0] alloc_chunks_m1_o,
    output fdl_dma_pkg::dma_read_fields_t                                    alloc_fields_o,
    output logic                                                             split_done_o,
    output logic                          [                      EntryW-1:0] split_done_entry_o,

    input  logic                                           tag_valid_i,
    input  logic                      [fdl_pkg::TAG_W-1:0] tag_i,
    input  logic                      [fdl_pkg::GEN_W-1:0] tag_gen_i,
    output logic                                           tag_alloc_o,
    output fdl_dma_pkg::dma_tag_req_t                      tag_req_o,

    output logic                 chunk_we_o,
    output logic [WordAddrW-1:0] chunk_waddr_o,
    output logic [    WordW-1:0] chunk_wdata_o,

    output fdl_pkg::err_event_t err_o,
    input  logic                err_ready_i,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned Slots = DMA_CHUNKS_PER_WORD;

  //--------------------------------------------------------------------------
  // Queue of two

  dma_read_ar_t ar_in;
  logic [FUNC_W-1:0] ar_func;
  logic [1:0] queue_valid_q, queue_valid_d;
  dma_read_ar_t queue_q[2], queue_d[2];
  logic open_q;
  logic push, pop;

  assign ar_func = ar_i.user[FUNC_W-1:0];

  always_comb begin
    ar_in.req = ar_i;
    ar_in.bad_shape = dma_bad_shape(ar_i.addr[11:7], ar_i.len, ar_i.size, ar_i.burst);
    ar_in.ats = int'(ar_func) < NUM_FUNCTIONS && ats_enable_i[ar_func] && !ar_in.bad_shape;
    ar_in.blocked = int'(ar_func) >= NUM_FUNCTIONS || blocked_i[ar_func];
    ar_in.last = dma_read_last(ar_i.addr[PAGE_SHIFT-1:0], ar_i.len[4:0], ar_i.size);
    ar_in.chunks_m1 = DMA_CHUNK_IDX_W'(ar_in.last[11:8] - ar_i.addr[11:8]);
  end

  assign ar_ready_o = open_q && !queue_valid_q[1];
  assign push = ar_valid_i && ar_ready_o;

  // Any block that meets a queued read (reset, containment, bus master clear or
  // link down) marks it to fail, also when the block has ended by its turn,
  // because a marked read no longer holds a reset. The mark takes the function
  // state a cycle late, and a head that moves on in between is failed by the
  // same late state at its first piece, or marked by the table.
  func_vec_t blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '1;
    end else begin
      blocked_q <= blocked_i;
    end
  end

  always_comb begin
    queue_valid_d = queue_valid_q;
    queue_d = queue_q;
    for (int q = 0; q < 2; q++) begin
      if (blocked_q[queue_q[q].req.user[FUNC_W-1:0]]) begin
        queue_d[q].blocked = 1'b1;
      end
    end
    if (pop) begin
      queue_valid_d = {1'b0, queue_valid_q[1]};
      queue_d[0] = queue_d[1];
    end
    if (push) begin
      if (!queue_valid_d[0]) begin
        queue_valid_d[0] = 1'b1;
        queue_d[0] = ar_in;
      end else begin
        queue_valid_d[1] = 1'b1;
        queue_d[1] = ar_in;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      queue_valid_q <= '0;
    end else begin
      open_q        <= 1'b1;
      queue_valid_q <= queue_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  //--------------------------------------------------------------------------
  // Head

  dma_read_ar_t head;
  logic [FUNC_W-1:0] func;
  logic active_q;
  logic [EntryW-1:0] entry_q;
  logic [PAGE_SHIFT-1:0] cur_q;
  logic [DMA_CHUNK_IDX_W-1:0] index_q;
  dma_chunk_tag_t pack_q[Slots-1];
  logic [PAGE_SHIFT-1:0] cur;
  logic [DMA_CHUNK_IDX_W-1:0] index;
  logic [EntryW-1:0] entry;
  dma_read_chunk_t chunk;
  logic fail;
  logic admit;
  logic go_fail, go_chunk;
  logic err_pending_q;

  assign head = queue_q[0];
  assign func = head.req.user[FUNC_W-1:0];
  assign cur = active_q ? cur_q : head.req.addr[PAGE_SHIFT-1:0];
  assign index = active_q ? index_q : '0;
  assign entry = active_q ? entry_q : entry_i;
  assign chunk = dma_read_chunk(cur, head.last);

  // A read is failed or admitted at its first piece only. The function state is
  // taken a cycle late here to keep the input ports off the tag handshake. The
  // state at acceptance is in the queue, and the table marks a read that is
  // blocked after its first piece.
  assign fail = head.bad_shape || head.blocked || blocked_q[func];
  assign admit = entry_valid_i && !entries_full_i[func] && !tags_full_i[func];

  assign go_fail = queue_valid_q[0] && !active_q && fail && tag_valid_i &&
      !(err_pending_q && head.bad_shape);
  assign go_chunk = queue_valid_q[0] && (active_q || (!fail && admit)) && tag_valid_i;
  assign pop = go_fail || (go_chunk && chunk.last);

  always_comb begin
    tag_req_o.arid = head.req.id;
    tag_req_o.func = func;
    tag_req_o.len_dw = chunk.len_dw;
    tag_req_o.beats_m1 = go_fail ? head.req.len : BEAT_CNT_W'(chunk.two_lines);
    tag_req_o.last = go_fail || chunk.last;
    tag_req_o.failed = go_fail;
  end
  assign tag_alloc_o = go_fail || go_chunk;

  // Table entry at the first piece
  assign alloc_o = go_chunk && !active_q;
  assign alloc_entry_o = entry_i;
  assign alloc_func_o = func;
  assign alloc_ats_o = head.ats;
  assign alloc_chunks_m1_o = head.chunks_m1;
  assign alloc_fields_o = '{
          page: head.req.addr[AXI_ADDR_W-1:PAGE_SHIFT],
          first: head.req.addr[PAGE_SHIFT-1:0],
          last: head.last,
          tc: head.req.user[8:6]
      };
  assign split_done_o = go_chunk && chunk.last;
  assign split_done_entry_o = entry;

  // The sender makes the byte enables
  logic unused_enables;
  assign unused_enables = ^{chunk.first_be, chunk.last_be};

  // Chunk RAM word, written at its fourth piece or the read's last
  dma_chunk_tag_t new_tag;

  assign new_tag = '{tag: tag_i, gen: tag_gen_i};
  assign chunk_we_o = go_chunk && (index[1:0] == 2'd3 || chunk.last);
  assign chunk_waddr_o = {entry, index[DMA_CHUNK_IDX_W-1:2]};

  always_comb begin
    chunk_wdata_o = '0;
    for (int s = 0; s < Slots; s++) begin
      if (index[1:0] == 2'(s)) begin
        chunk_wdata_o[s*$bits(dma_chunk_tag_t)+:$bits(dma_chunk_tag_t)] = new_tag;
      end else if (s < Slots - 1) begin
        chunk_wdata_o[s*$bits(dma_chunk_tag_t)+:$bits(dma_chunk_tag_t)] = pack_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      entry_q  <= '0;
      cur_q    <= '0;
      index_q  <= '0;
    end else if (go_chunk) begin
      active_q <= !chunk.last;
      entry_q  <= entry;
      cur_q    <= chunk.end_byte + 1'b1;
      index_q  <= index + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_chunk && index[1:0] != 2'd3) begin
      pack_q[index[1:0]] <= new_tag;
    end
  end

  //--------------------------------------------------------------------------
  // A burst of unsupported shape is logged when it takes its failed tag

  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
      err_q         <= '0;
    end else begin
      if (err_pending_q && err_ready_i) begin
        err_pending_q <= 1'b0;
      end
      if (go_fail && head.bad_shape) begin
        err_pending_q      <= 1'b1;
        err_q              <= '0;
        err_q.valid        <= 1'b1;
        err_q.func_known   <= int'(func) < NUM_FUNCTIONS;
        err_q.func         <= func;
        err_q.code         <= ERR_AXI_SUB_BURST;
        err_q.hdr.tlp_type <= TLP_MRD;
        err_q.hdr.req_id   <= 16'(func);
        err_q.hdr.info     <= head.req.addr;
      end
    end
  end

  always_comb begin
    err_o = err_q;
    err_o.valid = err_pending_q;
  end

  // Reads in the queue count as busy until they have an entry or have failed.
  // A read marked to fail never sends, and neither does the rest of a marked
  // read being split, because the table marks its entry too.
  always_comb begin
    func_busy_o = '0;
    for (int q = 0; q < 2; q++) begin
      if (queue_valid_q[q] && !queue_q[q].blocked &&
          int'(queue_q[q].req.user[FUNC_W-1:0]) < NUM_FUNCTIONS) begin
        func_busy_o[queue_q[q].req.user[FUNC_W-1:0]] = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(TagOnlyOffered, tag_alloc_o |-> tag_valid_i)
  `FDL_ASSERT(PiecesCounted, go_chunk && chunk.last |-> index == head.chunks_m1)
  `FDL_ASSERT(PieceWithin256, go_chunk |-> chunk.end_byte[11:8] == cur[11:8])
  `FDL_ASSERT_KNOWN(ArReadyKnown, ar_ready_o)
  `FDL_ASSERT_KNOWN(TagAllocKnown, tag_alloc_o)
  `FDL_COVER(LongSplit, go_chunk && index == 4'd15)
  `FDL_COVER(FailedAtAcceptance, go_fail && !head.bad_shape)
  `FDL_COVER(MarkedWhileQueued, go_fail && !head.bad_shape && !blocked_q[func])
  `FDL_ASSERT(
      FailSkipsLimits,
      queue_valid_q[0] && !active_q && fail && tag_valid_i && !head.bad_shape |-> tag_alloc_o && tag_req_o.failed)

endmodule
