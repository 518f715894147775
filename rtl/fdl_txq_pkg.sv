// Sizes and internal types of the transmit queues
package fdl_txq_pkg;

  import fdl_pkg::*;

  // Posted and completion headers
  parameter int unsigned PC_ENTRIES = 512;
  parameter int unsigned PC_BANKS = 4;
  parameter int unsigned PC_PTR_W = $clog2(PC_ENTRIES);

  // Non-posted headers
  parameter int unsigned NP_ENTRIES = 256;
  parameter int unsigned NP_BANKS = 4;
  parameter int unsigned NP_PTR_W = $clog2(NP_ENTRIES);

  // Payload lines
  parameter int unsigned PAY_LINES = 512;
  parameter int unsigned PAY_BANKS = 8;
  parameter int unsigned PAY_PTR_W = $clog2(PAY_LINES);

  // Posted room in lines, where a posted TLP without data counts one. DMA writes are
  // stopped at the DMA bridge's pick (132 lines of one VC, 236 of both) before these
  // backstops, and misc ports are masked at theirs (each VC).
  parameter int unsigned DMA_POSTED_CAP = 248;
  parameter int unsigned DMA_POSTED_TOTAL_CAP = 352;
  parameter int unsigned MISC_POSTED_CAP = 8;
  parameter int unsigned POSTED_COUNT_W = $clog2(PAY_LINES + 1);

  // Completions of the message port, and non-posted TLPs of the message port and of the
  // translation cache, each counted on its own. Completions of the completion port and of
  // the configuration and UR ports are counted in the receive buffer's shares, 136 units at
  // most, where a unit is one header entry with one line.
  parameter int unsigned MISC_CPL_CAP = 8;
  parameter int unsigned MISC_NP_CAP = 32;
  parameter int unsigned CPL_SHARE_UNITS = 136;

  // Headers read back and waiting for the streamer
  parameter int unsigned DESC_DEPTH = 8;

  // Function and VC of a queue set, {function, vc}
  parameter int unsigned FV_W = FUNC_W + 1;

  // Posted sequence numbers, wide enough that every queued TLP of a function and VC
  // lies within half their range
  parameter int unsigned ORDER_W = PC_PTR_W + 2;

  // Queues of one function and VC: strict posted, relaxed posted, non-posted, completion
  parameter int unsigned TXQ_CLASSES = 4;

  typedef logic [PAY_PTR_W-1:0] pay_ptr_t;
  typedef logic [ORDER_W-1:0] order_t;

  // Queue picked by the scheduler
  typedef struct packed {
    logic            valid;
    logic [FV_W-1:0] fv;
    txq_class_e      qclass;
    logic            purge;
  } txq_pick_t;

  // The first tag comes before the second, modulo the tag range
  function automatic logic order_precedes(order_t first, order_t second);
    order_t diff;
    diff = first - second;
    return diff[ORDER_W-1];
  endfunction

  // Header store entry. dma_room marks a TLP whose room is counted for the DMA writer, so the
  // room goes back to the count that took it whatever the TLP's type. cpl_share marks a
  // completion counted in a share of the receive buffer, which gets its units back at the
  // header read. The 169 bits fit in the 192 columns of each bank's three macros.
  typedef struct packed {
    logic                         dma_room;
    logic                         cpl_share;
    xlat_tag_t                    xlat;
    pay_ptr_t [MAX_TLP_LINES-1:0] line;
    tlp_hdr_t                     hdr;
  } pc_entry_t;

  // Non-posted store entry. dma_room marks a request of the DMA read port, whose place goes
  // back to the DMA bridge's share when it is read back. Any other request came from a misc
  // port, and atc_room tells the translation cache's count from the message port's. The
  // 165 bits fit in the 192 columns of each bank's three macros.
  typedef struct packed {
    logic       dma_room;
    logic       atc_room;
    tx_np_tlp_t tlp;
  } np_entry_t;

  // Queue popped by a pick, one cycle after the pick
  typedef struct packed {
    logic                valid;
    logic [PC_PTR_W-1:0] ptr;
    logic [FV_W-1:0]     fv;
    txq_class_e          qclass;
    logic                purge;
  } pc_pop_t;

  typedef struct packed {
    logic                valid;
    logic [NP_PTR_W-1:0] ptr;
    logic [FV_W-1:0]     fv;
    logic                purge;
  } np_pop_t;

  // Header read from the store, on its way to the packer, with the payload banks of its
  // first two lines
  typedef struct packed {
    pc_entry_t            entry;
    logic [FV_W-1:0]      fv;
    logic                 purge;
    logic [PAY_BANKS-1:0] first_banks;
  } pc_desc_t;

  typedef struct packed {
    tx_np_tlp_t      tlp;
    logic [FV_W-1:0] fv;
    logic            purge;
  } np_desc_t;

endpackage
