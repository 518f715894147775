// Receive buffer and AXI manager types
package fdl_rx_pkg;

  import fdl_pkg::*;

  // Header store, banked by the low slot bits
  parameter int unsigned RX_HDR_BANKS = 4;
  parameter int unsigned RX_HDR_BANK_W = $clog2(RX_HDR_BANKS);
  parameter int unsigned RX_HDR_BANK_DEPTH = RX_HDR_CREDITS / RX_HDR_BANKS;
  parameter int unsigned RX_HDR_ADDR_W = $clog2(RX_HDR_BANK_DEPTH);
  parameter int unsigned RX_SLOT_W = RX_HDR_ADDR_W + RX_HDR_BANK_W;

  // Line store, banked by the low line bits
  parameter int unsigned RX_LINE_BANKS = 4;
  parameter int unsigned RX_LINE_BANK_W = $clog2(RX_LINE_BANKS);
  parameter int unsigned RX_LINE_BANK_DEPTH = RX_DATA_CREDITS / RX_LINE_BANKS;
  parameter int unsigned RX_LINE_ADDR_W = $clog2(RX_LINE_BANK_DEPTH);
  parameter int unsigned RX_LINE_IDX_W = RX_LINE_ADDR_W + RX_LINE_BANK_W;

  // Queues: index {vc, non-posted}
  parameter int unsigned RX_NUM_QUEUES = 2 * NUM_VCS;
  parameter int unsigned RX_QUEUE_W = $clog2(RX_NUM_QUEUES);

  // Posted retirement window per VC
  parameter int unsigned RETIRE_DEPTH = 64;
  parameter int unsigned RETIRE_W = $clog2(RETIRE_DEPTH);

  // Number of a record among its function's records, to tell those queued
  // before the function's latest reset (fdl_rx_stale)
  parameter int unsigned RX_SEQ_W = 10;

  // Stored with every header
  typedef struct packed {
    tlp_hdr_t                 hdr;
    logic [FUNC_W-1:0]        func;
    logic                     func_known;
    logic [RX_LINE_IDX_W-1:0] first_line;
    logic [TICKET_W-1:0]      ticket;
    logic [RX_SEQ_W-1:0]      seq;
    // Link down cut the TLP off after this many of its lines
    logic                     cut_off;
    logic [2:0]               cut_lines;
    // Completion share units of a request that the dispatch answers, and a
    // configuration write that starts a function reset
    logic [1:0]               unit_count;
    logic                     flr;
  } rx_rec_t;

  // Marks of a non-posted request that was held for its completion share and
  // came back: held, a link down or a reset of its function met it there, and
  // the units of its share that it reserved on its way back (none if zero)
  typedef struct packed {
    logic       held;
    logic       down;
    logic       reset;
    logic [1:0] reserved;
  } rx_marks_t;

  // One lane of the input pair, with the target function of a first beat
  typedef struct packed {
    logic            valid;
    rx_beat_t        beat;
    logic [FUNC_W:0] target;
  } rx_lane_t;

  // Header write into a bank, a cycle after allocation
  typedef struct packed {
    logic [RX_HDR_BANK_W-1:0] bank;
    logic [RX_HDR_ADDR_W-1:0] addr;
    rx_rec_t                  rec;
  } rx_hdr_write_t;

  typedef enum logic [2:0] {
    ROUTE_DROP   = 3'd0,
    ROUTE_AXI_WR = 3'd1,
    ROUTE_AXI_RD = 3'd2,
    ROUTE_CFG    = 3'd3,
    ROUTE_MSG    = 3'd4,
    ROUTE_INV    = 3'd5,
    ROUTE_UR     = 3'd6,
    ROUTE_HOLD   = 3'd7
  } rx_route_e;

  // One beat leaving a dispatch engine. A non-posted request carries its
  // header slot, its marks, and whether its share units were taken.
  typedef struct packed {
    rx_route_e            route;
    logic                 log_err;
    rx_rec_t              rec;
    logic [RX_SLOT_W-1:0] slot;
    rx_marks_t            marks;
    logic                 counted;
    logic [LINE_W-1:0]    data;
    logic                 data_valid;
    logic                 sop;
    logic                 eop;
  } rx_item_t;

  // Receive buffer to AXI manager
  typedef struct packed {
    tlp_hdr_t            hdr;
    logic [FUNC_W-1:0]   func;
    logic [RETIRE_W-1:0] retire_slot;
    logic [LINE_W-1:0]   data;
    logic                sop;
    logic                eop;
  } mgr_wr_beat_t;

  // The read carries the share units of its completion, to give back if it
  // ends without one
  typedef struct packed {
    tlp_hdr_t            hdr;
    logic [FUNC_W-1:0]   func;
    logic [TICKET_W-1:0] ticket;
    logic [1:0]          unit_count;
  } mgr_rd_req_t;

  // Write response seen, by VC and retirement slot
  typedef struct packed {
    logic                valid;
    logic                vc;
    logic [RETIRE_W-1:0] slot;
  } mgr_retire_t;

  // Non-posted and completion TLPs, everything but the posted class
  function automatic logic is_non_posted(tlp_type_e tlp_type);
    return tlp_class(tlp_type) != CLASS_P;
  endfunction

  function automatic logic is_inv_msg(tlp_type_e tlp_type);
    return tlp_type == TLP_INV_REQ || tlp_type == TLP_INV_CPL;
  endfunction

  // Completion fields, PCIe rules for lower address and byte count. The
  // request header is read in part, so unused bits are waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] first_byte_offset(logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    if (be[3]) return 2'd3;
    return 2'd0;
  endfunction

  function automatic logic [1:0] last_byte_offset(logic [3:0] be);
    if (be[3]) return 2'd3;
    if (be[2]) return 2'd2;
    if (be[1]) return 2'd1;
    return 2'd0;
  endfunction

  function automatic logic [12:0] cpl_byte_count(tlp_hdr_t req);
    if (req.len_dw == LEN_W'(1)) begin
      if (req.first_be == 4'b0000) return 13'd1;
      return 13'(last_byte_offset(req.first_be)) - 13'(first_byte_offset(req.first_be)) + 13'd1;
    end
    return {1'b0, req.len_dw, 2'b00} - 13'(first_byte_offset(
        req.first_be
    )) - 13'(2'd3 - last_byte_offset(
        req.last_be
    ));
  endfunction

  // Lines touched by the data that a memory read asks for
  function automatic logic [2:0] read_lines(tlp_hdr_t req);
    info_mem_t mem;
    logic [LEN_W:0] last_dw;
    mem = info_mem_t'(req.info);
    last_dw = (LEN_W + 1)'(mem.addr_dw[DW_IDX_W-1:0]) + (LEN_W + 1)'(req.len_dw) - 1'b1;
    return 3'(last_dw[LEN_W:DW_IDX_W]) + 3'd1;
  endfunction

  function automatic logic [6:0] cpl_lower_addr(tlp_hdr_t req);
    info_mem_t mem;
    mem = info_mem_t'(req.info);
    return {mem.addr_dw[4:0], first_byte_offset(req.first_be)};
  endfunction

  function automatic tlp_hdr_t cpl_header(tlp_hdr_t req, logic [FUNC_W-1:0] completer,
                                          cpl_status_e status, logic with_data);
    tlp_hdr_t  cpl;
    info_cpl_t info;
    info            = '0;
    info.status     = status;
    info.completer  = completer;
    info.lower_addr = cpl_lower_addr(req);
    info.byte_count = cpl_byte_count(req);
    cpl             = '0;
    cpl.tlp_type    = with_data ? TLP_CPLD : TLP_CPL;
    cpl.len_dw      = with_data ? req.len_dw : '0;
    cpl.vc          = req.vc;
    cpl.ro          = req.ro;
    cpl.gen         = req.gen;
    cpl.req_id      = req.req_id;
    cpl.tag         = req.tag;
    cpl.info        = info;
    return cpl;
  endfunction

  // Units of the completion that a non-posted request will get: those of its
  // completion header for a memory read (also when answered UR), one for a
  // configuration request, none for what the dispatch does not answer
  function automatic logic [1:0] share_units(tlp_hdr_t req);
    case (req.tlp_type)
      TLP_MRD: return cpl_units(cpl_header(req, '0, CPL_SC, 1'b1));
      TLP_CFGRD, TLP_CFGWR: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // A configuration write that sets the function-reset bit of DEVCTL, decoded
  // as the function manager does
  parameter logic [9:0] CFG_REG_DEVCTL = 10'h010;
  parameter int unsigned DEVCTL_FLR_BIT = 15;

  function automatic logic is_flr_write(rx_beat_t beat);
    info_cfg_t cfg;
    cfg = info_cfg_t'(beat.hdr.info);
    return beat.hdr.tlp_type == TLP_CFGWR && cfg.reg_num == CFG_REG_DEVCTL
        && beat.hdr.first_be[DEVCTL_FLR_BIT/8] && beat.data_valid && beat.data[DEVCTL_FLR_BIT];
  endfunction

  // Function whose share a request uses: its own, or the PF's when it is not known
  function automatic logic [FUNC_W-1:0] share_func(rx_rec_t rec);
    return rec.func_known ? rec.func : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
