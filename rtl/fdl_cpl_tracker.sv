// Completion tracker: DMA read tags, completion buffer and R ordering
//
// Every 256-byte read chunk holds a tag from issue until its last R beat is
// taken, and the tags of one ARID form a linked list in allocation order. Only
// the head of a list may return its beats, so R leaves in AXI ID order whatever
// order the completions arrive in. Completion data waits in a two-line slot per
// tag until the inbound posted writes ahead of it have retired, and a sweep
// that visits one tag a cycle handles completion timeout, function reset and
// link down. Completions without data may also arrive on a second port, so
// two can end in one cycle.

`include "fdl_assert.svh"

module fdl_cpl_tracker #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag allocation
    output logic                                           tag_valid_o,
    output logic                      [fdl_pkg::TAG_W-1:0] tag_o,
    output logic                      [fdl_pkg::GEN_W-1:0] tag_gen_o,
    input  logic                                           tag_alloc_i,
    input  fdl_dma_pkg::dma_tag_req_t                      tag_req_i,

    // Completions
    input logic                                                                cpl_valid_i,
    input fdl_pkg::rx_cpl_beat_t                                               cpl_i,
    input logic                                                                cpl_bare_valid_i,
    input fdl_pkg::tlp_hdr_t                                                   cpl_bare_i,
    input logic                  [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_i,

    // Requests purged before they left
    input logic                      np_purge_valid_i,
    input logic [fdl_pkg::TAG_W-1:0] np_purge_tag_i,

    input fdl_pkg::cto_code_t [NUM_FUNCTIONS-1:0] cto_code_i,
    input fdl_pkg::func_vec_t                     func_in_reset_i,
    input logic                                   link_down_i,

    output logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_rid_o,
    output logic [fdl_pkg::AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [                    1:0] s_axi_rresp_o,
    output logic                           s_axi_rlast_o,
    output logic                           s_axi_rvalid_o,
    input  logic                           s_axi_rready_i,

    output fdl_pkg::err_event_t err_o,
    output fdl_pkg::err_event_t err_bare_o,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned TagIdxW = $clog2(NUM_TAGS);
  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned WorkDepth = 8;
  localparam int unsigned WorkCountW = $clog2(WorkDepth + 1);

  typedef struct packed {
    logic [FUNC_W-1:0]     func;
    logic [READ_LEN_W-1:0] len_dw;
  } cpl_info_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   arid;
    logic [BEAT_CNT_W-1:0] beats_m1;
    logic                  last;
  } route_info_t;

  function automatic logic [NUM_TAGS-1:0] tag_bit(logic [TagIdxW-1:0] tag);
    return NUM_TAGS'(1) << tag;
  endfunction

  // Lowest set bit as {found, index}, by a tree of pairwise choices
  function automatic logic [TagIdxW:0] first_set(logic [NUM_TAGS-1:0] bits);
    logic [NUM_TAGS-1:0] found;
    logic [NUM_TAGS-1:0][TagIdxW-1:0] index;
    found = bits;
    index = '0;
    for (int unsigned level = 0; level < TagIdxW; level++) begin
      for (int unsigned node = 0; node < (NUM_TAGS >> (level + 1)); node++) begin
        if (found[2*node]) begin
          index[node] = index[2*node];
        end else begin
          index[node] = index[2*node+1];
          index[node][level] = 1'b1;
        end
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  if ((1 << TagIdxW) != NUM_TAGS) begin : gen_tags_check
    $error("fdl_cpl_tracker: NUM_TAGS must be a power of two");
  end

  // Per-tag state
  logic [NUM_TAGS-1:0] held_q, outstanding_q, listed_q, ready_q, failed_q;
  logic [NUM_TAGS-1:0] head_q, picked_q, ticket_wait_q;
  logic [GEN_W-1:0] gen_q[NUM_TAGS];

  // Per-ARID list tails. open_q[id] is set while the tail has not been picked.
  logic [TagIdxW-1:0] tail_q[NumIds];
  logic [NumIds-1:0] open_q;

  //--------------------------------------------------------------------------
  // Tag allocation

  logic [NUM_TAGS-1:0] alloc_mask;
  logic [NUM_TAGS-1:0] free_req;
  logic alloc_take;
  logic candidate_valid_q, candidate_valid_d;
  logic [TagIdxW-1:0] candidate_q, candidate_d;
  logic [NUM_TAGS-1:0] candidate_mask_q, candidate_mask_d;

  logic alloc1_valid_q;
  logic [TagIdxW-1:0] alloc1_tag_q;
  logic [AXI_ID_W-1:0] alloc1_arid_q;
  logic [FUNC_W-1:0] alloc1_func_q;
  logic [READ_LEN_W-1:0] alloc1_len_q;
  logic [BEAT_CNT_W-1:0] alloc1_beats_m1_q;
  logic alloc1_last_q;

  assign alloc_take = tag_alloc_i && candidate_valid_q;
  assign alloc_mask = alloc_take ? candidate_mask_q : '0;

  // The offered tag is left out of the next search whether or not it is taken,
  // which keeps the allocation handshake off the search path. The pointer
  // moves every cycle, so reuse walks through every free tag and a tag's
  // generation wraps as rarely as possible.
  assign free_req   = ~held_q & ~(candidate_valid_q ? candidate_mask_q : '0);

  fdl_rr_arb #(
      .N(NUM_TAGS)
  ) u_free_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (free_req),
      .advance_i  (1'b1),
      .gnt_o      (candidate_mask_d),
      .gnt_idx_o  (candidate_d),
      .gnt_valid_o(candidate_valid_d)
  );

  assign tag_valid_o = candidate_valid_q;
  assign tag_o = TAG_W'(candidate_q);
  assign tag_gen_o = gen_q[candidate_q] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
      candidate_q       <= '0;
      candidate_mask_q  <= '0;
      alloc1_valid_q    <= 1'b0;
      alloc1_tag_q      <= '0;
      alloc1_arid_q     <= '0;
      alloc1_func_q     <= '0;
      alloc1_len_q      <= '0;
      alloc1_beats_m1_q <= '0;
      alloc1_last_q     <= 1'b0;
    end else begin
      candidate_valid_q <= candidate_valid_d;
      candidate_q       <= candidate_d;
      candidate_mask_q  <= candidate_mask_d;
      alloc1_valid_q    <= alloc_take;
      if (alloc_take) begin
        alloc1_tag_q      <= candidate_q;
        alloc1_arid_q     <= tag_req_i.arid;
        alloc1_func_q     <= tag_req_i.func;
        alloc1_len_q      <= tag_req_i.len_dw;
        alloc1_beats_m1_q <= tag_req_i.beats_m1;
        alloc1_last_q     <= tag_req_i.last;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Tag information, written a cycle after allocation

  cpl_info_t cpl_info;
  route_info_t route_info;
  logic [TagIdxW-1:0] next_rdata;

  logic cpl_info_read;
  logic [TagIdxW-1:0] cpl0_tag;
  logic s1_valid_q;
  logic [TagIdxW-1:0] s1_tag_q;
  logic pick_valid;
  logic [TagIdxW-1:0] pick_tag;
  logic s1_failed;

  logic next_write;
  logic [TagIdxW-1:0] next_waddr;
  route_info_t route_wdata;

  assign route_wdata = '{arid: alloc1_arid_q, beats_m1: alloc1_beats_m1_q, last: alloc1_last_q};

  fdl_ram_1r1w #(
      .WIDTH($bits(cpl_info_t)),
      .DEPTH(NUM_TAGS)
  ) u_cpl_info (
      .clk_i  (clk_i),
      .we_i   (alloc1_valid_q),
      .waddr_i(alloc1_tag_q),
      .wdata_i(cpl_info_t'{func: alloc1_func_q, len_dw: alloc1_len_q}),
      .re_i   (cpl_info_read),
      .raddr_i(cpl0_tag),
      .rdata_o(cpl_info)
  );

  fdl_ram_1r1w #(
      .WIDTH($bits(route_info_t)),
      .DEPTH(NUM_TAGS)
  ) u_route_info (
      .clk_i(clk_i),
      .we_i(alloc1_valid_q),
      .waddr_i(alloc1_tag_q),
      .wdata_i(route_wdata),
      .re_i(pick_valid),
      .raddr_i(pick_tag),
      .rdata_o(route_info)
  );

  fdl_ram_1r1w #(
      .WIDTH(TagIdxW),
      .DEPTH(NUM_TAGS)
  ) u_next (
      .clk_i  (clk_i),
      .we_i   (next_write),
      .waddr_i(next_waddr),
      .wdata_i(alloc1_tag_q),
      .re_i   (pick_valid),
      .raddr_i(pick_tag),
      .rdata_o(next_rdata)
  );

  //--------------------------------------------------------------------------
  // Completion intake
  //
  // Stage 0 registers the beat and looks up the tag. Stage 1 checks function,
  // length and status against the request, writes data lines and, on the last
  // beat, releases the tag or queues it behind its posted ticket.

  logic cpl0_valid_q;
  rx_cpl_beat_t cpl0_q;
  logic cpl0_in_range;
  logic cpl1_valid_q;
  rx_cpl_beat_t cpl1_q;
  logic cpl1_in_range_q;
  logic cpl1_live_q;
  logic cpl1_gen_ok_q;
  logic [TagIdxW-1:0] cpl1_tag_q;
  logic cpl1_slot_q;

  // Decision of the completion in progress, kept for its later beats
  logic cur_active_q;
  logic cur_write_q;
  logic [TagIdxW-1:0] cur_tag_q;
  logic cur_vc_q;
  logic [TICKET_W-1:0] cur_ticket_q;
  logic cpl1_vc;
  logic [TICKET_W-1:0] cpl1_ticket;

  tlp_hdr_t cpl1_hdr;
  cpl_status_e cpl1_status;
  logic cpl1_sop, cpl1_eop;
  logic cpl1_match, cpl1_bad_status, cpl1_poisoned, cpl1_shape_ok;
  logic cpl1_accept, cpl1_good, cpl1_write;
  logic [TagIdxW-1:0] cpl1_tag;
  logic cpl1_end;
  logic cpl1_end_good;
  logic cpl1_end_bad;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_retired_q;
  logic [TICKET_W-1:0] cpl1_ticket_gap;
  logic cpl1_ticket_ok;
  logic cpl1_waiting;
  logic cpl1_err_valid;
  err_code_e cpl1_err_code;

  // Second intake
  logic bare0_valid_q;
  tlp_hdr_t bare0_q;
  logic [TagIdxW-1:0] bare0_tag;
  logic bare1_valid_q;
  tlp_hdr_t bare1_hdr_q;
  logic bare1_in_range_q;
  logic bare1_live_q;
  logic bare1_gen_ok_q;
  logic [TagIdxW-1:0] bare1_tag_q;
  logic [FUNC_W-1:0] bare1_func;
  logic bare1_claimed;
  logic bare1_match;
  logic bare1_bad_status;
  logic bare1_end;

  assign cpl0_tag = TagIdxW'(cpl0_q.beat.hdr.tag);
  assign cpl0_in_range = cpl0_q.beat.hdr.tag < TAG_W'(NUM_TAGS);
  assign cpl_info_read = cpl0_valid_q && cpl0_q.beat.sop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl0_valid_q    <= 1'b0;
      cpl0_q          <= '0;
      cpl1_valid_q    <= 1'b0;
      cpl1_q          <= '0;
      cpl1_in_range_q <= 1'b0;
      cpl1_live_q     <= 1'b0;
      cpl1_gen_ok_q   <= 1'b0;
      cpl1_tag_q      <= '0;
      cpl1_slot_q     <= 1'b0;
      p_retired_q     <= '0;
    end else begin
      cpl0_valid_q <= cpl_valid_i;
      if (cpl_valid_i) begin
        cpl0_q <= cpl_i;
      end
      cpl1_valid_q <= cpl0_valid_q;
      if (cpl0_valid_q) begin
        cpl1_q <= cpl0_q;
        cpl1_in_range_q <= cpl0_in_range;
        cpl1_live_q     <= held_q[cpl0_tag] && outstanding_q[cpl0_tag] &&
            !(cpl1_end && cpl1_tag == cpl0_tag) && !(bare1_end && bare1_tag_q == cpl0_tag);
        cpl1_gen_ok_q <= gen_q[cpl0_tag] == cpl0_q.beat.hdr.gen;
        cpl1_tag_q <= cpl0_tag;
        cpl1_slot_q <= cpl0_q.beat.sop ? 1'b0 : !cpl1_slot_q;
      end
      p_retired_q <= p_retired_i;
    end
  end

  assign cpl1_hdr = cpl1_q.beat.hdr;
  assign cpl1_status = cpl_status_e'(cpl1_hdr.info[$bits(cpl_status_e)-1:0]);
  assign cpl1_sop = cpl1_valid_q && cpl1_q.beat.sop;
  assign cpl1_eop = cpl1_valid_q && cpl1_q.beat.eop;

  assign cpl1_match = cpl1_in_range_q && cpl1_live_q && cpl1_gen_ok_q && req_function(
      cpl1_hdr.req_id
  ) == cpl_info.func;
  assign cpl1_bad_status = cpl1_status != CPL_SC;
  assign cpl1_poisoned = cpl1_hdr.ep && !cpl1_bad_status;
  assign cpl1_shape_ok = cpl1_bad_status ||
      (cpl1_hdr.tlp_type == TLP_CPLD && cpl1_hdr.len_dw == LEN_W'(cpl_info.len_dw));
  assign cpl1_accept = cpl1_match && cpl1_shape_ok;
  assign cpl1_good = cpl1_accept && !cpl1_bad_status && !cpl1_poisoned;

  // Only the first beat carries the header and ticket
  assign cpl1_tag = cpl1_sop ? cpl1_tag_q : cur_tag_q;
  assign cpl1_vc = cpl1_sop ? cpl1_hdr.vc : cur_vc_q;
  assign cpl1_ticket = cpl1_sop ? cpl1_q.p_ticket : cur_ticket_q;
  assign cpl1_write = cpl1_valid_q && cpl1_q.beat.data_valid &&
      (cpl1_sop ? cpl1_good : cur_write_q);

  // A completion that matched its tag but not its length ends the read with
  // SLVERR. One that matched nothing is dropped.
  always_comb begin
    cpl1_err_valid = 1'b0;
    cpl1_err_code  = ERR_NONE;
    if (cpl1_sop) begin
      if (!cpl1_match || !cpl1_shape_ok) begin
        cpl1_err_valid = 1'b1;
        cpl1_err_code  = ERR_UNEXPECTED_CPL;
      end else if (cpl1_bad_status) begin
        cpl1_err_valid = 1'b1;
        cpl1_err_code  = ERR_CPL_STATUS;
      end else if (cpl1_poisoned) begin
        cpl1_err_valid = 1'b1;
        cpl1_err_code  = ERR_POISONED;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_write_q  <= 1'b0;
      cur_tag_q    <= '0;
      cur_vc_q     <= 1'b0;
      cur_ticket_q <= '0;
    end else if (cpl1_valid_q) begin
      if (cpl1_sop) begin
        cur_active_q <= !cpl1_eop && cpl1_match;
        cur_write_q  <= cpl1_good;
        cur_tag_q    <= cpl1_tag_q;
        cur_vc_q     <= cpl1_hdr.vc;
        cur_ticket_q <= cpl1_q.p_ticket;
      end else if (cpl1_eop) begin
        cur_active_q <= 1'b0;
        cur_write_q  <= 1'b0;
      end
    end
  end

  // End of an accepted completion
  assign cpl1_end = cpl1_eop && (cpl1_sop ? cpl1_match : cur_active_q);
  assign cpl1_end_good = cpl1_end && (cpl1_sop ? cpl1_good : cur_write_q);
  assign cpl1_end_bad = cpl1_end && !cpl1_end_good;

  assign cpl1_ticket_gap = p_retired_q[cpl1_vc] - cpl1_ticket;
  assign cpl1_ticket_ok = !cpl1_ticket_gap[TICKET_W-1];
  assign cpl1_waiting = cpl1_end_good && listed_q[cpl1_tag] && !ready_q[cpl1_tag] &&
      !cpl1_ticket_ok;

  //--------------------------------------------------------------------------
  // Second intake, for completions without data
  //
  // Such a completion always ends its read with SLVERR when it matches, so it
  // needs only the function of its tag and writes no data. When both ports
  // carry the same tag, the first port's completion is the earlier one on the
  // link, so a match there, or an open completion of that tag, claims it.

  assign bare0_tag = TagIdxW'(bare0_q.tag);

  fdl_ram_1r1w #(
      .WIDTH(FUNC_W),
      .DEPTH(NUM_TAGS)
  ) u_bare_func (
      .clk_i  (clk_i),
      .we_i   (alloc1_valid_q),
      .waddr_i(alloc1_tag_q),
      .wdata_i(alloc1_func_q),
      .re_i   (bare0_valid_q),
      .raddr_i(bare0_tag),
      .rdata_o(bare1_func)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bare0_valid_q    <= 1'b0;
      bare0_q          <= '0;
      bare1_valid_q    <= 1'b0;
      bare1_hdr_q      <= '0;
      bare1_in_range_q <= 1'b0;
      bare1_live_q     <= 1'b0;
      bare1_gen_ok_q   <= 1'b0;
      bare1_tag_q      <= '0;
    end else begin
      bare0_valid_q <= cpl_bare_valid_i;
      if (cpl_bare_valid_i) begin
        bare0_q <= cpl_bare_i;
      end
      bare1_valid_q <= bare0_valid_q;
      if (bare0_valid_q) begin
        bare1_hdr_q      <= bare0_q;
        bare1_in_range_q <= bare0_q.tag < TAG_W'(NUM_TAGS);
        bare1_live_q     <= held_q[bare0_tag] && outstanding_q[bare0_tag] &&
            !(cpl1_end && cpl1_tag == bare0_tag) && !(bare1_end && bare1_tag_q == bare0_tag);
        bare1_gen_ok_q   <= gen_q[bare0_tag] == bare0_q.gen;
        bare1_tag_q      <= bare0_tag;
      end
    end
  end

  assign bare1_claimed = (cpl1_sop && cpl1_match && cpl1_tag_q == bare1_tag_q) ||
      (cur_active_q && cur_tag_q == bare1_tag_q);
  assign bare1_match = bare1_valid_q && bare1_in_range_q && bare1_live_q && bare1_gen_ok_q &&
      !bare1_claimed && req_function(bare1_hdr_q.req_id) == bare1_func;
  assign bare1_bad_status =
      cpl_status_e'(bare1_hdr_q.info[$bits(cpl_status_e)-1:0]) != CPL_SC;
  assign bare1_end = bare1_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_bare_o <= '0;
    end else begin
      err_bare_o            <= '0;
      err_bare_o.valid      <= bare1_valid_q;
      err_bare_o.func_known <= int'(req_function(bare1_hdr_q.req_id)) < NUM_FUNCTIONS;
      err_bare_o.func       <= req_function(bare1_hdr_q.req_id);
      err_bare_o.code       <= (bare1_match && bare1_bad_status) ? ERR_CPL_STATUS :
          ERR_UNEXPECTED_CPL;
      err_bare_o.hdr        <= bare1_hdr_q;
    end
  end

  //--------------------------------------------------------------------------
  // Completion buffer and R reader

  logic buf_rd_valid, buf_rd_ready, buf_rd_slot;
  logic [TagIdxW-1:0] buf_rd_tag;
  logic [ LINE_W-1:0] buf_rd_data;

  fdl_cpl_buffer #(
      .NUM_TAGS(NUM_TAGS)
  ) u_buffer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_claim_i(cpl1_valid_q && cpl1_q.beat.data_valid),
      .wr_valid_i(cpl1_write),
      .wr_tag_i  (cpl1_tag),
      .wr_slot_i (cpl1_slot_q),
      .wr_data_i (cpl1_q.beat.data),
      .rd_valid_i(buf_rd_valid),
      .rd_ready_o(buf_rd_ready),
      .rd_tag_i  (buf_rd_tag),
      .rd_slot_i (buf_rd_slot),
      .rd_data_o (buf_rd_data)
  );

  logic [WorkCountW-1:0] work_count;
  logic done_valid;
  logic [TagIdxW-1:0] done_tag;

  fdl_cpl_reader #(
      .NUM_TAGS  (NUM_TAGS),
      .WORK_DEPTH(WorkDepth)
  ) u_reader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .work_valid_i   (s1_valid_q),
      .work_tag_i     (s1_tag_q),
      .work_id_i      (route_info.arid),
      .work_beats_m1_i(route_info.beats_m1),
      .work_last_i    (route_info.last),
      .work_err_i     (s1_failed),
      .work_count_o   (work_count),
      .rd_valid_o     (buf_rd_valid),
      .rd_ready_i     (buf_rd_ready),
      .rd_tag_o       (buf_rd_tag),
      .rd_slot_o      (buf_rd_slot),
      .rd_data_i      (buf_rd_data),
      .done_valid_o   (done_valid),
      .done_tag_o     (done_tag),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i)
  );

  //--------------------------------------------------------------------------
  // Posted ticket queues, one per VC

  logic [ NUM_VCS-1:0] ticket_pop;
  logic [ TagIdxW-1:0] ticket_pop_tag  [NUM_VCS];
  logic [NUM_TAGS-1:0] ticket_pop_mask;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_ticket
    fdl_cpl_ticket_queue #(
        .NUM_TAGS(NUM_TAGS)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (cpl1_waiting && cpl1_vc == 1'(vc)),
        .push_tag_i   (cpl1_tag),
        .push_ticket_i(cpl1_ticket),
        .p_retired_i  (p_retired_q[vc]),
        .pop_o        (ticket_pop[vc]),
        .pop_tag_o    (ticket_pop_tag[vc])
    );
  end

  always_comb begin
    ticket_pop_mask = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (ticket_pop[vc]) begin
        ticket_pop_mask |= tag_bit(ticket_pop_tag[vc]);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Pick and list handoff
  //
  // The picked tag's route and successor are read in the pick cycle, and the
  // tag leaves its list in the next, where its successor becomes the head. An
  // append that writes the successor pointer in the pick cycle is caught by the
  // bypass. One in the following cycle still finds the picked tag at the tail
  // and makes the new tag head itself.

  logic [NUM_TAGS-1:0] pick_mask;
  // Pick requests are registered from the next state of the tag vectors
  logic [NUM_TAGS-1:0] pick_req_q;
  logic pick_room_d;
  logic pick_room_q;
  logic s1_bypass_valid;
  logic next_write_q;
  logic [TagIdxW-1:0] next_waddr_q;
  logic [TagIdxW-1:0] s1_bypass_tag_q;
  logic [TagIdxW-1:0] s1_next;
  logic s1_is_tail;
  logic [AXI_ID_W-1:0] s1_id;
  logic [NUM_TAGS-1:0] head_set_mask;
  logic append_open;
  logic [AXI_ID_W-1:0] append_id;

  // Room for the work queue is registered and counts every pick still on its
  // way in, so it is never optimistic. A read taken off the queue frees room a
  // cycle later than it could, which the eight entries absorb.
  assign pick_room_d = (work_count + WorkCountW'(s1_valid_q) + WorkCountW'(pick_valid)) <
      WorkCountW'(WorkDepth);

  logic [TagIdxW-1:0] last_pick_q;
  logic last_pick_new_q;
  logic [NUM_TAGS-1:0] above_last_q;
  logic upper_found;
  logic [TagIdxW-1:0] upper_tag;
  logic [TagIdxW-1:0] lowest_tag;
  logic pick_any;

  // Round robin over the ready heads, by two priority trees: one over the
  // requests above the last pick and one over all. A one-hot arbiter's index
  // encoder was too slow at 512 inputs, and so is decoding the last pick into
  // a mask in the cycle that uses it. The mask is therefore decoded a cycle
  // late and trails the pick by one. A picked tag drops its request at once,
  // so it is never picked twice, and the pointer still sweeps every tag.
  assign {upper_found, upper_tag} = first_set(pick_req_q & above_last_q);
  assign {pick_any, lowest_tag} = first_set(pick_req_q);
  assign pick_tag = upper_found ? upper_tag : lowest_tag;

  // The room gates the pick, not the requests, to keep it off the tree
  assign pick_valid = pick_any && pick_room_q;
  assign pick_mask = pick_valid ? tag_bit(pick_tag) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q     <= '0;
      last_pick_new_q <= 1'b0;
      above_last_q    <= '1;
    end else begin
      last_pick_new_q <= pick_valid;
      if (pick_valid) begin
        last_pick_q <= pick_tag;
      end
      if (last_pick_new_q) begin
        for (int unsigned t = 0; t < NUM_TAGS; t++) begin
          above_last_q[t] <= TagIdxW'(t) > last_pick_q;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Every waiting head is picked within two sweeps of the pointer
  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : gen_pick_fairness
    int unsigned passed_over_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over_q <= 0;
      end else if (!pick_req_q[tag] || pick_mask[tag]) begin
        passed_over_q <= 0;
      end else if (pick_valid) begin
        passed_over_q <= passed_over_q + 1;
      end
    end

    `FDL_ASSERT(PickedWithinTwoSweeps, passed_over_q <= 2 * NUM_TAGS)
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_room_q     <= 1'b0;
      s1_valid_q      <= 1'b0;
      s1_tag_q        <= '0;
      s1_bypass_tag_q <= '0;
      next_write_q    <= 1'b0;
      next_waddr_q    <= '0;
    end else begin
      pick_room_q  <= pick_room_d;
      s1_valid_q   <= pick_valid;
      next_write_q <= next_write;
      next_waddr_q <= next_waddr;
      if (pick_valid) begin
        s1_tag_q        <= pick_tag;
        s1_bypass_tag_q <= alloc1_tag_q;
      end
    end
  end

  // The successor write of the pick cycle is compared here, a cycle late, to
  // keep the compare off the arbiter path
  assign s1_bypass_valid = next_write_q && next_waddr_q == s1_tag_q;

  // Answers given in the pick cycle are already in failed_q here
  assign s1_failed = failed_q[s1_tag_q];

  assign s1_id = route_info.arid;
  assign s1_next = s1_bypass_valid ? s1_bypass_tag_q : next_rdata;

  // Every list tail is compared with the picked tag before the route RAM
  // answers, so only a one-bit select by ARID follows the RAM read
  logic [NumIds-1:0] tail_is_s1;

  always_comb begin
    for (int unsigned id = 0; id < NumIds; id++) begin
      tail_is_s1[id] = tail_q[id] == s1_tag_q;
    end
  end

  assign s1_is_tail  = tail_is_s1[s1_id];

  // Append the tag allocated last cycle to its ARID list
  assign append_id   = alloc1_arid_q;
  assign append_open = open_q[append_id] && !(s1_valid_q && s1_is_tail && s1_id == append_id);
  assign next_write  = alloc1_valid_q && append_open;
  assign next_waddr  = tail_q[append_id];

  always_comb begin
    head_set_mask = '0;
    if (s1_valid_q && !s1_is_tail) begin
      head_set_mask |= tag_bit(s1_next);
    end
    if (alloc1_valid_q && !append_open) begin
      head_set_mask |= tag_bit(alloc1_tag_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '{default: '0};
      open_q <= '0;
    end else begin
      if (s1_valid_q && s1_is_tail) begin
        open_q[s1_id] <= 1'b0;
      end
      if (alloc1_valid_q) begin
        tail_q[append_id] <= alloc1_tag_q;
        open_q[append_id] <= 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Sweep

  logic [TagIdxW-1:0] sweep_tag;
  logic [FUNC_W-1:0] sweep_func;
  logic sweep_timeout;
  logic sweep_timeout_logged;
  logic sweep_answer;
  logic [NUM_TAGS-1:0] timeout_mask;
  logic [NUM_TAGS-1:0] answer_mask;
  logic [TagIdxW-1:0] cpl_busy_tags[5];

  assign cpl_busy_tags = '{cpl0_tag, cpl1_tag, cur_tag_q, bare0_tag, bare1_tag_q};

  fdl_cpl_sweep #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .NUM_TAGS     (NUM_TAGS),
      .NUM_BUSY     (5)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc_take),
      .alloc_tag_i     (candidate_q),
      .alloc_func_i    (tag_req_i.func),
      .held_i          (held_q),
      .outstanding_i   (outstanding_q),
      .listed_i        (listed_q),
      .ready_i         (ready_q),
      .picked_i        (picked_q),
      .cpl_busy_valid_i({bare1_valid_q, bare0_valid_q, cur_active_q, cpl1_valid_q, cpl0_valid_q}),
      .cpl_busy_tag_i  (cpl_busy_tags),
      .err_busy_i      (cpl1_err_valid),
      .cto_code_i      (cto_code_i),
      .func_in_reset_i (func_in_reset_i),
      .link_down_i     (link_down_i),
      .visit_tag_o     (sweep_tag),
      .visit_func_o    (sweep_func),
      .timeout_o       (sweep_timeout),
      .timeout_logged_o(sweep_timeout_logged),
      .answer_o        (sweep_answer),
      .func_busy_o     (func_busy_o)
  );

  assign timeout_mask = sweep_timeout ? tag_bit(sweep_tag) : '0;
  assign answer_mask  = (sweep_answer || sweep_timeout_logged) ? tag_bit(sweep_tag) : '0;

  //--------------------------------------------------------------------------
  // Purges from the transmit queues

  logic purge_valid_q;
  logic [TagIdxW-1:0] purge_tag_q;
  logic [NUM_TAGS-1:0] purge_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_valid_q <= 1'b0;
      purge_tag_q   <= '0;
    end else begin
      purge_valid_q <= np_purge_valid_i && np_purge_tag_i < TAG_W'(NUM_TAGS);
      purge_tag_q   <= TagIdxW'(np_purge_tag_i);
    end
  end

  assign purge_mask = purge_valid_q ? (tag_bit(purge_tag_q) & held_q & outstanding_q) : '0;

  //--------------------------------------------------------------------------
  // Link down

  // A link down fails every function's reads, so every listed tag without an
  // answer is answered at once instead of waiting for its sweep visit. The
  // link may come back before a sweep has gone round. The tags stay
  // outstanding until their completion or timeout, like those of a reset.
  logic link_down_q;
  logic [NUM_TAGS-1:0] link_down_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_down_q <= 1'b0;
    end else begin
      link_down_q <= link_down_i;
    end
  end

  assign link_down_mask = link_down_q ? (listed_q & ~ready_q) : '0;

  //--------------------------------------------------------------------------
  // Tag state update

  logic [NUM_TAGS-1:0] cpl_end_mask, cpl_bad_mask, cpl_release_mask, cpl_wait_mask;
  logic [NUM_TAGS-1:0] done_mask, free_mask;
  logic [NUM_TAGS-1:0] listed_d, head_d, picked_d, ready_d;
  logic [NUM_TAGS-1:0] ready_kept;
  logic [NUM_TAGS-1:0] pick_req_early;

  assign cpl_end_mask = (cpl1_end ? tag_bit(cpl1_tag) : '0) |
      (bare1_end ? tag_bit(bare1_tag_q) : '0);
  assign cpl_bad_mask = (cpl1_end_bad ? tag_bit(cpl1_tag) : '0) |
      (bare1_end ? tag_bit(bare1_tag_q) : '0);
  assign cpl_release_mask = (cpl1_end_good && cpl1_ticket_ok) ? tag_bit(cpl1_tag) : '0;
  assign cpl_wait_mask = cpl1_waiting ? tag_bit(cpl1_tag) : '0;
  assign done_mask = done_valid ? tag_bit(done_tag) : '0;
  assign free_mask = held_q & ~listed_q & ~outstanding_q & ~ticket_wait_q;

  assign listed_d = (listed_q & ~done_mask) | alloc_mask;
  assign head_d = ((head_q & ~pick_mask) | head_set_mask) & ~alloc_mask;
  assign picked_d = (picked_q | pick_mask) & ~alloc_mask;

  // Purged and bad tags are answered if nobody answered them yet
  assign ready_kept = ready_q | ((cpl_bad_mask | cpl_release_mask | purge_mask | ticket_pop_mask |
      answer_mask) & listed_q) | link_down_mask;
  assign ready_d = (ready_kept & ~alloc_mask) | (tag_req_i.failed ? alloc_mask : '0);

  // Next pick requests, which are listed_d & ready_d & head_d & ~picked_d
  // arranged so that the allocation, the list handoff and the grant come in
  // last. A tag being allocated is never a pick request, whatever ready_d says.
  assign pick_req_early = (listed_q & ~done_mask & ready_kept & ~picked_q) & ~alloc_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      outstanding_q <= '0;
      listed_q      <= '0;
      ready_q       <= '0;
      failed_q      <= '0;
      head_q        <= '0;
      picked_q      <= '0;
      ticket_wait_q <= '0;
      pick_req_q    <= '0;
    end else begin
      held_q <= (held_q & ~free_mask) | alloc_mask;
      outstanding_q <= (outstanding_q & ~cpl_end_mask & ~purge_mask & ~timeout_mask) |
          (tag_req_i.failed ? '0 : alloc_mask);
      listed_q <= listed_d;
      head_q <= head_d;
      picked_q <= picked_d;
      pick_req_q <= pick_req_early & ~pick_mask & (head_q | head_set_mask);
      ticket_wait_q <= (ticket_wait_q & ~ticket_pop_mask) | cpl_wait_mask;
      ready_q <= ready_d;
      failed_q <= ((failed_q | ((cpl_bad_mask | purge_mask) & listed_q & ~ready_q) | answer_mask |
          link_down_mask) & ~alloc_mask) | (tag_req_i.failed ? alloc_mask : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '{default: '0};
    end else if (alloc_take) begin
      gen_q[candidate_q] <= tag_gen_o;
    end
  end

  //--------------------------------------------------------------------------
  // Errors

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (cpl1_err_valid) begin
        err_o.valid         <= 1'b1;
        err_o.func_known    <= int'(req_function(cpl1_hdr.req_id)) < NUM_FUNCTIONS;
        err_o.func          <= req_function(cpl1_hdr.req_id);
        err_o.code          <= cpl1_err_code;
        err_o.hdr           <= cpl1_hdr;
      end else if (sweep_timeout_logged) begin
        err_o.valid         <= 1'b1;
        err_o.func_known    <= 1'b1;
        err_o.func          <= sweep_func;
        err_o.code          <= ERR_CPL_TIMEOUT;
        err_o.hdr.tlp_type  <= TLP_MRD;
        err_o.hdr.tag       <= TAG_W'(sweep_tag);
        err_o.hdr.gen       <= gen_q[sweep_tag];
        err_o.hdr.req_id    <= 16'(sweep_func);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(AllocFreeTag, alloc_take |-> !held_q[candidate_q])
  `FDL_ASSERT(PickIsHead,
              pick_valid |-> listed_q[pick_tag] && ready_q[pick_tag] && head_q[pick_tag])
  `FDL_ASSERT(PickedIsOpen, s1_valid_q |-> open_q[s1_id])
  `FDL_ASSERT(DoneIsPicked, done_valid |-> listed_q[done_tag] && picked_q[done_tag])
  `FDL_ASSERT(WriteHeldTag, cpl1_write |-> held_q[cpl1_tag])
  `FDL_ASSERT(WaitOnce, cpl1_waiting |-> !ticket_wait_q[cpl1_tag])
  `FDL_ASSERT(TicketPopWaits, (ticket_pop_mask & ~ticket_wait_q) == '0)
  `FDL_ASSERT(StateWithinHeld, ((listed_q | outstanding_q | ticket_wait_q) & ~held_q) == '0)
  `FDL_ASSERT(HeadIsListed, (head_q & ~listed_q) == '0)
  `FDL_ASSERT(PickReqMatches, pick_req_q == (listed_q & ready_q & head_q & ~picked_q))
  `FDL_ASSERT_KNOWN(RValidKnown, s_axi_rvalid_o)
  `FDL_ASSERT_KNOWN(TagValidKnown, tag_valid_o)
  `FDL_ASSERT_KNOWN(ErrValidKnown, err_o.valid)
  `FDL_ASSERT(BareWithoutData, bare0_valid_q |-> bare0_q.tlp_type == TLP_CPL)
  `FDL_ASSERT(BareEndsHeldTag, bare1_end |-> held_q[bare1_tag_q] && outstanding_q[bare1_tag_q])
  `FDL_ASSERT(OneEndPerTag, !(cpl1_end && bare1_end && cpl1_tag == bare1_tag_q))
  `FDL_COVER(TwoEnds, cpl1_end && bare1_end)
  `FDL_COVER(BareClaimed, bare1_valid_q && bare1_claimed && bare1_in_range_q && bare1_live_q)
  `FDL_COVER(TicketHeld, cpl1_waiting)
  `FDL_COVER(TimeoutSeen, sweep_timeout_logged)
  `FDL_COVER(OrphanFreed, sweep_timeout && !listed_q[sweep_tag])
  `FDL_COVER(AppendMeetsPick, alloc1_valid_q && s1_valid_q && s1_is_tail && s1_id == append_id)

endmodule
