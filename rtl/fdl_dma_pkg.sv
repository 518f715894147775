// Types shared by the DMA bridge and the completion tracker
package fdl_dma_pkg;

  import fdl_pkg::*;

  parameter int unsigned READ_LEN_W = 7;
  parameter int unsigned BEAT_CNT_W = 8;

  // Writes held from AW until B, their lookup ids, and reads held from AR until split
  parameter int unsigned DMA_WRITE_ENTRIES = 128;
  parameter int unsigned DMA_WRITE_LOOKUPS = 32;
  parameter int unsigned DMA_READ_SLOTS = 32;

  // Parking store in lines, handed out in blocks, and the room kept for one whole burst
  parameter int unsigned DMA_PARK_LINES = 512;
  parameter int unsigned DMA_PARK_BLOCK_LINES = 4;
  parameter int unsigned DMA_PARK_BLOCKS = DMA_PARK_LINES / DMA_PARK_BLOCK_LINES;
  parameter int unsigned DMA_PARK_BURST_BLOCKS = 8;

  // Write side limits of one function
  parameter int unsigned DMA_WRITE_FUNC_ENTRIES = 64;
  parameter int unsigned DMA_WRITE_FUNC_BLOCKS = 80;
  parameter int unsigned DMA_WRITE_FUNC_LOOKUPS = 16;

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

  // A read slot waits for its turn, sits in the splitter, waits for a result
  // after a failed split, or waits to give its epoch back
  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_WAIT    = 3'd1,
    SLOT_PICKED  = 3'd2,
    SLOT_ORPHAN  = 3'd3,
    SLOT_RELEASE = 3'd4
  } dma_slot_state_e;

  // Bursts we answer with SLVERR: FIXED or WRAP, narrow multi-beat, or crossing 4 KB
  function automatic logic dma_bad_shape(logic [4:0] line, logic [7:0] len, logic [2:0] size,
                                         logic [1:0] burst);
    logic [8:0] end_line;
    end_line = 9'(line) + 9'(len);
    return burst != AXI_BURST_INCR || (size != AXI_SIZE_FULL && len != '0) ||
        (size == AXI_SIZE_FULL && end_line > 9'd31);
  endfunction

endpackage
