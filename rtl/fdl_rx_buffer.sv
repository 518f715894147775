// Receive buffer for posted and non-posted request TLPs.
// Headers and payload lines sit in banked one-port stores and are linked into
// one queue per class and VC. Arrivals on both request lanes, each with its
// own payload line, are allocated and linked in link order. A TLP that link
// down cuts off is kept with the lines it has and dropped at its queue head,
// which frees them and returns its credits. Two engines
// (posted, non-posted) dispatch each queue in order to the AXI manager, the
// function manager, the message port, the ATC or a UR completion, and every
// departure returns its credits. A non-posted request whose completion would
// pass its function's completion share or the total (128 less CPL_RESERVE
// while its function has posted TLPs listed on its VC in the transmit
// queues), whose function and VC have requests held, or are stalled while the
// total would pass 64 with it, waits in a held list of its function and VC
// until there is room. This module only wires its parts: the input lanes
// (fdl_rx_input),
// allocation (fdl_rx_alloc), queues (fdl_rx_queues), header and line stores
// (fdl_rx_hdr_store, fdl_rx_line_store), the marks of TLPs queued before a
// reset of their function (fdl_rx_stale), engines (fdl_rx_engine), dispatch
// (fdl_rx_dispatch), completion shares (fdl_rx_shares) and held lists
// (fdl_rx_held).

