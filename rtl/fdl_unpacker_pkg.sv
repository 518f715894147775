// Types shared by the TLP unpacker and its decode stages
package fdl_unpacker_pkg;

  import fdl_pkg::*;

  parameter int unsigned POS_W = 11;
  parameter int unsigned BEATS_W = 3;
  parameter int unsigned MAX_STARTS = 8;
  parameter int unsigned START_COUNT_W = $clog2(MAX_STARTS + 1);

  // TLP starts handed on in one cycle: two request lanes and four completion
  // ports
  parameter int unsigned NUM_START_PORTS = 6;
  parameter int unsigned TLP_COUNT_W = $clog2(NUM_START_PORTS + 1);

  // Output ports for the cut-off log: request lanes 0 and 1, completion,
  // translation completion, message completion and the second completion lane
  parameter int unsigned UNPACK_PORTS = 6;

  // Where a TLP goes once its header is decoded
  typedef enum logic [2:0] {
    DEST_DROP     = 3'd0,
    DEST_REQ_DATA = 3'd1,
    DEST_REQ      = 3'd2,
    DEST_CPL      = 3'd3,
    DEST_ATS      = 3'd4,
    DEST_MSG      = 3'd5
  } unpack_dest_e;

  typedef enum logic [2:0] {
    LANE_NONE = 3'd0,
    LANE_REQ0 = 3'd1,
    LANE_REQ1 = 3'd2,
    LANE_CPL = 3'd3,
    LANE_ATS = 3'd4,
    LANE_MSG = 3'd5,
    // Second completion lane, for completions without data to DMA tags
    LANE_CPL_BARE = 3'd6
  } unpack_lane_e;

  // Header decode at one DW position; first_last is the last DW, counted from
  // the header, that the first beat needs
  typedef struct packed {
    unpack_dest_e        dest;
    logic                has_data;
    logic [BEATS_W-1:0]  beats;
    logic [DW_IDX_W-1:0] start_dw;
    logic [5:0]          first_last;
    logic                posted;
    logic                vc;
  } tlp_meta_t;

  parameter int unsigned FLIT_DW = TLP_SPACE_DW;
  parameter int unsigned STRADDLE_DW = TLP_HDR_DW - 1;
  parameter int unsigned FULL_DECODE_DW = FLIT_DW - STRADDLE_DW;

  typedef logic [FLIT_DW-1:0][31:0] flit_dws_t;

  // Decode of one flit at every DW position. The last STRADDLE_DW positions
  // hold only the fields of their first DW. follow marks a position whose TLP
  // is followed by another TLP start in the same flit.
  typedef struct packed {
    logic [5:0]                    first_start;
    logic [FLIT_DW-1:0]            nop;
    logic [FLIT_DW-1:0]            follow;
    logic [FLIT_DW-1:0][POS_W-1:0] next;
    tlp_meta_t [FLIT_DW-1:0]       meta;
  } flit_meta_t;

  // Full decode of the headers that start in the last DWs of the flit before
  typedef tlp_meta_t [STRADDLE_DW-1:0] straddle_meta_t;

  // One TLP start of a flit. A straddling header takes its decode, and need,
  // from the next flit's straddle_meta_t once that flit is in the window.
  // need is the last DW of the first beat and last the TLP's last DW, both
  // counted from the start of the flit, and last is only meaningful for TLPs
  // that are not dropped.
  typedef struct packed {
    logic       straddle;
    logic [5:0] hdr_pos;
    logic [6:0] need;
    logic [7:0] last;
    tlp_meta_t  meta;
  } tlp_start_t;

  typedef tlp_start_t [MAX_STARTS-1:0] start_list_t;

  // A flit with its TLP starts in link order. overfull marks a flit with more
  // starts than the list holds, which breaks the packing rule.
  typedef struct packed {
    logic                     overfull;
    logic [START_COUNT_W-1:0] count;
    start_list_t              starts;
    straddle_meta_t           prev_meta;
    flit_dws_t                dws;
  } flit_starts_t;

  // Window of two flits, plans of the two beat engines and the request pairs
  parameter int unsigned NUM_ENGINES = 2;
  parameter int unsigned WIN_POS_W = 8;
  parameter int unsigned HDR_POS_W = 7;
  parameter int unsigned PAIR_DEPTH = 3;
  parameter int unsigned PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1);

  typedef logic [WIN_POS_W-1:0] win_pos_t;

  // What one engine does in a cycle, for the extract stage a cycle later.
  // A cut drop is a TLP dropped after a link down, and partial marks one
  // whose header did not arrive whole.
  typedef struct packed {
    logic                 valid;
    unpack_lane_e         lane;
    logic                 sop;
    logic                 eop;
    logic                 data_valid;
    logic                 drop;
    logic                 cut;
    logic                 partial;
    logic [HDR_POS_W-1:0] hdr_pos;
    win_pos_t             line_offset;
    logic [DW_IDX_W-1:0]  lane_lo;
    logic [DW_IDX_W-1:0]  lane_hi;
    logic [TICKET_W-1:0]  ticket;
  } slot_plan_t;

endpackage
