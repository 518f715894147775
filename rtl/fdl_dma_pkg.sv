// Types shared by the DMA bridge and the completion tracker
package fdl_dma_pkg;

  import fdl_pkg::*;

  parameter int unsigned READ_LEN_W = 7;
  parameter int unsigned BEAT_CNT_W = 8;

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

endpackage