`include "fdl_assert.svh"

module fdl_rx_buffer #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    // Completion units of the total that only requests of functions without
    // posted TLPs listed on their VC may take
    parameter int unsigned CPL_RESERVE   = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Request lanes from the unpacker
    input  logic              req0_valid_i,
    input  fdl_pkg::rx_beat_t req0_i,
    output logic              req0_ready_o,
    input  logic              req1_valid_i,
    input  fdl_pkg::rx_beat_t req1_i,
    output logic              req1_ready_o,

    // Function state
    input fdl_pkg::bar_cfg_t                     bar_cfg_i,
    input logic              [NUM_FUNCTIONS-1:0] func_in_reset_i,
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_listed_i,
    input logic              [NUM_FUNCTIONS-1:0] func_contained_i,
    input logic                                  link_down_i,

    // Credit manager
    output fdl_pkg::credit_free_t credit_take_o[2],
    output fdl_pkg::credit_free_t credit_free_o[2],

    // Function manager
    output logic              cfg_valid_o,
    output fdl_pkg::rx_beat_t cfg_o,
    input  logic              cfg_ready_i,

    // Message port
    output logic              msg_valid_o,
    output fdl_pkg::rx_beat_t msg_o,
    input  logic              msg_ready_i,

    // Invalidation requests
    output logic              inv_valid_o,
    output fdl_pkg::tlp_hdr_t inv_o,
    input  logic              inv_ready_i,

    // UR completions to the transmit queues
    output logic                                     misc_valid_o,
    output fdl_pkg::txq_desc_t                       misc_desc_o,
    output logic               [fdl_pkg::LINE_W-1:0] misc_line_o,
    input  logic                                     misc_ready_i,

    // AXI manager
    output logic                     mgr_wr_valid_o,
    output fdl_rx_pkg::mgr_wr_beat_t mgr_wr_o,
    input  logic                     mgr_wr_ready_i,
    output logic                     mgr_rd_valid_o,
    output fdl_rx_pkg::mgr_rd_req_t  mgr_rd_o,
    input  logic                     mgr_rd_ready_i,
    input  fdl_rx_pkg::mgr_retire_t  mgr_retire_i,

    // Completion share units given back by the transmit queues and the AXI manager
    input logic                       cpl_share_done_i,
    input logic [fdl_pkg::FUNC_W-1:0] cpl_share_done_func_i,
    input logic [                1:0] cpl_share_done_units_i,
    input logic                       rd_units_back_i,
    input logic [fdl_pkg::FUNC_W-1:0] rd_units_back_func_i,
    input logic [                1:0] rd_units_back_units_i,

    output logic [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_o,

    output fdl_pkg::err_event_t                     err_o,
    output logic                [NUM_FUNCTIONS-1:0] func_busy_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam int unsigned QueueCountW = $clog2(RX_HDR_CREDITS + 1);
  localparam int unsigned SidePosted = 0;
  localparam int unsigned SideNonPosted = 1;

  // ---------------------------------------------------------------------------
  // Input pairs and the BAR decode

  rx_lane_t [1:0] head;
  logic head_valid;
  logic head_pop;
  logic [1:0] arrive_known;
  logic [1:0][FUNC_W-1:0] arrive_func;
  logic [1:0] np_arrive;
  logic [1:0] np_arrive_vc;
  logic [1:0] inv_arrive;
  logic [1:0] pair_count;
  logic pair_push;

  fdl_rx_input #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_input (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req0_valid_i  (req0_valid_i),
      .req0_i        (req0_i),
      .req0_ready_o  (req0_ready_o),
      .req1_valid_i  (req1_valid_i),
      .req1_i        (req1_i),
      .req1_ready_o  (req1_ready_o),
      .bar_cfg_i     (bar_cfg_i),
      .head_o        (head),
      .head_valid_o  (head_valid),
      .head_pop_i    (head_pop),
      .pair_count_o  (pair_count),
      .pair_push_o   (pair_push),
      .arrive_known_o(arrive_known),
      .arrive_func_o (arrive_func),
      .np_arrive_o   (np_arrive),
      .np_arrive_vc_o(np_arrive_vc),
      .inv_arrive_o  (inv_arrive),
      .credit_take_o (credit_take_o)
  );

  // ---------------------------------------------------------------------------
  // Allocation and linking

  logic [RX_HDR_BANKS-1:0] hdr_free_empty;
  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_index;
  logic [RX_HDR_BANKS-1:0] hdr_free_pop;
  logic [RX_LINE_BANKS-1:0] line_free_empty;
  logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_index;
  logic [RX_LINE_BANKS-1:0] line_free_pop;
  logic [RX_LINE_BANKS-1:0] line_bank_read;
  logic enq0, enq1;
  logic [RX_QUEUE_W-1:0] enq0_queue, enq1_queue;
  logic [RX_SLOT_W-1:0] slot0, slot1;
  logic [1:0] hdr_write_valid;
  rx_hdr_write_t [1:0] hdr_write;
  logic [RX_HDR_BANKS-1:0] hdr_bank_written;
  logic [1:0] open_valid;
  logic [1:0][RX_SLOT_W-1:0] open_slot;
  logic [1:0] line_write;
  logic [1:0][RX_LINE_BANK_W-1:0] line_write_bank;
  logic [1:0] chain;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_from;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_to;

  logic cut_valid;
  logic cut_lane;
  logic [2:0] cut_lines;

  fdl_rx_alloc u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_down_i       (link_down_i),
      .head_i            (head),
      .head_valid_i      (head_valid),
      .head_pop_o        (head_pop),
      .pair_count_i      (pair_count),
      .pair_push_i       (pair_push),
      .hdr_free_empty_i  (hdr_free_empty),
      .hdr_free_index_i  (hdr_free_index),
      .hdr_free_pop_o    (hdr_free_pop),
      .line_free_empty_i (line_free_empty),
      .line_free_index_i (line_free_index),
      .line_bank_read_i  (line_bank_read),
      .line_free_pop_o   (line_free_pop),
      .enq0_o            (enq0),
      .enq0_queue_o      (enq0_queue),
      .slot0_o           (slot0),
      .enq1_o            (enq1),
      .enq1_queue_o      (enq1_queue),
      .slot1_o           (slot1),
      .hdr_write_valid_o (hdr_write_valid),
      .hdr_write_o       (hdr_write),
      .hdr_bank_written_o(hdr_bank_written),
      .open_valid_o      (open_valid),
      .open_slot_o       (open_slot),
      .cut_valid_o       (cut_valid),
      .cut_lane_o        (cut_lane),
      .cut_lines_o       (cut_lines),
      .line_write_o      (line_write),
      .line_write_bank_o (line_write_bank),
      .chain_o           (chain),
      .chain_from_o      (chain_from),
      .chain_to_o        (chain_to),
      .inv_valid_o       (inv_valid_o),
      .inv_o             (inv_o),
      .inv_ready_i       (inv_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Reset marks. Each record is numbered as it is written, so that a TLP queued
  // before a reset of its function is known as such when it reaches the head.

  rx_hdr_write_t [1:0] hdr_write_numbered;
  logic [1:0] write_known;
  logic [1:0][FUNC_W-1:0] write_func;
  logic [1:0][RX_SEQ_W-1:0] write_seq;
  logic [1:0] query_known;
  logic [1:0][FUNC_W-1:0] query_func;
  logic [1:0][RX_SEQ_W-1:0] query_seq;
  logic [1:0] item_stale;
  logic [1:0] item_valid;
  rx_item_t [1:0] item;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      write_known[lane] = hdr_write[lane].rec.func_known;
      write_func[lane]  = hdr_write[lane].rec.func;
    end
  end

  // The share units go into the record with its number
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      hdr_write_numbered[lane] = hdr_write[lane];
      hdr_write_numbered[lane].rec.seq = write_seq[lane];
      hdr_write_numbered[lane].rec.unit_count = share_units(hdr_write[lane].rec.hdr);
    end
  end

  // The unpacker drops a read that crosses a 256-byte boundary as malformed,
  // so no request takes more than two units
  for (genvar lane = 0; lane < 2; lane++) begin : gen_units_check
    `FDL_ASSERT(RecordOfTwoUnits,
                hdr_write_valid[lane] |-> hdr_write_numbered[lane].rec.unit_count <= 2'd2)
  end

  // Each engine asks for the beat next in line at its output and keeps the
  // mark of its head
  logic [1:0] next_stale;

  logic renumber;
  logic [FUNC_W-1:0] renumber_func;
  logic [RX_SEQ_W-1:0] renumber_seq;

  fdl_rx_stale #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_stale (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .func_in_reset_i(func_in_reset_i),
      .write_valid_i  (hdr_write_valid),
      .write_known_i  (write_known),
      .write_func_i   (write_func),
      .write_seq_o    (write_seq),
      .renumber_i     (renumber),
      .renumber_func_i(renumber_func),
      .renumber_seq_o (renumber_seq),
      .query_known_i  (query_known),
      .query_func_i   (query_func),
      .query_seq_i    (query_seq),
      .stale_o        (next_stale)
  );

