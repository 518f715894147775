// Types shared by the DMA bridge and the completion tracker
package fdl_dma_pkg;

  import fdl_pkg::*;

  parameter int unsigned READ_LEN_W = 7;
  parameter int unsigned BEAT_CNT_W = 8;

  // Writes held from AW until B, and their lookup ids
  parameter int unsigned DMA_WRITE_ENTRIES = 128;
  parameter int unsigned DMA_WRITE_LOOKUPS = 32;

  // Parking store in lines, handed out in blocks, and the room kept for one whole burst
  parameter int unsigned DMA_PARK_LINES = 512;
  parameter int unsigned DMA_PARK_BLOCK_LINES = 4;
  parameter int unsigned DMA_PARK_BLOCKS = DMA_PARK_LINES / DMA_PARK_BLOCK_LINES;
  parameter int unsigned DMA_PARK_BURST_BLOCKS = 8;

  // Write side limits of one function
  parameter int unsigned DMA_WRITE_FUNC_ENTRIES = 64;
  parameter int unsigned DMA_WRITE_FUNC_BLOCKS = 80;
  parameter int unsigned DMA_WRITE_FUNC_LOOKUPS = 16;

  // Width of the transmit queues' count of posted lines of a VC, which the write pick
  // reads. fdl_top joins the two ports, so a mismatch shows in lint.
  parameter int unsigned DMA_QUEUED_W = 10;

  parameter int unsigned DMA_ENTRY_W = $clog2(DMA_WRITE_ENTRIES);
  parameter int unsigned DMA_BLOCK_W = $clog2(DMA_PARK_BLOCKS);
  parameter int unsigned DMA_LINE_ADDR_W = AXI_ADDR_W - $clog2(LINE_BYTES);

  // One tag request from the read splitter. A failed entry issues no MRd and
  // stands for the rest of its burst, so it may cover up to 256 beats.
  typedef struct packed {
    logic [AXI_ID_W-1:0]   arid;
    logic [FUNC_W-1:0]     func;
    logic [READ_LEN_W-1:0] len_dw;
    logic [BEAT_CNT_W-1:0] beats_m1;
    logic                  last;
    logic                  failed;
  } dma_tag_req_t;

  // An AW or AR as accepted
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AXI_USER_W-1:0] user;
  } dma_axi_req_t;

  // Translation state of an accepted request. done is set by its result, and
  // page and epoch are valid when ok.
  typedef struct packed {
    logic               needed;
    logic               done;
    logic               ok;
    logic [PAGE_W-1:0]  page;
    logic [EPOCH_W-1:0] epoch;
  } dma_xlat_t;

  // A write as it leaves the table for the parking reader. Only bursts of supported
  // shape have lines, so the length fits in five bits.
  typedef struct packed {
    logic [DMA_ENTRY_W-1:0]     entry;
    logic [FUNC_W-1:0]          func;
    logic                       vc;
    logic                       ro;
    logic [DMA_LINE_ADDR_W-1:0] line;
    logic [4:0]                 len;
    dma_xlat_t                  xlat;
    logic [DMA_BLOCK_W-1:0]     first_block;
    logic                       in_reset;
    logic                       link_lost;
    logic                       bad_shape;
  } dma_write_pick_t;

  // A write beat with its burst context, or the one empty beat of a write that fails
  typedef struct packed {
    logic [DMA_ENTRY_W-1:0]                    entry;
    logic [FUNC_W-1:0]                         func;
    logic                                      vc;
    logic                                      ro;
    logic [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0]  line;
    logic                                      first;
    logic                                      last;
    logic                                      blocked;
    logic                                      bad_shape;
    xlat_tag_t                                 xlat;
    logic [AXI_DATA_W-1:0]                     data;
    logic [AXI_STRB_W-1:0]                     strb;
  } dma_beat_t;

  //--------------------------------------------------------------------------
  // Read side

  // Reads held from AR until their last request, lookup ids, and the share of
  // each that one function may hold. A function's reads that are not sent yet
  // hold at most DMA_READ_FUNC_TAGS tags.
  parameter int unsigned DMA_READ_ENTRIES = 128;
  parameter int unsigned DMA_READ_LOOKUPS = 1 << ATC_ID_W;
  parameter int unsigned DMA_READ_FUNC_ENTRIES = 48;
  parameter int unsigned DMA_READ_FUNC_LOOKUPS = 24;
  parameter int unsigned DMA_READ_FUNC_TAGS = 256;
  // Requests picked to send and not yet out of the transmit queues' non-posted store, per
  // function and in all. The rest of the store's 256 headers is kept for the misc ports.
  parameter int unsigned DMA_READ_NP_SHARE = 64;
  parameter int unsigned DMA_READ_NP_TOTAL = 192;
  // A function that already holds requests takes a new read only while all hold at most this
  parameter int unsigned DMA_READ_NP_HOLDER_OPEN = 112;

  // Pieces of one read (4 KB in 256-byte pieces), kept four to a chunk RAM word
  parameter int unsigned DMA_READ_CHUNKS = 16;
  parameter int unsigned DMA_CHUNKS_PER_WORD = 4;
  parameter int unsigned DMA_READ_ENTRY_W = $clog2(DMA_READ_ENTRIES);
  parameter int unsigned DMA_CHUNK_IDX_W = $clog2(DMA_READ_CHUNKS);

  // A read entry is cut into pieces, waits for its translation, has its pieces
  // sent or cancelled, waits for the result of a lookup that is still out, or
  // waits to give its epoch back
  typedef enum logic [2:0] {
    READ_FREE    = 3'd0,
    READ_SPLIT   = 3'd1,
    READ_WAIT    = 3'd2,
    READ_SEND    = 3'd3,
    READ_ORPHAN  = 3'd4,
    READ_RELEASE = 3'd5
  } dma_read_state_e;

  // One tag of a piece, as kept in the chunk RAM
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
  } dma_chunk_tag_t;

  // Fields of an accepted read that its pieces need, in the request RAM. Byte
  // offsets are within the 4 KB page, and last is the read's last byte.
  typedef struct packed {
    logic [PAGE_W-1:0]            page;
    logic [PAGE_SHIFT-1:0]        first;
    logic [PAGE_SHIFT-1:0]        last;
    logic [2:0]                   tc;
  } dma_read_fields_t;

  // An AR as it waits in the splitter's queue, with what was decided at acceptance.
  // blocked is also set by a reset of its function while it waits.
  typedef struct packed {
    dma_axi_req_t          req;
    logic                  ats;
    logic                  blocked;
    logic                  bad_shape;
    logic [PAGE_SHIFT-1:0] last;
    logic [DMA_CHUNK_IDX_W-1:0] chunks_m1;
  } dma_read_ar_t;

  // A read handed from the table to the sender, its page already translated
  // when translated is set. fail: every piece is cancelled.
  typedef struct packed {
    logic [DMA_READ_ENTRY_W-1:0] entry;
    logic [FUNC_W-1:0]           func;
    dma_read_fields_t            fields;
    logic                        translated;
    logic [EPOCH_W-1:0]          epoch;
    logic                        fail;
  } dma_read_send_t;

  // One 256-byte piece starting at byte cur, for a read that ends at last
  typedef struct packed {
    logic [PAGE_SHIFT-1:0] end_byte;
    logic [READ_LEN_W-1:0] len_dw;
    logic                  two_lines;
    logic                  last;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
  } dma_read_chunk_t;

  function automatic dma_read_chunk_t dma_read_chunk(logic [PAGE_SHIFT-1:0] cur,
                                                     logic [PAGE_SHIFT-1:0] last);
    dma_read_chunk_t chunk;
    logic [3:0] first_be, last_be;
    chunk.end_byte = (cur[11:8] == last[11:8]) ? last : {cur[11:8], 8'hFF};
    chunk.two_lines = chunk.end_byte[7] != cur[7];
    chunk.last = cur[11:8] == last[11:8];
    chunk.len_dw = READ_LEN_W'(chunk.end_byte[7:2] - cur[7:2]) + 1'b1;
    first_be = 4'hF << cur[1:0];
    last_be = 4'hF >> (2'd3 - chunk.end_byte[1:0]);
    if (chunk.len_dw == READ_LEN_W'(1)) begin
      chunk.first_be = first_be & last_be;
      chunk.last_be  = 4'h0;
    end else begin
      chunk.first_be = first_be;
      chunk.last_be  = last_be;
    end
    return chunk;
  endfunction

  // Last byte of a read within its page: the end of its last line, or of its
  // size for a narrow one
  function automatic logic [PAGE_SHIFT-1:0] dma_read_last(logic [PAGE_SHIFT-1:0] first,
                                                          logic [4:0] len, logic [2:0] size);
    logic [6:0] narrow_mask;
    logic [4:0] end_line;
    narrow_mask = 7'((8'd1 << size) - 1'b1);
    end_line = first[11:7] + len;
    return (size == AXI_SIZE_FULL) ? {end_line, 7'h7F} : {first[11:7], first[6:0] | narrow_mask};
  endfunction

  // Write table entry searches. The lowest set bit comes as {found, index} from a
  // balanced tree, which is about half as deep as a one-hot grant and its encoder.
  function automatic logic [DMA_ENTRY_W:0] dma_first_entry(logic [DMA_WRITE_ENTRIES-1:0] bits);
    logic [DMA_WRITE_ENTRIES-1:0] any;
    logic [DMA_ENTRY_W-1:0] index[DMA_WRITE_ENTRIES];
    for (int e = 0; e < DMA_WRITE_ENTRIES; e++) begin
      any[e]   = bits[e];
      index[e] = '0;
    end
    for (int level = 0; level < DMA_ENTRY_W; level++) begin
      for (int node = 0; node < (DMA_WRITE_ENTRIES >> (level + 1)); node++) begin
        index[node] = any[2*node] ? index[2*node] :
            (index[2*node+1] | (DMA_ENTRY_W'(1) << level));
        any[node] = any[2*node] || any[2*node+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  // The round robins over the 128 entries of the write and read tables search in two
  // levels, over 16 groups of 8 entries. Each level is a search of at most 16 bits, so the
  // depth stays small however synthesis builds the levels. One prefix over all 128 entries
  // came out as a chain of some 25 AND4 gates, and that missed the clock.
  parameter int unsigned DMA_GROUP_ENTRIES = 8;
  parameter int unsigned DMA_GROUPS = DMA_WRITE_ENTRIES / DMA_GROUP_ENTRIES;
  parameter int unsigned DMA_SEARCH_W =
      DMA_GROUPS > DMA_GROUP_ENTRIES ? DMA_GROUPS : DMA_GROUP_ENTRIES;

  // Bit i is the OR of bits 0 to i, for either level zero-extended
  function automatic logic [DMA_SEARCH_W-1:0] dma_search_prefix(logic [DMA_SEARCH_W-1:0] bits);
    logic [DMA_SEARCH_W-1:0] result;
    result = bits;
    for (int level = 0; level < $clog2(DMA_SEARCH_W); level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  // Round robin over write table entries, as fdl_rr_arb does it, with the pointer kept as
  // the mask of entries after the last grant. The first group with a request after the
  // pointer, or else with any request, is found from the groups' ORs while every group
  // finds its own first request, and the grant is the AND of the two. The index comes
  // from lowest-set trees over all entries beside the grant. Those are shallower than
  // taking the group's number first and then the entry's within it, and the successors'
  // compares and the picked bits wait for the index.
  typedef struct packed {
    logic                         found;
    logic [DMA_ENTRY_W-1:0]       entry;
    logic [DMA_WRITE_ENTRIES-1:0] grant;
    logic [DMA_WRITE_ENTRIES-1:0] after;
  } dma_rr_t;

  function automatic dma_rr_t dma_rr_pick(logic [DMA_WRITE_ENTRIES-1:0] requests,
                                          logic [DMA_WRITE_ENTRIES-1:0] after);
    dma_rr_t pick;
    logic [DMA_WRITE_ENTRIES-1:0] masked;
    logic [DMA_ENTRY_W:0] masked_first, all_first;
    logic use_masked;
    logic [DMA_SEARCH_W-1:0] masked_any, all_any, group_prefix, group_grant, group_after;
    logic [DMA_SEARCH_W-1:0] masked_prefix, all_prefix;
    logic [DMA_GROUP_ENTRIES-1:0] local_prefix, local_grant, local_after;

    // Index
    masked = requests & after;
    masked_first = dma_first_entry(masked);
    all_first = dma_first_entry(requests);
    use_masked = masked_first[DMA_ENTRY_W];
    pick.found = all_first[DMA_ENTRY_W];
    pick.entry = use_masked ? masked_first[DMA_ENTRY_W-1:0] : all_first[DMA_ENTRY_W-1:0];

    // Group
    masked_any = '0;
    all_any = '0;
    for (int g = 0; g < DMA_GROUPS; g++) begin
      masked_any[g] = |masked[g*DMA_GROUP_ENTRIES+:DMA_GROUP_ENTRIES];
      all_any[g] = |requests[g*DMA_GROUP_ENTRIES+:DMA_GROUP_ENTRIES];
    end
    group_prefix = use_masked ? dma_search_prefix(masked_any) : dma_search_prefix(all_any);
    group_grant  = group_prefix & ~(group_prefix << 1);
    group_after  = group_prefix << 1;

    // Entry within each group. A group with a request after the pointer can only be
    // granted from those requests, and the others only while there is none, so each
    // group picks its own search.
    for (int g = 0; g < DMA_GROUPS; g++) begin
      masked_prefix =
          dma_search_prefix(DMA_SEARCH_W'(masked[g*DMA_GROUP_ENTRIES+:DMA_GROUP_ENTRIES]));
      all_prefix =
          dma_search_prefix(DMA_SEARCH_W'(requests[g*DMA_GROUP_ENTRIES+:DMA_GROUP_ENTRIES]));
      local_prefix = DMA_GROUP_ENTRIES'(masked_any[g] ? masked_prefix : all_prefix);
      local_grant = local_prefix & ~(local_prefix << 1);
      local_after = local_prefix << 1;
      for (int i = 0; i < DMA_GROUP_ENTRIES; i++) begin
        pick.grant[g*DMA_GROUP_ENTRIES+i] = group_grant[g] && local_grant[i];
        pick.after[g*DMA_GROUP_ENTRIES+i] = group_after[g] || (group_grant[g] && local_after[i]);
      end
    end
    return pick;
  endfunction

  // Bursts we answer with SLVERR: FIXED or WRAP, narrow multi-beat, or crossing 4 KB
  function automatic logic dma_bad_shape(logic [4:0] line, logic [7:0] len, logic [2:0] size,
                                         logic [1:0] burst);
    logic [8:0] end_line;
    end_line = 9'(line) + 9'(len);
    return burst != AXI_BURST_INCR || (size != AXI_SIZE_FULL && len != '0) ||
        (size == AXI_SIZE_FULL && end_line > 9'd31);
  endfunction

endpackage
