// Completion intake of the completion tracker
//
// Every completion beat is registered and its tag looked up, then checked
// against the request for function, length and status. The last beat of a
// match ends the read, good or bad, and a good one is released or queued
// behind its posted ticket. A second port takes completions without data.
// The generation of a read that timed out stays reserved until its late
// completion has come, so no later read of the tag can take it.

`include "fdl_assert.svh"

module fdl_cpl_intake #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    localparam int unsigned TagIdxW = $clog2(NUM_TAGS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Request of each tag, written a cycle after allocation
    input logic                               alloc1_valid_i,
    input logic [                TagIdxW-1:0] alloc1_tag_i,
    input logic [        fdl_pkg::FUNC_W-1:0] alloc1_func_i,
    input logic [fdl_dma_pkg::READ_LEN_W-1:0] alloc1_len_i,

    // Tag state
    input logic [      NUM_TAGS-1:0] held_i,
    input logic [      NUM_TAGS-1:0] outstanding_i,
    input logic [      NUM_TAGS-1:0] listed_i,
    input logic [      NUM_TAGS-1:0] ready_i,
    input logic [fdl_pkg::GEN_W-1:0] gen_i        [NUM_TAGS],

    // Completions
    input logic                                                                cpl_valid_i,
    input fdl_pkg::rx_cpl_beat_t                                               cpl_i,
    input logic                                                                cpl_bare_valid_i,
    input fdl_pkg::tlp_hdr_t                                                   cpl_bare_i,
    input logic                  [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_i,
    input fdl_pkg::func_vec_t                                                  func_in_reset_i,

    // Ends of the first port: every match, the good ones, and their tickets
    output logic                         cpl_end_o,
    output logic                         cpl_end_good_o,
    output logic [          TagIdxW-1:0] cpl_tag_o,
    output logic                         cpl_ticket_ok_o,
    output logic                         cpl_waiting_o,
    output logic                         cpl_vc_o,
    output logic [fdl_pkg::TICKET_W-1:0] cpl_ticket_o,

    // Ends of the second port, always bad
    output logic               bare_end_o,
    output logic [TagIdxW-1:0] bare_tag_o,

    // Completion buffer writes
    output logic                       wr_valid_o,
    output logic                       wr_slot_o,
    output logic [fdl_pkg::LINE_W-1:0] wr_data_o,

    // Tags in the intake, for the sweep
    output logic [        4:0] busy_valid_o,
    output logic [TagIdxW-1:0] busy_tag_o  [5],

    // Errors: the first port's in this cycle, the second port's registered
    output fdl_pkg::err_event_t cpl_err_o,
    output fdl_pkg::err_event_t err_bare_o,

    // Reserved generations: timeouts and sweep visits in, tags kept from
    // allocation and generation skips out
    input  logic                      timeout_i,
    input  logic [       TagIdxW-1:0] timeout_tag_i,
    input  logic [       TagIdxW-1:0] visit_tag_i,
    output logic [      NUM_TAGS-1:0] gen_blocked_o,
    output logic                      gen_skip_o,
    output logic [       TagIdxW-1:0] gen_skip_tag_o,
    output logic [fdl_pkg::GEN_W-1:0] gen_skip_gen_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  typedef struct packed {
    logic [FUNC_W-1:0]     func;
    logic [READ_LEN_W-1:0] len_dw;
  } cpl_info_t;

  logic alloc1_valid_q;
  logic [TagIdxW-1:0] alloc1_tag_q;
  logic [FUNC_W-1:0] alloc1_func_q;
  logic [READ_LEN_W-1:0] alloc1_len_q;
  logic [NUM_TAGS-1:0] held_q, outstanding_q, listed_q, ready_q;
  logic [GEN_W-1:0] gen_q[NUM_TAGS];
  cpl_info_t cpl_info;
  logic cpl_info_read;
  logic [TagIdxW-1:0] cpl0_tag;

  assign alloc1_valid_q = alloc1_valid_i;
  assign alloc1_tag_q = alloc1_tag_i;
  assign alloc1_func_q = alloc1_func_i;
  assign alloc1_len_q = alloc1_len_i;
  assign held_q = held_i;
  assign outstanding_q = outstanding_i;
  assign listed_q = listed_i;
  assign ready_q = ready_i;
  assign gen_q = gen_i;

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

  // First intake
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
  logic cpl1_in_reset_q;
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
  logic bare1_in_reset_q;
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
      cpl1_in_reset_q <= 1'b0;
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
        cpl1_in_reset_q <= func_in_reset_i[req_function(cpl0_q.beat.hdr.req_id)];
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
  // The sweep may not have answered a reset function's read yet, so its
  // completion ends the read with SLVERR here and is dropped without a log
  assign cpl1_good = cpl1_accept && !cpl1_bad_status && !cpl1_poisoned && !cpl1_in_reset_q;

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
      end else if (cpl1_in_reset_q) begin
        cpl1_err_valid = 1'b0;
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

  assign cpl1_ticket_gap = p_retired_q[cpl1_vc] - cpl1_ticket;
  assign cpl1_ticket_ok = !cpl1_ticket_gap[TICKET_W-1];
  assign cpl1_waiting = cpl1_end_good && listed_q[cpl1_tag] && !ready_q[cpl1_tag] &&
      !cpl1_ticket_ok;

  // Second intake, for completions without data
  //
  // Such a completion always ends its read with SLVERR when it matches, so it
  // needs only the function of its tag and writes no data. When both ports
  // carry the same tag, the first port's completion is the earlier one on the
  // link, so a match there, or an open completion of that tag, claims it. A
  // match of a function in reset is not logged, as on the first port.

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
      bare1_in_reset_q <= 1'b0;
      bare1_tag_q      <= '0;
    end else begin
      bare0_valid_q <= cpl_bare_valid_i;
      if (cpl_bare_valid_i) begin
        bare0_q <= cpl_bare_i;
      end
      bare1_valid_q <= bare0_valid_q;
      if (bare0_valid_q) begin
        bare1_hdr_q <= bare0_q;
        bare1_in_range_q <= bare0_q.tag < TAG_W'(NUM_TAGS);
        bare1_live_q     <= held_q[bare0_tag] && outstanding_q[bare0_tag] &&
            !(cpl1_end && cpl1_tag == bare0_tag) && !(bare1_end && bare1_tag_q == bare0_tag);
        bare1_gen_ok_q <= gen_q[bare0_tag] == bare0_q.gen;
        bare1_in_reset_q <= func_in_reset_i[req_function(bare0_q.req_id)];
        bare1_tag_q <= bare0_tag;
      end
    end
  end

  assign bare1_claimed = (cpl1_sop && cpl1_match && cpl1_tag_q == bare1_tag_q) ||
      (cur_active_q && cur_tag_q == bare1_tag_q);
  assign bare1_match = bare1_valid_q && bare1_in_range_q && bare1_live_q && bare1_gen_ok_q &&
      !bare1_claimed && req_function(
      bare1_hdr_q.req_id
  ) == bare1_func;
  assign bare1_bad_status = cpl_status_e'(bare1_hdr_q.info[$bits(cpl_status_e)-1:0]) != CPL_SC;
  assign bare1_end = bare1_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_bare_o <= '0;
    end else begin
      err_bare_o <= '0;
      err_bare_o.valid <= bare1_valid_q && !(bare1_match && bare1_in_reset_q);
      err_bare_o.func_known <= int'(req_function(bare1_hdr_q.req_id)) < NUM_FUNCTIONS;
      err_bare_o.func <= req_function(bare1_hdr_q.req_id);
      err_bare_o.code <= (bare1_match && bare1_bad_status) ? ERR_CPL_STATUS : ERR_UNEXPECTED_CPL;
      err_bare_o.hdr <= bare1_hdr_q;
    end
  end

  // Outputs
  assign cpl_end_o = cpl1_end;
  assign cpl_end_good_o = cpl1_end_good;
  assign cpl_tag_o = cpl1_tag;
  assign cpl_ticket_ok_o = cpl1_ticket_ok;
  assign cpl_waiting_o = cpl1_waiting;
  assign cpl_vc_o = cpl1_vc;
  assign cpl_ticket_o = cpl1_ticket;
  assign bare_end_o = bare1_end;
  assign bare_tag_o = bare1_tag_q;
  assign wr_valid_o = cpl1_write;
  assign wr_slot_o = cpl1_slot_q;
  assign wr_data_o = cpl1_q.beat.data;
  assign busy_valid_o = {bare1_valid_q, bare0_valid_q, cur_active_q, cpl1_valid_q, cpl0_valid_q};
  assign busy_tag_o = '{cpl0_tag, cpl1_tag, cur_tag_q, bare0_tag, bare1_tag_q};

  always_comb begin
    cpl_err_o = '0;
    cpl_err_o.valid = cpl1_err_valid;
    cpl_err_o.func_known = int'(req_function(cpl1_hdr.req_id)) < NUM_FUNCTIONS;
    cpl_err_o.func = req_function(cpl1_hdr.req_id);
    cpl_err_o.code = cpl1_err_code;
    cpl_err_o.hdr = cpl1_hdr;
  end

  //--------------------------------------------------------------------------
  // Reserved generations
  //
  // A read that times out leaves its generation reserved in its tag's row, and
  // the first completion that carries it clears it again. A tag whose next
  // generation is reserved is kept from allocation, and the sweep moves its
  // generation on by one when it visits the tag while it is free. With four
  // bits the generation would otherwise come round to a late completion's
  // value after 16 reuses.
  //
  // Sets, clears and skips are registered to keep the 8,192 enables and the
  // per-tag writes off the match and sweep paths. A tag is given out again no
  // earlier than four cycles after its timeout, a set and a clear never meet
  // on one generation, and a skipped tag stays blocked until its new
  // generation is written.

  localparam int unsigned NumGens = 1 << GEN_W;

  logic [NUM_TAGS-1:0][NumGens-1:0] reserved_q;
  logic [NUM_TAGS-1:0] blocked_q;
  logic [GEN_W-1:0] timeout_gen;
  logic late_valid;
  logic bare_late_valid;
  logic set_valid_q;
  logic [TagIdxW-1:0] set_tag_q;
  logic [GEN_W-1:0] set_gen_q;
  logic [1:0] clear_valid_q;
  logic [TagIdxW-1:0] clear_tag_q[2];
  logic [GEN_W-1:0] clear_gen_q[2];
  logic [GEN_W-1:0] alloc1_gen;
  logic [GEN_W-1:0] alloc1_next_gen;
  logic [GEN_W-1:0] visit_gen;
  logic [GEN_W-1:0] skip_next_gen;
  logic skip;
  logic skip_q;
  logic [TagIdxW-1:0] skip_tag_q;
  logic [GEN_W-1:0] skip_gen_q;
  logic skip_blocked_q;

  assign timeout_gen = gen_q[timeout_tag_i];
  assign alloc1_gen = gen_q[alloc1_tag_q];
  assign visit_gen = gen_q[visit_tag_i];
  assign alloc1_next_gen = alloc1_gen + 1'b1;
  assign skip_next_gen = visit_gen + GEN_W'(2);

  assign late_valid = cpl1_sop && cpl1_in_range_q && !cpl1_match;
  assign bare_late_valid = bare1_valid_q && bare1_in_range_q && !bare1_match;

  assign skip = blocked_q[visit_tag_i] && !held_q[visit_tag_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_valid_q   <= 1'b0;
      set_tag_q     <= '0;
      set_gen_q     <= '0;
      clear_valid_q <= '0;
      clear_tag_q   <= '{default: '0};
      clear_gen_q   <= '{default: '0};
    end else begin
      set_valid_q    <= timeout_i;
      set_tag_q      <= timeout_tag_i;
      set_gen_q      <= timeout_gen;
      clear_valid_q  <= {bare_late_valid, late_valid};
      clear_tag_q[0] <= cpl1_tag_q;
      clear_gen_q[0] <= cpl1_hdr.gen;
      clear_tag_q[1] <= bare1_tag_q;
      clear_gen_q[1] <= bare1_hdr_q.gen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (clear_valid_q[port]) begin
          reserved_q[clear_tag_q[port]][clear_gen_q[port]] <= 1'b0;
        end
      end
      if (set_valid_q) begin
        reserved_q[set_tag_q][set_gen_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q         <= 1'b0;
      skip_tag_q     <= '0;
      skip_gen_q     <= '0;
      skip_blocked_q <= 1'b0;
    end else begin
      skip_q         <= skip;
      skip_tag_q     <= visit_tag_i;
      skip_gen_q     <= visit_gen + 1'b1;
      skip_blocked_q <= reserved_q[visit_tag_i][skip_next_gen];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else begin
      if (alloc1_valid_q) begin
        blocked_q[alloc1_tag_q] <= reserved_q[alloc1_tag_q][alloc1_next_gen];
      end
      if (skip_q) begin
        blocked_q[skip_tag_q] <= skip_blocked_q;
      end
    end
  end

  assign gen_blocked_o  = blocked_q;
  assign gen_skip_o     = skip_q;
  assign gen_skip_tag_o = skip_tag_q;
  assign gen_skip_gen_o = skip_gen_q;

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(WriteHeldTag, cpl1_write |-> held_q[cpl1_tag])
  `FDL_ASSERT(BareWithoutData, bare0_valid_q |-> bare0_q.tlp_type == TLP_CPL)
  `FDL_ASSERT(BareEndsHeldTag, bare1_end |-> held_q[bare1_tag_q] && outstanding_q[bare1_tag_q])
  `FDL_ASSERT(OneEndPerTag, !(cpl1_end && bare1_end && cpl1_tag == bare1_tag_q))
  `FDL_COVER(TwoEnds, cpl1_end && bare1_end)
  `FDL_COVER(BareClaimed, bare1_valid_q && bare1_claimed && bare1_in_range_q && bare1_live_q)
  `FDL_COVER(TicketHeld, cpl1_waiting)
  `FDL_COVER(ResetFunctionCompletion, cpl1_sop && cpl1_accept && cpl1_in_reset_q)
  `FDL_ASSERT(ReservedNotGiven, alloc1_valid_q |-> !reserved_q[alloc1_tag_q][alloc1_gen])
  `FDL_COVER(GenerationSkipped, skip)
  `FDL_COVER(LateCompletionCleared, clear_valid_q[0] && reserved_q[clear_tag_q[0]][clear_gen_q[0]])

endmodule
