// Fundao-TL shared parameters, layouts and unit interface types
package fdl_pkg;

  // Sizes
  parameter int unsigned NUM_FUNCTIONS = 64;
  parameter int unsigned FUNC_W = $clog2(NUM_FUNCTIONS);
  parameter int unsigned NUM_VCS = 2;
  parameter int unsigned REPLAY_DEPTH = 256;
  parameter int unsigned HOLD_DEPTH = 128;
  parameter int unsigned NUM_TAGS = 512;
  parameter int unsigned NUM_ATS_TAGS = 32;
  parameter int unsigned NUM_MSG_TAGS = 32;
  parameter int unsigned TAG_W = 10;
  parameter int unsigned GEN_W = 4;
  parameter int unsigned SEQ_W = 10;
  parameter int unsigned SEQ_MOD = 1 << SEQ_W;

  // Translation cache
  parameter int unsigned ATC_ENTRIES = 512;
  parameter int unsigned ATC_WAYS = 8;
  parameter int unsigned ATC_SETS = ATC_ENTRIES / ATC_WAYS;
  parameter int unsigned INV_QUEUE_DEPTH = 32;
  parameter int unsigned EPOCH_W = 2;
  parameter int unsigned ATC_ID_W = 5;
  parameter int unsigned PAGE_SHIFT = 12;
  parameter int unsigned PAGE_W = 64 - PAGE_SHIFT;
  parameter int unsigned NUM_XLAT_RELEASE = 6;

  // Tag ranges
  parameter logic [TAG_W-1:0] ATS_TAG_BASE = TAG_W'(512);
  parameter logic [TAG_W-1:0] MSG_TAG_BASE = TAG_W'(544);

  // Flit layout (bytes of the logical flit, before interleave)
  parameter int unsigned FLIT_BYTES = 256;
  parameter int unsigned FLIT_W = FLIT_BYTES * 8;
  parameter int unsigned FLIT_HDR_BYTES = 6;
  parameter int unsigned FLIT_HDR_W = FLIT_HDR_BYTES * 8;
  parameter int unsigned TLP_SPACE_BYTES = 236;
  parameter int unsigned TLP_SPACE_DW = TLP_SPACE_BYTES / 4;
  parameter int unsigned TLP_SPACE_W = TLP_SPACE_BYTES * 8;
  parameter int unsigned CRC_BYTES = 8;
  parameter int unsigned CRC_W = CRC_BYTES * 8;
  parameter int unsigned CRC_COVER_BYTES = FLIT_HDR_BYTES + TLP_SPACE_BYTES;
  parameter int unsigned CRC_COVER_W = CRC_COVER_BYTES * 8;
  parameter int unsigned FEC_DATA_BYTES = CRC_COVER_BYTES + CRC_BYTES;
  parameter int unsigned FEC_PARITY_BYTES = 2;
  parameter int unsigned FEC_GROUPS = 3;
  parameter int unsigned TLP_SPACE_OFFSET = FLIT_HDR_BYTES;
  parameter int unsigned CRC_OFFSET = CRC_COVER_BYTES;

  // CRC-64, ECMA-182 polynomial, not reflected
  parameter logic [CRC_W-1:0] CRC_POLY = 64'h42F0_E1EB_A9EA_3693;
  parameter logic [CRC_W-1:0] CRC_INIT = '1;
  parameter logic [CRC_W-1:0] CRC_XOROUT = '1;

  // Data path
  parameter int unsigned LINE_BYTES = 128;
  parameter int unsigned LINE_W = LINE_BYTES * 8;
  parameter int unsigned LINE_DW = LINE_BYTES / 4;
  parameter int unsigned DW_IDX_W = $clog2(LINE_DW);
  parameter int unsigned MAX_PAYLOAD_BYTES = 512;
  parameter int unsigned MAX_PAYLOAD_DW = MAX_PAYLOAD_BYTES / 4;
  parameter int unsigned MAX_READ_BYTES = 256;
  parameter int unsigned MAX_TLP_LINES = MAX_PAYLOAD_BYTES / LINE_BYTES;
  parameter int unsigned TLP_HDR_DW = 4;
  parameter int unsigned TLP_HDR_W = TLP_HDR_DW * 32;
  parameter int unsigned LEN_W = 10;
  parameter int unsigned MSG_DATA_BYTES = 64;
  parameter int unsigned MSG_DATA_W = MSG_DATA_BYTES * 8;

  // AXI
  parameter int unsigned AXI_ADDR_W = 64;
  parameter int unsigned AXI_DATA_W = LINE_W;
  parameter int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  parameter int unsigned AXI_ID_W = 8;
  parameter int unsigned AXI_USER_W = 10;
  parameter logic [2:0] AXI_SIZE_FULL = 3'd7;
  parameter logic [1:0] AXI_BURST_INCR = 2'b01;
  parameter logic [1:0] AXI_RESP_OKAY = 2'b00;
  parameter logic [1:0] AXI_RESP_SLVERR = 2'b10;
  parameter logic [1:0] AXI_RESP_DECERR = 2'b11;

  // APB
  parameter int unsigned APB_ADDR_W = 16;
  parameter int unsigned APB_DATA_W = 32;

  // Credits
  parameter int unsigned CREDIT_W = 12;
  parameter int unsigned RX_HDR_CREDITS = 384;
  parameter int unsigned RX_DATA_CREDITS = 256;

  // Flit header
  typedef enum logic [1:0] {
    ACK_ACK  = 2'd0,
    ACK_SNAK = 2'd1,
    ACK_GBN  = 2'd2,
    ACK_RSVD = 2'd3
  } ack_type_e;

  typedef enum logic [1:0] {
    FLIT_NOP     = 2'd0,
    FLIT_PAYLOAD = 2'd1,
    FLIT_RSVD2   = 2'd2,
    FLIT_RSVD3   = 2'd3
  } flit_type_e;

  typedef enum logic [3:0] {
    CU_P_HDR_VC0     = 4'd0,
    CU_P_DATA_VC0    = 4'd1,
    CU_NP_HDR_VC0    = 4'd2,
    CU_NP_DATA_VC0   = 4'd3,
    CU_P_HDR_VC1     = 4'd4,
    CU_P_DATA_VC1    = 4'd5,
    CU_NP_HDR_VC1    = 4'd6,
    CU_NP_DATA_VC1   = 4'd7,
    CU_SH_HDR        = 4'd8,
    CU_SH_DATA       = 4'd9,
    CU_RECLAIM_HDR   = 4'd10,
    CU_RECLAIM_DATA  = 4'd11,
    CU_CONFIRM0_HDR  = 4'd12,
    CU_CONFIRM0_DATA = 4'd13,
    CU_CONFIRM1_HDR  = 4'd14,
    CU_CONFIRM1_DATA = 4'd15
  } cu_sel_e;

  parameter int unsigned NUM_CU_SEL = 10;
  parameter logic [5:0] FIRST_START_NONE = 6'h3F;

  typedef struct packed {
    logic [CREDIT_W-1:0] cu_value;
    cu_sel_e             cu_sel;
    logic                cu_valid;
    logic [5:0]          first_start;
    flit_type_e          flit_type;
    logic                nak_id;
    ack_type_e           ack_type;
    logic [SEQ_W-1:0]    ack_seq;
    logic [SEQ_W-1:0]    seq;
  } flit_hdr_t;

  typedef struct packed {
    logic                cu_valid;
    cu_sel_e             cu_sel;
    logic [CREDIT_W-1:0] cu_value;
  } credit_update_t;

  typedef struct packed {
    ack_type_e        ack_type;
    logic [SEQ_W-1:0] ack_seq;
    logic             nak_id;
  } ack_info_t;

  // TLP header
  typedef enum logic [7:0] {
    TLP_NOP       = 8'h00,
    TLP_MRD       = 8'h01,
    TLP_CFGRD     = 8'h04,
    TLP_CPL       = 8'h0A,
    TLP_TRANS_REQ = 8'h10,
    TLP_MSG       = 8'h30,
    TLP_INV_REQ   = 8'h31,
    TLP_INV_CPL   = 8'h32,
    TLP_MWR       = 8'h41,
    TLP_CFGWR     = 8'h44,
    TLP_CPLD      = 8'h4A,
    TLP_MSGD      = 8'h70
  } tlp_type_e;

  typedef enum logic [2:0] {
    CPL_SC = 3'd0,
    CPL_UR = 3'd1,
    CPL_CA = 3'd2
  } cpl_status_e;

  typedef enum logic [1:0] {
    AT_UNTRANSLATED = 2'b00,
    AT_TRANSLATED   = 2'b10
  } addr_type_e;

  typedef enum logic [1:0] {
    CLASS_P = 2'd0,
    CLASS_NP = 2'd1,
    CLASS_CPL = 2'd2,
    CLASS_NONE = 2'd3
  } tlp_class_e;

  typedef struct packed {
    logic [63:0]      info;
    logic [1:0]       rsvd1;
    logic [3:0]       first_be;
    logic [TAG_W-1:0] tag;
    logic [15:0]      req_id;
    logic [1:0]       rsvd0;
    logic [3:0]       last_be;
    logic [GEN_W-1:0] gen;
    logic             ep;
    logic             sh;
    logic             ro;
    logic             vc;
    logic [LEN_W-1:0] len_dw;
    tlp_type_e        tlp_type;
  } tlp_hdr_t;

  // Views of the info field
  typedef struct packed {
    logic [61:0] addr_dw;
    addr_type_e  at;
  } info_mem_t;

  typedef struct packed {
    logic [34:0]       rsvd;
    logic [12:0]       byte_count;
    logic [6:0]        lower_addr;
    logic [FUNC_W-1:0] completer;
    cpl_status_e       status;
  } info_cpl_t;

  typedef struct packed {
    logic [47:0]       rsvd;
    logic [9:0]        reg_num;
    logic [FUNC_W-1:0] target;
  } info_cfg_t;

  typedef struct packed {
    logic [51:0]       page;
    logic [5:0]        size_log2;
    logic [FUNC_W-1:0] target;
  } info_inv_t;

  typedef struct packed {
    logic [49:0]       payload;
    logic [FUNC_W-1:0] target;
    logic [7:0]        code;
  } info_msg_t;

  // Translation completion payload, two DWs
  typedef struct packed {
    logic [51:0] page;
    logic [5:0]  size_log2;
    logic [2:0]  rsvd;
    logic        fault;
    logic        write_ok;
    logic        read_ok;
  } trans_result_t;

  function automatic logic tlp_has_data(tlp_type_e t);
    return t[6];
  endfunction

  function automatic tlp_class_e tlp_class(tlp_type_e t);
    case (t)
      TLP_MWR, TLP_MSG, TLP_MSGD, TLP_INV_REQ, TLP_INV_CPL: return CLASS_P;
      TLP_MRD, TLP_CFGRD, TLP_CFGWR, TLP_TRANS_REQ: return CLASS_NP;
      TLP_CPL, TLP_CPLD: return CLASS_CPL;
      default: return CLASS_NONE;
    endcase
  endfunction

  // DW count of the whole TLP on the wire
  function automatic logic [7:0] tlp_wire_dw(tlp_hdr_t h);
    return 8'(TLP_HDR_DW) + (tlp_has_data(h.tlp_type) ? 8'(h.len_dw) : 8'd0);
  endfunction

  // First payload DW inside its 128-byte line
  function automatic logic [DW_IDX_W-1:0] tlp_start_dw(tlp_hdr_t h);
    info_mem_t mem;
    info_cpl_t cpl;
    mem = info_mem_t'(h.info);
    cpl = info_cpl_t'(h.info);
    case (h.tlp_type)
      TLP_MWR, TLP_MRD: return mem.addr_dw[DW_IDX_W-1:0];
      TLP_CPLD: return cpl.lower_addr[6:2];
      default: return '0;
    endcase
  endfunction

  // Lines touched by the payload, one data credit each
  function automatic logic [2:0] tlp_num_lines(tlp_hdr_t h);
    logic [LEN_W:0] last_dw;
    if (!tlp_has_data(h.tlp_type)) return 3'd0;
    last_dw = (LEN_W + 1)'(tlp_start_dw(h)) + (LEN_W + 1)'(h.len_dw) - 1'b1;
    return 3'(last_dw[LEN_W:DW_IDX_W]) + 3'd1;
  endfunction

  // Completion share units: 128-byte lines that the completion's bytes span, at
  // least one. A completion that the block counts spans at most three.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] cpl_units(tlp_hdr_t h);
    info_cpl_t cpl;
    logic [13:0] last_byte;
    cpl = info_cpl_t'(h.info);
    if (cpl.byte_count == '0) return 2'd1;
    last_byte = 14'(cpl.lower_addr) + 14'(cpl.byte_count) - 14'd1;
    if (last_byte[13:7] >= 7'd3) return 2'd3;
    return 2'(last_byte[8:7]) + 2'd1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Misc ports of the transmit queues
  parameter int unsigned MISC_CFG = 0;
  parameter int unsigned MISC_UR = 1;
  parameter int unsigned MISC_MSG = 2;
  parameter int unsigned MISC_ATC = 3;

  function automatic logic [FUNC_W-1:0] req_function(logic [15:0] req_id);
    return req_id[FUNC_W-1:0];
  endfunction

  // Transmit queue classes
  typedef enum logic [1:0] {
    TXQ_P_STRICT  = 2'd0,
    TXQ_P_RELAXED = 2'd1,
    TXQ_NP        = 2'd2,
    TXQ_CPL       = 2'd3
  } txq_class_e;

  // Invalidation epoch of a translated TLP, carried beside it until its last
  // byte is placed in a flit or it is dropped
  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
  } xlat_tag_t;

  // Enqueue descriptor: the header and the function whose queue it joins
  typedef struct packed {
    xlat_tag_t         xlat;
    logic [FUNC_W-1:0] func;
    tlp_hdr_t          hdr;
  } txq_desc_t;

  // Queue to packer: a header or part of one payload line
  typedef struct packed {
    xlat_tag_t           xlat;
    logic [LINE_W-1:0]   data;
    logic [DW_IDX_W-1:0] start_dw;
    logic [DW_IDX_W:0]   dw_count;
    logic                sop;
    logic                eop;
  } tx_chunk_t;

  // Non-posted lane: header and at most one payload DW
  typedef struct packed {
    xlat_tag_t   xlat;
    logic [31:0] data;
    tlp_hdr_t    hdr;
  } tx_np_tlp_t;

  // Packer to framer
  typedef struct packed {
    logic [5:0]             first_start;
    logic [TLP_SPACE_W-1:0] tlp_space;
  } flit_body_t;

  // Unpacker to the receive units: one beat a cycle, payload address-aligned
  typedef struct packed {
    tlp_hdr_t          hdr;
    logic [LINE_W-1:0] data;
    logic              data_valid;
    logic              sop;
    logic              eop;
  } rx_beat_t;

  // Completion beat with the posted ordering ticket of its VC
  parameter int unsigned TICKET_W = 12;
  typedef struct packed {
    logic [TICKET_W-1:0] p_ticket;
    rx_beat_t            beat;
  } rx_cpl_beat_t;

  // Credit returns from the receive buffer
  typedef struct packed {
    logic       valid;
    logic       is_np;
    logic       vc;
    logic       shared;
    logic [2:0] lines;
  } credit_free_t;

  // Translation lookup from the DMA bridge. The id is the client's own slot and
  // comes back with the result, which may return out of order.
  typedef struct packed {
    logic [ATC_ID_W-1:0] id;
    logic [FUNC_W-1:0]   func;
    logic [PAGE_W-1:0]   page;
    logic                write;
  } atc_req_t;

  // Translation result. ok: the page is translated and the access is allowed,
  // and the request counts under epoch until released. Otherwise the DMA ends
  // with SLVERR.
  typedef struct packed {
    logic [ATC_ID_W-1:0] id;
    logic                ok;
    logic [PAGE_W-1:0]   page;
    logic [EPOCH_W-1:0]  epoch;
  } atc_rsp_t;

  // Function configuration seen by the units
  typedef logic [NUM_FUNCTIONS-1:0] func_vec_t;

  typedef struct packed {
    logic [63:0]       pf_bar_base;
    logic [5:0]        pf_bar_log2;
    logic [63:0]       vf_bar_base;
    logic [5:0]        vf_bar_log2;
    logic [FUNC_W-1:0] num_vfs;
    logic              vf_enable;
    func_vec_t         mem_enable;
    func_vec_t         bus_master;
  } bar_cfg_t;

  // Completion timeout, 2^(10+code) cycles
  typedef logic [3:0] cto_code_t;

  // Link
  typedef enum logic [1:0] {
    LINK_DOWN    = 2'd0,
    LINK_INIT    = 2'd1,
    LINK_UP      = 2'd2,
    LINK_RETRAIN = 2'd3
  } link_state_e;

  // Errors logged per function
  typedef enum logic [3:0] {
    ERR_NONE           = 4'd0,
    ERR_MALFORMED      = 4'd1,
    ERR_UNSUPPORTED    = 4'd2,
    ERR_UNEXPECTED_CPL = 4'd3,
    ERR_CPL_STATUS     = 4'd4,
    ERR_POISONED       = 4'd5,
    ERR_CPL_TIMEOUT    = 4'd6,
    ERR_TRANS_FAULT    = 4'd7,
    ERR_AXI_MGR_RESP   = 4'd8,
    ERR_AXI_SUB_BURST  = 4'd9,
    ERR_LINK_DOWN      = 4'd10,
    ERR_FUNC_RESET     = 4'd11
  } err_code_e;

  typedef struct packed {
    logic              valid;
    logic              func_known;
    logic [FUNC_W-1:0] func;
    err_code_e         code;
    tlp_hdr_t          hdr;
  } err_event_t;

  // Uncorrectable codes, bit n for code n, whichever unit reports them
  localparam logic [15:0] ERR_UNCORRECTABLE = (16'd1 << ERR_MALFORMED) |
      (16'd1 << ERR_CPL_STATUS) | (16'd1 << ERR_POISONED) | (16'd1 << ERR_CPL_TIMEOUT) |
      (16'd1 << ERR_TRANS_FAULT) | (16'd1 << ERR_AXI_MGR_RESP);

  // Event counters, one pulse each
  typedef enum int unsigned {
    STAT_FLIT_TX       = 0,
    STAT_NOP_TX        = 1,
    STAT_REPLAY_TX     = 2,
    STAT_FLIT_RX       = 3,
    STAT_FLIT_BAD      = 4,
    STAT_FEC_CORRECTED = 5,
    STAT_CRC_ERROR     = 6,
    STAT_SNAK_TX       = 7,
    STAT_GBN_TX        = 8,
    STAT_REPLAY_TIMER  = 9,
    STAT_TLP_TX        = 10,
    STAT_TLP_RX        = 11,
    STAT_MALFORMED     = 12,
    STAT_DROP_LINKDOWN = 13,
    STAT_HOLD_FULL     = 14,
    STAT_DUPLICATE     = 15
  } stat_id_e;

  parameter int unsigned NUM_STATS = 16;
  typedef logic [NUM_STATS-1:0] stat_vec_t;

  // Credit partition, per class (P, NP) and VC
  typedef struct packed {
    logic [8:0] sh_hdr;
    logic [8:0] sh_data;
    logic [8:0] ded_hdr_p0;
    logic [8:0] ded_data_p0;
    logic [8:0] ded_hdr_np0;
    logic [8:0] ded_data_np0;
    logic [8:0] ded_hdr_p1;
    logic [8:0] ded_data_p1;
    logic [8:0] ded_hdr_np1;
    logic [8:0] ded_data_np1;
    logic [8:0] cap_hdr;
    logic [8:0] cap_data;
  } credit_partition_t;

endpackage