`ifndef SYNTHESIS
  // Reference lookup of the heads themselves, for the checks only
  logic [1:0] head_stale;
  logic [1:0][RX_SEQ_W-1:0] check_write_seq;
  logic [RX_SEQ_W-1:0] check_renumber_seq;
  logic unused_check_seq;

  assign unused_check_seq = ^{check_write_seq, check_renumber_seq};

  fdl_rx_stale #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_stale_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .func_in_reset_i(func_in_reset_i),
      .write_valid_i  (hdr_write_valid),
      .write_known_i  (write_known),
      .write_func_i   (write_func),
      .write_seq_o    (check_write_seq),
      .renumber_i     (renumber),
      .renumber_func_i(renumber_func),
      .renumber_seq_o (check_renumber_seq),
      .query_known_i  ({item_valid[1] && item[1].rec.func_known,
                        item_valid[0] && item[0].rec.func_known}),
      .query_func_i   ({item[1].rec.func, item[0].rec.func}),
      .query_seq_i    ({item[1].rec.seq, item[0].rec.seq}),
      .stale_o        (head_stale)
  );

  for (genvar s = 0; s < 2; s++) begin : gen_stale_check
    `FDL_ASSERT(HeadStaleSame, item_valid[s] |-> item_stale[s] == head_stale[s])
  end
