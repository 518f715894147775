// Message port: whole TLPs between the top-level msg_tx/msg_rx ports and the block
//
// Outgoing TLPs pass a register stage, where a non-posted request must carry a free tag of
// the message range, and then go to misc port 2 of the transmit queues with their payload
// placed in one line. Completions to those tags are rebuilt into a buffer of one entry per
// tag, so they are taken at line rate without backpressure, and leave on msg_rx beside the
// received requests, which wait in a small queue. When the link goes down or the requester
// function is reset, every open request of the port is answered with a UR completion made
// here, and a late real completion for it is dropped.

`include "fdl_assert.svh"

module fdl_msg_port #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    // Top-level message port
    input  logic                           msg_tx_valid_i,
    output logic                           msg_tx_ready_o,
    input  logic [ fdl_pkg::TLP_HDR_W-1:0] msg_tx_hdr_i,
    input  logic [fdl_pkg::MSG_DATA_W-1:0] msg_tx_data_i,
    output logic                           msg_rx_valid_o,
    input  logic                           msg_rx_ready_i,
    output logic [ fdl_pkg::TLP_HDR_W-1:0] msg_rx_hdr_o,
    output logic [fdl_pkg::MSG_DATA_W-1:0] msg_rx_data_o,

    // Received requests from the receive buffer
    input  logic              msg_valid_i,
    input  fdl_pkg::rx_beat_t msg_i,
    output logic              msg_ready_o,

    // Completions to message tags from the unpacker
    input logic              msg_cpl_valid_i,
    input fdl_pkg::rx_beat_t msg_cpl_i,

    // Misc port 2 of the transmit queues
    output logic                                     misc_valid_o,
    output fdl_pkg::txq_desc_t                       misc_desc_o,
    output logic               [fdl_pkg::LINE_W-1:0] misc_line_o,
    input  logic                                     misc_ready_i,

    input logic               link_down_i,
    input fdl_pkg::func_vec_t func_in_reset_i,

    output fdl_pkg::err_event_t err_o,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;

  localparam int unsigned NumTags = NUM_MSG_TAGS;
  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam logic [TAG_W-TagIdxWidth-1:0] TagRange = MSG_TAG_BASE[TAG_W-1:TagIdxWidth];
  localparam int unsigned MsgDw = MSG_DATA_BYTES / 4;
  localparam int unsigned EntryWidth = TLP_HDR_W + MSG_DATA_W;
  localparam int unsigned RequestDepth = 2;

  typedef struct packed {
    logic [15:0]       req_id;
    logic [GEN_W-1:0]  gen;
    logic              vc;
    logic [FUNC_W-1:0] func;
    logic [FUNC_W-1:0] completer;
  } tag_info_t;

  // Leaves reset one cycle after rst_ni so that no port takes a transfer in reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag table
  // ---------------------------------------------------------------------------

  // A tag is outstanding from its request until its completion leaves on msg_rx. Ready
  // means a real completion sits in the buffer, failed that a UR must be made for it, and
  // picked that the completion is on its way out.
  logic [NumTags-1:0] outstanding_q;
  logic [NumTags-1:0] ready_q;
  logic [NumTags-1:0] failed_q;
  logic [NumTags-1:0] picked_q;
  tag_info_t tag_info_q[NumTags];

  logic [NumTags-1:0] allocate;
  logic [NumTags-1:0] fail_set;
  logic [NumTags-1:0] ready_set;
  logic [NumTags-1:0] pick_set;
  logic [NumTags-1:0] release_tag;
  tag_info_t allocate_info;

  always_comb begin
    for (int unsigned index = 0; index < NumTags; index++) begin
      fail_set[index] = outstanding_q[index] && !failed_q[index] && !ready_q[index] &&
          !ready_set[index] &&
          (link_down_i || func_in_reset_i[tag_info_q[index].func]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      ready_q <= '0;
      failed_q <= '0;
      picked_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~release_tag) | allocate;
      ready_q <= (ready_q & ~release_tag) | ready_set;
      failed_q <= (failed_q & ~release_tag) | fail_set;
      picked_q <= (picked_q & ~release_tag) | pick_set;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < NumTags; index++) begin
      if (allocate[index]) begin
        tag_info_q[index] <= allocate_info;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  logic tx_valid_q;
  tlp_hdr_t tx_hdr_q;
  logic [MSG_DATA_W-1:0] tx_data_q;
  logic misc_valid_q;
  txq_desc_t misc_desc_q;
  logic [LINE_W-1:0] misc_line_q;

  tlp_class_e tx_class;
  logic tx_has_data;
  logic [TagIdxWidth-1:0] tx_tag_index;
  logic tx_tag_in_range;
  logic tx_refuse;
  logic tx_advance;
  logic tx_send;
  logic tx_drop;
  logic misc_free;
  logic cpl_error;
  logic [FUNC_W-1:0] tx_func;
  logic [LINE_W-1:0] tx_line;

  assign tx_class = tlp_class(tx_hdr_q.tlp_type);
  assign tx_has_data = tlp_has_data(tx_hdr_q.tlp_type);
  assign tx_tag_index = tx_hdr_q.tag[TagIdxWidth-1:0];
  assign tx_tag_in_range = tx_hdr_q.tag[TAG_W-1:TagIdxWidth] == TagRange;

  // A request whose completion could not be taken, or a payload that does not fit one line
  // of a misc transfer, is accepted and dropped
  always_comb begin
    tx_refuse = 1'b0;
    if (tx_class == CLASS_NONE) begin
      tx_refuse = 1'b1;
    end
    if ((tx_class == CLASS_NP) && (!tx_tag_in_range || outstanding_q[tx_tag_index])) begin
      tx_refuse = 1'b1;
    end
    if ((tx_hdr_q.tlp_type == TLP_MRD) && (tx_hdr_q.len_dw > LEN_W'(MsgDw))) begin
      tx_refuse = 1'b1;
    end
    if (tx_has_data && ((tx_hdr_q.len_dw == '0) || (tx_hdr_q.len_dw > LEN_W'(MsgDw)) ||
                        (tlp_num_lines(
            tx_hdr_q
        ) > 3'd1))) begin
      tx_refuse = 1'b1;
    end
  end

  // Queue function: the requester for requests, the target for messages and invalidations,
  // the completer for completions
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    info_msg_t msg_info;
    info_cpl_t cpl_info;
    msg_info = info_msg_t'(tx_hdr_q.info);
    cpl_info = info_cpl_t'(tx_hdr_q.info);
    case (tx_hdr_q.tlp_type)
      TLP_MSG, TLP_MSGD: tx_func = msg_info.target;
      TLP_INV_REQ, TLP_INV_CPL: tx_func = tx_hdr_q.info[FUNC_W-1:0];
      TLP_CPL, TLP_CPLD: tx_func = cpl_info.completer;
      default: tx_func = req_function(tx_hdr_q.req_id);
    endcase
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign tx_line = LINE_W'(tx_data_q) << (32 * int'(tlp_start_dw(tx_hdr_q)));

  assign misc_free = !misc_valid_q || misc_ready_i;
  assign tx_send = tx_valid_q && !tx_refuse && misc_free;
  assign tx_drop = tx_valid_q && tx_refuse && !cpl_error;
  assign tx_advance = tx_send || tx_drop;
  assign msg_tx_ready_o = run_q && (!tx_valid_q || tx_advance);

  // Tag allocation
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    info_cfg_t cfg_info;
    cfg_info = info_cfg_t'(tx_hdr_q.info);
    allocate = '0;
    if (tx_send && (tx_class == CLASS_NP)) begin
      allocate[tx_tag_index] = 1'b1;
    end
    allocate_info.req_id = tx_hdr_q.req_id;
    allocate_info.gen = tx_hdr_q.gen;
    allocate_info.vc = tx_hdr_q.vc;
    allocate_info.func = req_function(tx_hdr_q.req_id);
    allocate_info.completer = (tx_hdr_q.tlp_type inside {TLP_CFGRD, TLP_CFGWR}) ?
        cfg_info.target : '0;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q   <= 1'b0;
      misc_valid_q <= 1'b0;
    end else begin
      if (msg_tx_valid_i && msg_tx_ready_o) begin
        tx_valid_q <= 1'b1;
      end else if (tx_advance) begin
        tx_valid_q <= 1'b0;
      end
      if (tx_send) begin
        misc_valid_q <= 1'b1;
      end else if (misc_ready_i) begin
        misc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_tx_valid_i && msg_tx_ready_o) begin
      tx_hdr_q  <= tlp_hdr_t'(msg_tx_hdr_i);
      tx_data_q <= msg_tx_data_i;
    end
    if (tx_send) begin
      misc_desc_q.xlat <= '0;
      misc_desc_q.func <= tx_func;
      misc_desc_q.hdr <= tx_hdr_q;
      misc_line_q <= tx_line;
    end
  end

  assign misc_valid_o = misc_valid_q;
  assign misc_desc_o  = misc_desc_q;
  assign misc_line_o  = misc_line_q;

  // ---------------------------------------------------------------------------
  // Completion receive
  // ---------------------------------------------------------------------------

  logic cpl_in_valid_q;
  rx_beat_t cpl_in_q;
  logic [TagIdxWidth-1:0] cpl_in_index;
  logic cpl_in_expected;

  // Assembly of the completion being received
  logic assembling_q;
  logic dropping_q;
  logic [TagIdxWidth-1:0] assemble_index_q;
  tlp_hdr_t assemble_hdr_q;
  logic [DW_IDX_W-1:0] assemble_start_q;
  logic assemble_second_q;
  logic [MSG_DATA_W-1:0] assemble_data_q;
  logic write_valid_q;

  logic [DW_IDX_W-1:0] beat_start;
  logic beat_second;
  logic [MSG_DATA_W-1:0] beat_rotated;
  logic [MsgDw-1:0] beat_keep;
  logic [MSG_DATA_W-1:0] beat_merged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_in_valid_q <= 1'b0;
    end else begin
      cpl_in_valid_q <= msg_cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_cpl_valid_i) begin
      cpl_in_q <= msg_cpl_i;
    end
  end

  // A completion is taken only for an open request whose requester and generation match.
  // A completion of the tag written in this cycle is a duplicate, because the ready bit of
  // the write shows only in the next cycle.
  assign cpl_in_index = cpl_in_q.hdr.tag[TagIdxWidth-1:0];
  assign cpl_in_expected = (cpl_in_q.hdr.tag[TAG_W-1:TagIdxWidth] == TagRange) &&
      outstanding_q[cpl_in_index] && !failed_q[cpl_in_index] && !ready_q[cpl_in_index] &&
      !(write_valid_q && (assemble_index_q == cpl_in_index)) &&
      (cpl_in_q.hdr.req_id == tag_info_q[cpl_in_index].req_id) &&
      (cpl_in_q.hdr.gen == tag_info_q[cpl_in_index].gen) &&
      (cpl_in_q.hdr.tlp_type inside {TLP_CPL, TLP_CPLD});
  assign cpl_error = cpl_in_valid_q && cpl_in_q.sop && !cpl_in_expected;

  // Payload DW k sits in line DW (start + k) mod 32, the first line holding those below 32
  always_comb begin
    beat_start  = cpl_in_q.sop ? tlp_start_dw(cpl_in_q.hdr) : assemble_start_q;
    beat_second = !cpl_in_q.sop;
    for (int unsigned dw = 0; dw < MsgDw; dw++) begin
      logic [DW_IDX_W-1:0] source_dw;
      source_dw = beat_start + DW_IDX_W'(dw);
      beat_rotated[32*dw+:32] = cpl_in_q.data[32*source_dw+:32];
      beat_keep[dw] = cpl_in_q.data_valid &&
          ((int'(beat_start) + int'(dw) < int'(LINE_DW)) != beat_second);
    end
    for (int unsigned dw = 0; dw < MsgDw; dw++) begin
      if (beat_keep[dw]) begin
        beat_merged[32*dw+:32] = beat_rotated[32*dw+:32];
      end else if (cpl_in_q.sop) begin
        beat_merged[32*dw+:32] = '0;
      end else begin
        beat_merged[32*dw+:32] = assemble_data_q[32*dw+:32];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembling_q  <= 1'b0;
      dropping_q    <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= 1'b0;
      if (cpl_in_valid_q) begin
        if (cpl_in_q.sop) begin
          // A start always begins a new completion, so one cut off by link down is dropped
          assembling_q <= cpl_in_expected && !cpl_in_q.eop;
          dropping_q <= !cpl_in_expected && !cpl_in_q.eop;
          write_valid_q <= cpl_in_expected && cpl_in_q.eop;
        end else if (assembling_q) begin
          if (cpl_in_q.eop) begin
            assembling_q  <= 1'b0;
            write_valid_q <= 1'b1;
          end
        end else if (dropping_q && cpl_in_q.eop) begin
          dropping_q <= 1'b0;
        end
      end
    end
  end

  // Only the first two lines can carry the first 16 DWs, further beats are ignored
  always_ff @(posedge clk_i) begin
    if (cpl_in_valid_q && cpl_in_q.sop) begin
      assemble_index_q  <= cpl_in_index;
      assemble_hdr_q    <= cpl_in_q.hdr;
      assemble_start_q  <= beat_start;
      assemble_second_q <= 1'b0;
      assemble_data_q   <= beat_merged;
    end else if (cpl_in_valid_q && assembling_q) begin
      assemble_second_q <= 1'b1;
      if (!assemble_second_q) begin
        assemble_data_q <= beat_merged;
      end
    end
  end

  // A tag that fails while its completion is still arriving can be released, and even taken
  // again, before the last beat. We note the failure, so that the late completion is dropped
  // and never marks a free or reused tag ready.
  logic assemble_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assemble_failed_q <= 1'b0;
    end else if (cpl_in_valid_q && cpl_in_q.sop) begin
      assemble_failed_q <= 1'b0;
    end else if ((assembling_q || write_valid_q) && failed_q[assemble_index_q]) begin
      assemble_failed_q <= 1'b1;
    end
  end

  // A completion is kept only if its request has not been failed meanwhile
  always_comb begin
    ready_set = '0;
    if (write_valid_q && !failed_q[assemble_index_q]) begin
      ready_set[assemble_index_q] = !assemble_failed_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion buffer, one entry per tag
  // ---------------------------------------------------------------------------

  logic buffer_read;
  logic [TagIdxWidth-1:0] buffer_read_index;
  logic [EntryWidth-1:0] buffer_rdata;

  fdl_ram_1r1w #(
      .WIDTH(EntryWidth),
      .DEPTH(NumTags)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (write_valid_q),
      .waddr_i(assemble_index_q),
      .wdata_i({assemble_hdr_q, assemble_data_q}),
      .re_i   (buffer_read),
      .raddr_i(buffer_read_index),
      .rdata_o(buffer_rdata)
  );

  // ---------------------------------------------------------------------------
  // Completion delivery
  // ---------------------------------------------------------------------------

  logic [NumTags-1:0] deliver_request;
  logic [NumTags-1:0] deliver_grant;
  logic [TagIdxWidth-1:0] deliver_index;
  logic deliver_valid;
  logic pick;
  logic read_pending_q;
  logic read_synth_q;
  logic [TagIdxWidth-1:0] read_index_q;
  logic slot_valid_q;
  logic [TagIdxWidth-1:0] slot_index_q;
  tlp_hdr_t slot_hdr_q;
  logic [MSG_DATA_W-1:0] slot_data_q;
  logic slot_take;
  tlp_hdr_t synth_hdr;

  assign deliver_request = (ready_q | failed_q) & ~picked_q;
  assign pick = deliver_valid && !read_pending_q && !slot_valid_q;

  fdl_rr_arb #(
      .N(NumTags)
  ) u_deliver_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (deliver_request),
      .advance_i  (pick),
      .gnt_o      (deliver_grant),
      .gnt_idx_o  (deliver_index),
      .gnt_valid_o(deliver_valid)
  );

  assign pick_set = pick ? deliver_grant : '0;
  assign buffer_read = pick && ready_q[deliver_index];
  assign buffer_read_index = deliver_index;

  // UR completion for a failed request
  always_comb begin
    info_cpl_t info;
    info = '0;
    info.status = CPL_UR;
    info.completer = tag_info_q[read_index_q].completer;
    synth_hdr = '0;
    synth_hdr.tlp_type = TLP_CPL;
    synth_hdr.vc = tag_info_q[read_index_q].vc;
    synth_hdr.gen = tag_info_q[read_index_q].gen;
    synth_hdr.req_id = tag_info_q[read_index_q].req_id;
    synth_hdr.tag = {TagRange, read_index_q};
    synth_hdr.info = 64'(info);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      slot_valid_q   <= 1'b0;
    end else begin
      read_pending_q <= pick;
      if (read_pending_q) begin
        slot_valid_q <= 1'b1;
      end else if (slot_take) begin
        slot_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      read_index_q <= deliver_index;
      read_synth_q <= !ready_q[deliver_index];
    end
    if (read_pending_q) begin
      slot_index_q <= read_index_q;
      if (read_synth_q) begin
        slot_hdr_q  <= synth_hdr;
        slot_data_q <= '0;
      end else begin
        slot_hdr_q  <= buffer_rdata[EntryWidth-1:MSG_DATA_W];
        slot_data_q <= buffer_rdata[MSG_DATA_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Received requests
  // ---------------------------------------------------------------------------

  logic request_in_valid;
  logic request_in_ready;
  logic request_valid;
  logic request_take;
  logic [EntryWidth-1:0] request_entry;
  logic [$clog2(RequestDepth+1)-1:0] request_count;

  // Beats after the first carry no payload a message can hold and are taken and dropped
  assign request_in_valid = msg_valid_i && run_q && msg_i.sop;
  assign msg_ready_o = run_q && request_in_ready;

  fdl_fifo #(
      .WIDTH(EntryWidth),
      .DEPTH(RequestDepth)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (request_in_valid),
      .in_ready_o (request_in_ready),
      .in_data_i  ({msg_i.hdr, msg_i.data[MSG_DATA_W-1:0]}),
      .out_valid_o(request_valid),
      .out_ready_i(request_take),
      .out_data_o (request_entry),
      .count_o    (request_count)
  );

  // ---------------------------------------------------------------------------
  // msg_rx output, completions and requests in turn
  // ---------------------------------------------------------------------------

  logic out_valid_q;
  logic [TLP_HDR_W-1:0] out_hdr_q;
  logic [MSG_DATA_W-1:0] out_data_q;
  logic out_free;
  logic prefer_request_q;

  assign out_free = !out_valid_q || msg_rx_ready_i;
  assign slot_take = out_free && slot_valid_q && (!request_valid || !prefer_request_q);
  assign request_take = out_free && request_valid && !slot_take;

  always_comb begin
    release_tag = '0;
    if (slot_take) begin
      release_tag[slot_index_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      prefer_request_q <= 1'b0;
    end else begin
      if (slot_take || request_take) begin
        out_valid_q <= 1'b1;
        prefer_request_q <= slot_take;
      end else if (msg_rx_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_take) begin
      out_hdr_q  <= slot_hdr_q;
      out_data_q <= slot_data_q;
    end else if (request_take) begin
      out_hdr_q  <= request_entry[EntryWidth-1:MSG_DATA_W];
      out_data_q <= request_entry[MSG_DATA_W-1:0];
    end
  end

  assign msg_rx_valid_o = out_valid_q;
  assign msg_rx_hdr_o   = out_hdr_q;
  assign msg_rx_data_o  = out_data_q;

  // ---------------------------------------------------------------------------
  // Errors and busy
  // ---------------------------------------------------------------------------

  logic err_valid_q;
  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= cpl_error || tx_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_error) begin
      err_q.valid <= 1'b1;
      err_q.func_known <= 1'b1;
      err_q.func <= req_function(cpl_in_q.hdr.req_id);
      err_q.code <= ERR_UNEXPECTED_CPL;
      err_q.hdr <= cpl_in_q.hdr;
    end else if (tx_drop) begin
      err_q.valid <= 1'b1;
      err_q.func_known <= 1'b1;
      err_q.func <= req_function(tx_hdr_q.req_id);
      err_q.code <= ERR_UNSUPPORTED;
      err_q.hdr <= tx_hdr_q;
    end
  end

  always_comb begin
    err_o = err_q;
    err_o.valid = err_valid_q;
  end

  // A failed request only waits for msg_rx and holds nothing of its function on the link
  func_vec_t busy_d, busy_q;
  func_vec_t function_mask;

  always_comb begin
    function_mask = '0;
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      function_mask[func] = 1'b1;
    end
  end

  always_comb begin
    busy_d = '0;
    for (int unsigned index = 0; index < NumTags; index++) begin
      if (outstanding_q[index] && !failed_q[index]) begin
        busy_d[tag_info_q[index].func] = 1'b1;
      end
    end
    if (tx_valid_q) begin
      busy_d[tx_func] = 1'b1;
    end
    if (misc_valid_q) begin
      busy_d[misc_desc_q.func] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d & function_mask;
    end
  end

  assign func_busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `FDL_ASSERT(MiscHeld, misc_valid_q && !misc_ready_i |=> misc_valid_q && $stable(misc_desc_q))
  `FDL_ASSERT(RxHeld, out_valid_q && !msg_rx_ready_i |=> out_valid_q && $stable
                      ({out_hdr_q, out_data_q}))
  `FDL_ASSERT(NoReadyInReset, !run_q |-> !msg_tx_ready_o && !msg_ready_o)
  `FDL_ASSERT(AllocateFreeTag, (allocate & outstanding_q) == '0)
  `FDL_ASSERT(StatesWithinOutstanding, ((ready_q | failed_q | picked_q) & ~outstanding_q) == '0)
  `FDL_ASSERT(ReadyOrFailed, (ready_q & failed_q) == '0)
  `FDL_ASSERT(PickedDelivers, (picked_q & ~(ready_q | failed_q)) == '0)
  `FDL_ASSERT(OneCompletionPerTag, (ready_set & ready_q) == '0)
  `FDL_ASSERT(ReadyOnlyWhenOutstanding, (ready_set & ~outstanding_q) == '0)
  `FDL_ASSERT(CompletionTagInRange,
              msg_cpl_valid_i && msg_cpl_i.sop |-> msg_cpl_i.hdr.tag >= MSG_TAG_BASE)
  `FDL_ASSERT_KNOWN(ControlKnown, {outstanding_q, ready_q, failed_q, picked_q, out_valid_q})
  `FDL_COVER(FailedDelivered,
             slot_take && (slot_hdr_q.tlp_type == TLP_CPL) && failed_q[slot_index_q])
  `FDL_COVER(TwoLineCompletion, write_valid_q && assemble_second_q)

  // Fields the port does not read
  logic unused_inputs;
  assign unused_inputs = ^{msg_i.data[LINE_W-1:MSG_DATA_W], msg_i.data_valid, msg_i.eop,
                           request_count};

endmodule
