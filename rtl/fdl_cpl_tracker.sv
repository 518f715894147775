// Completion tracker: DMA read tags, completion buffer and R ordering
//
// Every 256-byte read chunk holds a tag from its AXI acceptance until its last
// R beat is taken, and the tags of one ARID form a linked list in allocation order. Only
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

    // Requests sent, and tags ended without a request
    input logic                       sent_valid_i,
    input logic [ fdl_pkg::TAG_W-1:0] sent_tag_i,
    input logic [fdl_pkg::FUNC_W-1:0] sent_func_i,
    input logic                       cancel_valid_i,
    input logic [ fdl_pkg::TAG_W-1:0] cancel_tag_i,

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
  localparam int unsigned WorkDepth = 8;
  localparam int unsigned WorkCountW = $clog2(WorkDepth + 1);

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
  logic [NUM_TAGS-1:0] head_q, picked_q, ticket_wait_q, sent_q;
  logic [GEN_W-1:0] gen_q[NUM_TAGS];

  //--------------------------------------------------------------------------
  // Tag allocation

  logic [NUM_TAGS-1:0] alloc_mask;
  logic [NUM_TAGS-1:0] free_req;
  logic [NUM_TAGS-1:0] gen_blocked;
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
  // generation wraps as rarely as possible. The grant mask is all zero without
  // a grant, so it is used without a select by candidate_valid_q, whose fan-out
  // to 512 bits did not fit the cycle. A tag whose next generation is still
  // reserved by a read that timed out waits for the sweep to move it on.
  assign free_req   = ~held_q & ~candidate_mask_q & ~gen_blocked;

  // Round robin over the free tags by two priority trees, one above the last
  // candidate and one over all, as in the pick. The mask above the last
  // candidate is decoded a cycle late to keep the decode off the tree.
  logic [TagIdxW-1:0] free_upper_tag, free_lowest_tag;
  logic free_upper_found;
  logic [NUM_TAGS-1:0] free_above_q;

  assign {free_upper_found, free_upper_tag} = first_set(free_req & free_above_q);
  assign {candidate_valid_d, free_lowest_tag} = first_set(free_req);
  assign candidate_d = free_upper_found ? free_upper_tag : free_lowest_tag;
  assign candidate_mask_d = candidate_valid_d ? tag_bit(candidate_d) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_above_q <= '1;
    end else if (candidate_valid_q) begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        free_above_q[t] <= TagIdxW'(t) > candidate_q;
      end
    end
  end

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
  // Completion intake

  logic cpl1_end;
  logic cpl1_end_good;
  logic cpl1_end_bad;
  logic [TagIdxW-1:0] cpl1_tag;
  logic cpl1_ticket_ok;
  logic cpl1_waiting;
  logic cpl1_vc;
  logic [TICKET_W-1:0] cpl1_ticket;
  logic bare1_end;
  logic [TagIdxW-1:0] bare1_tag;
  logic wr_valid, wr_slot;
  logic [LINE_W-1:0] wr_data;
  logic [4:0] cpl_busy_valid;
  logic [TagIdxW-1:0] cpl_busy_tags[5];
  err_event_t cpl_err;
  logic visit_timeout;
  logic [TagIdxW-1:0] visit_tag;
  logic gen_skip;
  logic [TagIdxW-1:0] gen_skip_tag;
  logic [GEN_W-1:0] gen_skip_gen;

  fdl_cpl_intake #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .NUM_TAGS     (NUM_TAGS)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc1_valid_i  (alloc1_valid_q),
      .alloc1_tag_i    (alloc1_tag_q),
      .alloc1_func_i   (alloc1_func_q),
      .alloc1_len_i    (alloc1_len_q),
      .held_i          (held_q),
      .outstanding_i   (outstanding_q),
      .listed_i        (listed_q),
      .ready_i         (ready_q),
      .gen_i           (gen_q),
      .cpl_valid_i     (cpl_valid_i),
      .cpl_i           (cpl_i),
      .cpl_bare_valid_i(cpl_bare_valid_i),
      .cpl_bare_i      (cpl_bare_i),
      .p_retired_i     (p_retired_i),
      .func_in_reset_i (func_in_reset_i),
      .cpl_end_o       (cpl1_end),
      .cpl_end_good_o  (cpl1_end_good),
      .cpl_tag_o       (cpl1_tag),
      .cpl_ticket_ok_o (cpl1_ticket_ok),
      .cpl_waiting_o   (cpl1_waiting),
      .cpl_vc_o        (cpl1_vc),
      .cpl_ticket_o    (cpl1_ticket),
      .bare_end_o      (bare1_end),
      .bare_tag_o      (bare1_tag),
      .wr_valid_o      (wr_valid),
      .wr_slot_o       (wr_slot),
      .wr_data_o       (wr_data),
      .busy_valid_o    (cpl_busy_valid),
      .busy_tag_o      (cpl_busy_tags),
      .cpl_err_o       (cpl_err),
      .err_bare_o      (err_bare_o),
      .timeout_i       (visit_timeout),
      .timeout_tag_i   (visit_tag),
      .visit_tag_i     (visit_tag),
      .gen_blocked_o   (gen_blocked),
      .gen_skip_o      (gen_skip),
      .gen_skip_tag_o  (gen_skip_tag),
      .gen_skip_gen_o  (gen_skip_gen)
  );

  assign cpl1_end_bad = cpl1_end && !cpl1_end_good;

  //--------------------------------------------------------------------------
  // Pick and list handoff

  logic [NUM_TAGS-1:0] pick_req_q;
  logic pick_valid;
  logic [TagIdxW-1:0] pick_tag;
  logic [NUM_TAGS-1:0] pick_mask;
  logic [NUM_TAGS-1:0] chain_ok;
  logic pick_chain;
  logic [NUM_TAGS-1:0] head_set_mask;
  logic s1_valid_q;
  logic [TagIdxW-1:0] s1_tag_q;
  logic [AXI_ID_W-1:0] s1_arid;
  logic [BEAT_CNT_W-1:0] s1_beats_m1;
  logic s1_last;
  logic [WorkCountW-1:0] work_count;

  fdl_cpl_pick #(
      .NUM_TAGS  (NUM_TAGS),
      .WORK_DEPTH(WorkDepth)
  ) u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc1_valid_i   (alloc1_valid_q),
      .alloc1_tag_i     (alloc1_tag_q),
      .alloc1_arid_i    (alloc1_arid_q),
      .alloc1_beats_m1_i(alloc1_beats_m1_q),
      .alloc1_last_i    (alloc1_last_q),
      .pick_req_i       (pick_req_q),
      .chain_ok_i       (chain_ok),
      .work_count_i     (work_count),
      .pick_valid_o     (pick_valid),
      .pick_chain_o     (pick_chain),
      .pick_tag_o       (pick_tag),
      .pick_mask_o      (pick_mask),
      .head_set_mask_o  (head_set_mask),
      .s1_valid_o       (s1_valid_q),
      .s1_tag_o         (s1_tag_q),
      .s1_arid_o        (s1_arid),
      .s1_beats_m1_o    (s1_beats_m1),
      .s1_last_o        (s1_last)
  );

  // Answers given in the pick cycle are already in failed_q here
  logic s1_failed;
  assign s1_failed = failed_q[s1_tag_q];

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
      .wr_valid_i(wr_valid),
      .wr_tag_i  (cpl1_tag),
      .wr_slot_i (wr_slot),
      .wr_data_i (wr_data),
      .rd_valid_i(buf_rd_valid),
      .rd_ready_o(buf_rd_ready),
      .rd_tag_i  (buf_rd_tag),
      .rd_slot_i (buf_rd_slot),
      .rd_data_o (buf_rd_data)
  );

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
      .work_id_i      (s1_arid),
      .work_beats_m1_i(s1_beats_m1),
      .work_last_i    (s1_last),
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

  logic [NUM_VCS-1:0][TICKET_W-1:0] p_retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_retired_q <= '0;
    end else begin
      p_retired_q <= p_retired_i;
    end
  end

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
  // Sent requests. The sent bit is set at the edge at which the sweep writes
  // the tag's stamp, so a visit never sees the bit with an old stamp.

  logic sent_ok;
  logic sent1_valid_q;
  logic [TagIdxW-1:0] sent1_tag_q;
  logic [NUM_TAGS-1:0] sent_mask;

  assign sent_ok = sent_valid_i && sent_tag_i < TAG_W'(NUM_TAGS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent1_valid_q <= 1'b0;
      sent1_tag_q   <= '0;
    end else begin
      sent1_valid_q <= sent_ok;
      sent1_tag_q   <= TagIdxW'(sent_tag_i);
    end
  end

  assign sent_mask = sent1_valid_q ? tag_bit(sent1_tag_q) : '0;

  //--------------------------------------------------------------------------
  // Sweep

  logic [TagIdxW-1:0] sweep_tag;
  logic [FUNC_W-1:0] sweep_func;
  logic sweep_timeout;
  logic sweep_timeout_logged;
  logic unused_sweep_answer;
  logic [NUM_TAGS-1:0] timeout_mask;
  logic [NUM_TAGS-1:0] answer_mask;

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
      .sent_i          (sent_ok),
      .sent_tag_i      (TagIdxW'(sent_tag_i)),
      .sent_func_i     (sent_func_i),
      .sent_vec_i      (sent_q),
      .held_i          (held_q),
      .outstanding_i   (outstanding_q),
      .listed_i        (listed_q),
      .ready_i         (ready_q),
      .picked_i        (picked_q),
      .cpl_busy_valid_i(cpl_busy_valid),
      .cpl_busy_tag_i  (cpl_busy_tags),
      .err_busy_i      (cpl_err.valid),
      .cto_code_i      (cto_code_i),
      .func_in_reset_i (func_in_reset_i),
      .link_down_i     (link_down_i),
      .visit_tag_o     (sweep_tag),
      .visit_func_o    (sweep_func),
      .timeout_o       (sweep_timeout),
      .timeout_logged_o(sweep_timeout_logged),
      .answer_o        (unused_sweep_answer),
      .timeout_mask_o  (timeout_mask),
      .answer_mask_o   (answer_mask),
      .func_busy_o     (func_busy_o)
  );

  assign visit_timeout = sweep_timeout;
  assign visit_tag = sweep_tag;

  //--------------------------------------------------------------------------
  // Purges from the transmit queues, and cancels of tags never sent

  logic purge_valid_q;
  logic [TagIdxW-1:0] purge_tag_q;
  logic cancel_valid_q;
  logic [TagIdxW-1:0] cancel_tag_q;
  logic [NUM_TAGS-1:0] purge_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_valid_q  <= 1'b0;
      purge_tag_q    <= '0;
      cancel_valid_q <= 1'b0;
      cancel_tag_q   <= '0;
    end else begin
      purge_valid_q  <= np_purge_valid_i && np_purge_tag_i < TAG_W'(NUM_TAGS);
      purge_tag_q    <= TagIdxW'(np_purge_tag_i);
      cancel_valid_q <= cancel_valid_i && cancel_tag_i < TAG_W'(NUM_TAGS);
      cancel_tag_q   <= TagIdxW'(cancel_tag_i);
    end
  end

  assign purge_mask = ((purge_valid_q ? tag_bit(purge_tag_q) : '0) |
      (cancel_valid_q ? tag_bit(cancel_tag_q) : '0)) & held_q & outstanding_q;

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

  assign cpl_end_mask = (cpl1_end ? tag_bit(cpl1_tag) : '0) | (bare1_end ? tag_bit(bare1_tag) : '0);
  assign cpl_bad_mask = (cpl1_end_bad ? tag_bit(
      cpl1_tag
  ) : '0) | (bare1_end ? tag_bit(
      bare1_tag
  ) : '0);
  assign cpl_release_mask = (cpl1_end_good && cpl1_ticket_ok) ? tag_bit(cpl1_tag) : '0;
  assign cpl_wait_mask = cpl1_waiting ? tag_bit(cpl1_tag) : '0;
  assign done_mask = done_valid ? tag_bit(done_tag) : '0;
  assign free_mask = held_q & ~listed_q & ~outstanding_q & ~ticket_wait_q;

  assign listed_d = (listed_q & ~done_mask) | alloc_mask;
  // A chained pick sets and clears the head bit of one tag in one cycle, and the
  // clear wins
  assign head_d = (head_q | head_set_mask) & ~pick_mask & ~alloc_mask;
  assign chain_ok = listed_q & ready_q & ~picked_q;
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
      sent_q        <= '0;
    end else begin
      held_q <= (held_q & ~free_mask) | alloc_mask;
      outstanding_q <= (outstanding_q & ~cpl_end_mask & ~purge_mask & ~timeout_mask) |
          (tag_req_i.failed ? '0 : alloc_mask);
      listed_q <= listed_d;
      head_q <= head_d;
      picked_q <= picked_d;
      pick_req_q <= pick_req_early & (head_q | head_set_mask) & ~pick_mask;
      ticket_wait_q <= (ticket_wait_q & ~ticket_pop_mask) | cpl_wait_mask;
      sent_q <= (sent_q | sent_mask) & ~alloc_mask;
      ready_q <= ready_d;
      failed_q <= ((failed_q | ((cpl_bad_mask | purge_mask) & listed_q & ~ready_q) | answer_mask |
          link_down_mask) & ~alloc_mask) | (tag_req_i.failed ? alloc_mask : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '{default: '0};
    end else begin
      if (alloc_take) begin
        gen_q[candidate_q] <= tag_gen_o;
      end
      if (gen_skip) begin
        gen_q[gen_skip_tag] <= gen_skip_gen;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Errors

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (cpl_err.valid) begin
        err_o <= cpl_err;
      end else if (sweep_timeout_logged) begin
        err_o.valid        <= 1'b1;
        err_o.func_known   <= 1'b1;
        err_o.func         <= sweep_func;
        err_o.code         <= ERR_CPL_TIMEOUT;
        err_o.hdr.tlp_type <= TLP_MRD;
        err_o.hdr.tag      <= TAG_W'(sweep_tag);
        err_o.hdr.gen      <= gen_q[sweep_tag];
        err_o.hdr.req_id   <= 16'(sweep_func);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(AllocFreeTag, alloc_take |-> !held_q[candidate_q])
  `FDL_ASSERT(CandidateMaskEmpty, !candidate_valid_q |-> candidate_mask_q == '0)
  `FDL_ASSERT(PickIsHead,
              pick_valid |-> listed_q[pick_tag] && ready_q[pick_tag] &&
      (head_q[pick_tag] || pick_chain) && !picked_q[pick_tag])
  `FDL_ASSERT(DoneIsPicked, done_valid |-> listed_q[done_tag] && picked_q[done_tag])
  `FDL_ASSERT(WaitOnce, cpl1_waiting |-> !ticket_wait_q[cpl1_tag])
  `FDL_ASSERT(TicketPopWaits, (ticket_pop_mask & ~ticket_wait_q) == '0)
  `FDL_ASSERT(StateWithinHeld, ((listed_q | outstanding_q | ticket_wait_q) & ~held_q) == '0)
  `FDL_ASSERT(HeadIsListed, (head_q & ~listed_q) == '0)
  `FDL_ASSERT(SentIsOutstanding, sent_valid_i |-> held_q[TagIdxW'(sent_tag_i)] &&
      outstanding_q[TagIdxW'(sent_tag_i)] && !sent_q[TagIdxW'(sent_tag_i)])
  `FDL_ASSERT(CancelNeverSent, cancel_valid_i |-> held_q[TagIdxW'(cancel_tag_i)] &&
      !sent_q[TagIdxW'(cancel_tag_i)])
  `FDL_ASSERT(PickReqMatches, pick_req_q == (listed_q & ready_q & head_q & ~picked_q))
  `FDL_ASSERT_KNOWN(RValidKnown, s_axi_rvalid_o)
  `FDL_ASSERT_KNOWN(TagValidKnown, tag_valid_o)
  `FDL_ASSERT_KNOWN(ErrValidKnown, err_o.valid)
  `FDL_COVER(TimeoutSeen, sweep_timeout_logged)
  `FDL_COVER(OrphanFreed, sweep_timeout && !listed_q[sweep_tag])

endmodule