`endif

  // ---------------------------------------------------------------------------
  // Queues and the header store

  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] queue_head;
  logic [RX_NUM_QUEUES-1:0][QueueCountW-1:0] queue_count;
  logic [RX_NUM_QUEUES-1:0] dequeue;
  logic [RX_NUM_QUEUES-1:0] rec_valid;
  rx_rec_t [RX_NUM_QUEUES-1:0] rec_head;
  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] rec_slot;
  rx_marks_t [RX_NUM_QUEUES-1:0] rec_marks;
  logic [RX_NUM_QUEUES-1:0] rec_pop;
  logic back;
  logic back_vc;
  logic [RX_SLOT_W-1:0] back_slot;
  logic [RX_SLOT_W-1:0] held_read_slot;
  rx_marks_t held_read_marks;
  logic [RX_SEQ_W-1:0] held_read_seq;
  logic [1:0] free;
  logic [1:0][RX_SLOT_W-1:0] free_slot;

  fdl_rx_queues u_queues (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enq0_i       (enq0),
      .enq0_queue_i (enq0_queue),
      .slot0_i      (slot0),
      .enq1_i       (enq1),
      .enq1_queue_i (enq1_queue),
      .slot1_i      (slot1),
      .back_i       (back),
      .back_vc_i    (back_vc),
      .back_slot_i  (back_slot),
      .dequeue_i    (dequeue),
      .queue_head_o (queue_head),
      .queue_count_o(queue_count)
  );

  fdl_rx_hdr_store u_hdr_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hdr_free_empty_o  (hdr_free_empty),
      .hdr_free_index_o  (hdr_free_index),
      .hdr_free_pop_i    (hdr_free_pop),
      .hdr_write_valid_i (hdr_write_valid),
      .hdr_write_i       (hdr_write_numbered),
      .hdr_bank_written_i(hdr_bank_written),
      .open_valid_i      (open_valid),
      .open_slot_i       (open_slot),
      .cut_valid_i       (cut_valid),
      .cut_lane_i        (cut_lane),
      .cut_lines_i       (cut_lines),
      .queue_head_i      (queue_head),
      .queue_count_i     (queue_count),
      .dequeue_o         (dequeue),
      .rec_valid_o       (rec_valid),
      .rec_head_o        (rec_head),
      .rec_slot_o        (rec_slot),
      .rec_marks_o       (rec_marks),
      .rec_pop_i         (rec_pop),
      .held_slot_o       (held_read_slot),
      .held_marks_i      (held_read_marks),
      .held_seq_i        (held_read_seq),
      .np_free_i         (free[SideNonPosted]),
      .np_free_slot_i    (free_slot[SideNonPosted])
  );

  // ---------------------------------------------------------------------------
  // Dispatch engines and the line store

  logic [1:0] line_req;
  logic [1:0][RX_LINE_IDX_W-1:0] line_idx;
  logic [1:0] line_gnt;
  logic [1:0][RX_LINE_IDX_W-1:0] follow_idx;
  logic [1:0][RX_LINE_IDX_W-1:0] follow_next;
  logic [1:0][NUM_VCS-1:0][RX_LINE_IDX_W-1:0] first_idx;
  logic [1:0][NUM_VCS-1:0][RX_LINE_IDX_W-1:0] first_next;
  logic [RX_LINE_BANKS-1:0][LINE_W-1:0] line_rdata;
  logic [1:0] item_pop;
  logic [1:0] item_early_pop;
  logic [NUM_FUNCTIONS-1:0][8:0] fits;
  logic [8:0] total_fits;
  logic [8:0] flr_fits;
  logic [11:0] stall_fits;
  logic [11:0] listed_fits;
  func_vec_t [NUM_VCS-1:0] held_any;
  func_vec_t [NUM_VCS-1:0] held_one;
  func_vec_t [NUM_VCS-1:0] posted_stall;
  func_vec_t [NUM_VCS-1:0] posted_listed;
  logic pending_take;
  logic pending_hold;
  logic pending_arrived;
  logic [FUNC_W-1:0] pending_func;
  logic pending_vc;
  logic [1:0] pending_units;
  logic pick;
  logic reserve;
  logic [FUNC_W-1:0] reserve_func;
  logic [NUM_FUNCTIONS-1:0] reserve_funcs;
  logic [1:0] reserve_units;
  logic [NUM_FUNCTIONS-1:0] func_ready;
  logic lists_ready;
  logic [1:0] lists_ahead;
  logic [1:0] take;
  logic [1:0] claim;
  logic [1:0] take_back;
  logic [1:0][1:0] take_units;
  logic [1:0] take_flr;
  logic [1:0] take_stalled;
  logic [1:0] take_listed;
  logic [1:0] release_back;
  logic [1:0][1:0] release_units;
  logic [1:0] hold;
  logic [1:0] arrived;
  logic [1:0][FUNC_W-1:0] engine_func;
  logic [1:0] engine_vc;
  logic [1:0] block_pick;

  fdl_rx_line_store u_line_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .line_free_empty_o(line_free_empty),
      .line_free_index_o(line_free_index),
      .line_free_pop_i  (line_free_pop),
      .line_bank_read_o (line_bank_read),
      .write_i          (line_write),
      .write_bank_i     (line_write_bank),
      .write_data_i     ({head[1].beat.data, head[0].beat.data}),
      .chain_i          (chain),
      .chain_from_i     (chain_from),
      .chain_to_i       (chain_to),
      .line_req_i       (line_req),
      .line_idx_i       (line_idx),
      .line_gnt_o       (line_gnt),
      .line_rdata_o     (line_rdata),
      .follow_idx_i     (follow_idx),
      .follow_next_o    (follow_next),
      .first_idx_i      (first_idx),
      .first_next_o     (first_next)
  );

  for (genvar s = 0; s < 2; s++) begin : gen_engine
    fdl_rx_engine #(
        .NUM_FUNCTIONS(NUM_FUNCTIONS),
        .NON_POSTED   (s == SideNonPosted)
    ) u_engine (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rec_valid_i     ({rec_valid[2+s], rec_valid[s]}),
        .rec_i           ({rec_head[2+s], rec_head[s]}),
        .rec_slot_i      ({rec_slot[2+s], rec_slot[s]}),
        .rec_marks_i     ({rec_marks[2+s], rec_marks[s]}),
        .rec_pop_o       ({rec_pop[2+s], rec_pop[s]}),
        .func_in_reset_i (func_in_reset_i),
        .func_contained_i(func_contained_i),
        .fits_i           (fits),
        .total_fits_i     (total_fits),
        .flr_fits_i       (flr_fits),
        .stall_fits_i     (stall_fits),
        .listed_fits_i    (listed_fits),
        .held_any_i       (held_any),
        .held_one_i       (held_one),
        .posted_stall_i   (posted_stall),
        .posted_listed_i  (posted_listed),
        .pending_take_i   (pending_take),
        .pending_hold_i   (pending_hold),
        .pending_arrived_i(pending_arrived),
        .pending_func_i   (pending_func),
        .pending_vc_i     (pending_vc),
        .pending_units_i  (pending_units),
        .reserve_i        (reserve),
        .reserve_func_i   (reserve_func),
        .reserve_units_i  (reserve_units),
        .func_ready_i     (func_ready),
        .lists_ready_i    (lists_ready),
        .lists_ahead_i    (lists_ahead),
        .p_retired_i      (p_retired_o),
        .take_o           (take[s]),
        .claim_o          (claim[s]),
        .take_back_o      (take_back[s]),
        .take_units_o     (take_units[s]),
        .take_flr_o       (take_flr[s]),
        .take_stalled_o   (take_stalled[s]),
        .take_listed_o    (take_listed[s]),
        .release_o        (release_back[s]),
        .release_units_o  (release_units[s]),
        .hold_o           (hold[s]),
        .arrived_o        (arrived[s]),
        .share_func_o     (engine_func[s]),
        .share_vc_o       (engine_vc[s]),
        .block_pick_o     (block_pick[s]),
        .free_o           (free[s]),
        .free_slot_o      (free_slot[s]),
        .line_req_o      (line_req[s]),
        .line_idx_o      (line_idx[s]),
        .line_gnt_i      (line_gnt[s]),
        .follow_idx_o    (follow_idx[s]),
        .follow_next_i   (follow_next[s]),
        .first_idx_o     (first_idx[s]),
        .first_next_i    (first_next[s]),
        .line_rdata_i    (line_rdata),
        .out_valid_o     (item_valid[s]),
        .out_ready_i     (item_pop[s]),
        .out_early_pop_i (item_early_pop[s]),
        .out_item_o      (item[s]),
        .next_known_o    (query_known[s]),
        .next_func_o     (query_func[s]),
        .next_seq_o      (query_seq[s]),
        .next_stale_i    (next_stale[s]),
        .out_stale_o     (item_stale[s])
    );
  end

  // The posted engine never takes units or holds a slot
  logic unused_posted_engine;
  assign unused_posted_engine = ^{take[SidePosted], claim[SidePosted], take_back[SidePosted],
                                  take_units[SidePosted], take_flr[SidePosted],
                                  take_stalled[SidePosted], take_listed[SidePosted],
                                  release_back[SidePosted], release_units[SidePosted],
                                  hold[SidePosted],
                                  arrived[SidePosted], engine_func[SidePosted],
                                  engine_vc[SidePosted],
                                  block_pick[SidePosted], free[SidePosted], free_slot[SidePosted]};

  // ---------------------------------------------------------------------------
  // Consumers, credits and retirement

  logic append;
  logic append_down;
  logic append_reset;
  logic [RX_SLOT_W-1:0] append_slot;
  logic [FUNC_W-1:0] append_func;
  logic append_vc;
  logic [1:0] append_units;
  logic drop_back;
  logic [FUNC_W-1:0] drop_back_func;
  logic [1:0] drop_back_units;

  fdl_rx_dispatch #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .item_valid_i     (item_valid),
      .item_i           (item),
      .item_pop_o       (item_pop),
      .item_early_pop_o (item_early_pop),
      .item_stale_i     (item_stale),
      .np_arrive_i      (np_arrive),
      .np_arrive_vc_i   (np_arrive_vc),
      .inv_arrive_i     (inv_arrive),
      .arrive_known_i   (arrive_known),
      .arrive_func_i    (arrive_func),
      .queued_known_i   (hdr_write_valid & write_known),
      .queued_func_i    (write_func),
      .back_i           (back),
      .back_vc_i        (back_vc),
      .append_o         (append),
      .append_down_o    (append_down),
      .append_reset_o   (append_reset),
      .append_slot_o    (append_slot),
      .append_func_o    (append_func),
      .append_vc_o      (append_vc),
      .append_units_o   (append_units),
      .drop_back_o      (drop_back),
      .drop_back_func_o (drop_back_func),
      .drop_back_units_o(drop_back_units),
      .func_in_reset_i  (func_in_reset_i),
      .link_down_i      (link_down_i),
      .credit_free_o    (credit_free_o),
      .cfg_valid_o      (cfg_valid_o),
      .cfg_o            (cfg_o),
      .cfg_ready_i      (cfg_ready_i),
      .msg_valid_o      (msg_valid_o),
      .msg_o            (msg_o),
      .msg_ready_i      (msg_ready_i),
      .misc_valid_o     (misc_valid_o),
      .misc_desc_o      (misc_desc_o),
      .misc_line_o      (misc_line_o),
      .misc_ready_i     (misc_ready_i),
      .mgr_wr_valid_o   (mgr_wr_valid_o),
      .mgr_wr_o         (mgr_wr_o),
      .mgr_wr_ready_i   (mgr_wr_ready_i),
      .mgr_rd_valid_o   (mgr_rd_valid_o),
      .mgr_rd_o         (mgr_rd_o),
      .mgr_rd_ready_i   (mgr_rd_ready_i),
      .mgr_retire_i     (mgr_retire_i),
      .p_retired_o      (p_retired_o),
      .err_o            (err_o),
      .func_busy_o      (func_busy_o)
  );

  // ---------------------------------------------------------------------------
  // Completion shares and held requests

  logic [NUM_FUNCTIONS-1:0][5:0] list_share_fit;
  logic [3:0][1:0][1:0][2:0] list_total_room;
  logic [1:0] list_total_wait;
  logic [1:0][1:0] list_largest;

  fdl_rx_shares #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .CPL_RESERVE  (CPL_RESERVE)
  ) u_shares (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_i           (take[SideNonPosted]),
      .claim_i          (claim[SideNonPosted]),
      .take_back_i      (take_back[SideNonPosted]),
      .take_units_i     (take_units[SideNonPosted]),
      .take_flr_i       (take_flr[SideNonPosted]),
      .take_stalled_i   (take_stalled[SideNonPosted]),
      .take_listed_i    (take_listed[SideNonPosted]),
      .release_i        (release_back[SideNonPosted]),
      .release_units_i  (release_units[SideNonPosted]),
      .hold_i           (hold[SideNonPosted]),
      .arrived_i        (arrived[SideNonPosted]),
      .engine_func_i    (engine_func[SideNonPosted]),
      .engine_vc_i      (engine_vc[SideNonPosted]),
      .cpl_done_i       (cpl_share_done_i),
      .cpl_done_func_i  (cpl_share_done_func_i),
      .cpl_done_units_i (cpl_share_done_units_i),
      .rd_back_i        (rd_units_back_i),
      .rd_back_func_i   (rd_units_back_func_i),
      .rd_back_units_i  (rd_units_back_units_i),
      .drop_back_i      (drop_back),
      .drop_back_func_i (drop_back_func),
      .drop_back_units_i(drop_back_units),
      .pick_i           (pick),
      .reserve_i        (reserve),
      .reserve_func_i   (reserve_func),
      .reserve_funcs_i  (reserve_funcs),
      .reserve_units_i  (reserve_units),
      .posted_stall_i   (posted_stall_i),
      .posted_stall_o   (posted_stall),
      .posted_listed_i  (posted_listed_i),
      .posted_listed_o  (posted_listed),
      .fits_o           (fits),
      .total_fits_o     (total_fits),
      .flr_fits_o       (flr_fits),
      .stall_fits_o     (stall_fits),
      .listed_fits_o    (listed_fits),
      .held_any_o       (held_any),
      .held_one_o       (held_one),
      .pending_take_o   (pending_take),
      .pending_hold_o   (pending_hold),
      .pending_arrived_o(pending_arrived),
      .pending_func_o   (pending_func),
      .pending_vc_o     (pending_vc),
      .pending_units_o  (pending_units),
      .largest_i        (list_largest),
      .share_fit_o      (list_share_fit),
      .total_room_o     (list_total_room),
      .total_wait_o     (list_total_wait)
  );

  fdl_rx_held #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_held (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_down_i    (link_down_i),
      .func_in_reset_i(func_in_reset_i),
      .append_i       (append),
      .append_down_i  (append_down),
      .append_reset_i (append_reset),
      .append_slot_i  (append_slot),
      .append_func_i  (append_func),
      .append_vc_i    (append_vc),
      .append_units_i (append_units),
      .share_fit_i    (list_share_fit),
      .total_room_i   (list_total_room),
      .total_wait_i   (list_total_wait),
      .claim_i        (claim[SideNonPosted]),
      .claim_units_i  (take_units[SideNonPosted]),
      .claim_func_i   (engine_func[SideNonPosted]),
      .largest_o      (list_largest),
      .posted_stall_i (posted_stall),
      .posted_listed_i(posted_listed),
      .block_i        (block_pick[SideNonPosted]),
      .pick_o         (pick),
      .reserve_o      (reserve),
      .reserve_func_o (reserve_func),
      .reserve_funcs_o(reserve_funcs),
      .reserve_units_o(reserve_units),
      .func_ready_o   (func_ready),
      .lists_ready_o  (lists_ready),
      .lists_ahead_o  (lists_ahead),
      .renumber_o     (renumber),
      .renumber_func_o(renumber_func),
      .renumber_seq_i (renumber_seq),
      .back_o         (back),
      .back_vc_o      (back_vc),
      .back_slot_o    (back_slot),
      .read_slot_i    (held_read_slot),
      .read_marks_o   (held_read_marks),
      .read_seq_o     (held_read_seq),
      .free_i         (free[SideNonPosted]),
      .free_slot_i    (free_slot[SideNonPosted])
  );

endmodule
