// Tag sweep of the completion tracker: timeout, reset and link down, and function busy
//
// One tag is visited a cycle. Stage 0 reads its function and the stamp taken
// when its request was sent, stage 1 compares, and stage 2 tells the tracker to
// time the tag out or to answer it with SLVERR. A tag whose request has not been
// sent never times out. The functions seen holding tags over the last full
// round drive func_busy_o.

`include "fdl_assert.svh"

module fdl_cpl_sweep #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    parameter int unsigned NUM_BUSY = 5,
    parameter int unsigned TagIdxW = $clog2(NUM_TAGS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       alloc_i,
    input logic [        TagIdxW-1:0] alloc_tag_i,
    input logic [fdl_pkg::FUNC_W-1:0] alloc_func_i,

    input logic                       sent_i,
    input logic [        TagIdxW-1:0] sent_tag_i,
    input logic [fdl_pkg::FUNC_W-1:0] sent_func_i,
    input logic [       NUM_TAGS-1:0] sent_vec_i,

    input logic [NUM_TAGS-1:0] held_i,
    input logic [NUM_TAGS-1:0] outstanding_i,
    input logic [NUM_TAGS-1:0] listed_i,
    input logic [NUM_TAGS-1:0] ready_i,
    input logic [NUM_TAGS-1:0] picked_i,

    // Tags with a completion in progress, and a completion error this cycle
    input logic [NUM_BUSY-1:0] cpl_busy_valid_i,
    input logic [ TagIdxW-1:0] cpl_busy_tag_i  [NUM_BUSY],
    input logic                err_busy_i,

    input fdl_pkg::cto_code_t [NUM_FUNCTIONS-1:0] cto_code_i,
    input fdl_pkg::func_vec_t                     func_in_reset_i,
    input logic                                   link_down_i,

    output logic               [        TagIdxW-1:0] visit_tag_o,
    output logic               [fdl_pkg::FUNC_W-1:0] visit_func_o,
    output logic                                     timeout_o,
    output logic                                     timeout_logged_o,
    output logic                                     answer_o,
    output logic               [       NUM_TAGS-1:0] timeout_mask_o,
    output logic               [       NUM_TAGS-1:0] answer_mask_o,
    output fdl_pkg::func_vec_t                       func_busy_o
);

  import fdl_pkg::*;

  localparam int unsigned FuncIdxW = (NUM_FUNCTIONS > 1) ? $clog2(NUM_FUNCTIONS) : 1;
  localparam int unsigned HistDepth = 3;

  // Time base. Tag stamps count units of 512 cycles, and a tag times out once it
  // is more than 2^(1+code) units old. That is never early and at most two
  // units and one sweep late.
  localparam int unsigned TimeW = 26;
  localparam int unsigned StampShift = 9;
  localparam int unsigned StampW = TimeW - StampShift;
  localparam int unsigned CtoBase = 10;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
  } info_t;

  typedef struct packed {
    cto_code_t         cto;
    logic [StampW-1:0] stamp;
  } stamp_t;

  localparam int unsigned TimeLowW = TimeW / 2;

  // The time counter is two halves, and the carry into the upper half is
  // registered a cycle ahead of the wrap, so the value stays exact
  logic [TimeW-1:0] time_now;
  logic [TimeLowW-1:0] now_low_q;
  logic [TimeW-TimeLowW-1:0] now_high_q;
  logic now_carry_q;

  assign time_now = {now_high_q, now_low_q};

  // Stamps and ages use their own copy of the unit count, a cycle late, to
  // keep the counter's fanout off the age subtract. Writes and reads take the
  // same copy, so an age is never negative.
  logic [StampW-1:0] now_unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_unit_q <= '0;
    end else begin
      now_unit_q <= time_now[TimeW-1:StampShift];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_low_q   <= '0;
      now_high_q  <= '0;
      now_carry_q <= 1'b0;
    end else begin
      now_low_q   <= now_low_q + 1'b1;
      now_carry_q <= now_low_q == {{(TimeLowW - 1) {1'b1}}, 1'b0};
      if (now_carry_q) begin
        now_high_q <= now_high_q + 1'b1;
      end
    end
  end

  // Allocations of the last cycles, whose stamps a visit may have missed
  logic alloc1_valid_q;
  logic [TagIdxW-1:0] alloc1_tag_q;
  logic [FUNC_W-1:0] alloc1_func_q;
  logic [HistDepth-1:0] hist_valid_q;
  logic [TagIdxW-1:0] hist_tag_q[HistDepth];
  logic [FUNC_W-1:0] hist_func_q[HistDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc1_valid_q <= 1'b0;
      alloc1_tag_q   <= '0;
      alloc1_func_q  <= '0;
      hist_valid_q   <= '0;
      hist_tag_q     <= '{default: '0};
      hist_func_q    <= '{default: '0};
    end else begin
      alloc1_valid_q <= alloc_i;
      hist_valid_q   <= {hist_valid_q[HistDepth-2:0], alloc_i};
      for (int i = HistDepth - 1; i > 0; i--) begin
        hist_tag_q[i]  <= hist_tag_q[i-1];
        hist_func_q[i] <= hist_func_q[i-1];
      end
      if (alloc_i) begin
        alloc1_tag_q   <= alloc_tag_i;
        alloc1_func_q  <= alloc_func_i;
        hist_tag_q[0]  <= alloc_tag_i;
        hist_func_q[0] <= alloc_func_i;
      end
    end
  end

  // The stamp and code are written when the request is sent, and the sent bit
  // is set at the same edge. The visit samples the bit beside the stamp read, so
  // the two always agree.
  logic sent1_valid_q;
  logic [TagIdxW-1:0] sent1_tag_q;
  stamp_t sent1_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent1_valid_q <= 1'b0;
      sent1_tag_q   <= '0;
      sent1_stamp_q <= '0;
    end else begin
      sent1_valid_q <= sent_i;
      if (sent_i) begin
        sent1_tag_q   <= sent_tag_i;
        sent1_stamp_q <= '{cto: cto_code_i[sent_func_i[FuncIdxW-1:0]], stamp: now_unit_q};
      end
    end
  end

  //--------------------------------------------------------------------------
  // Visit pipeline

  info_t info;
  info_t info_wdata;
  stamp_t stamp;
  logic stage1_sent_q;
  logic [TagIdxW-1:0] idx_q;
  logic stage1_valid_q;
  logic [TagIdxW-1:0] stage1_idx_q;
  logic stage2_valid_q;
  logic [TagIdxW-1:0] stage2_idx_q;
  logic [FUNC_W-1:0] stage2_func_q;
  logic stage2_expired_q;
  logic stage2_abort_q;
  logic [StampW-1:0] age;
  logic [StampW-1:0] limit_above;
  logic [StampW-1:0] limit_at;
  logic [StampW-1:0] limit_below;
  logic expired;
  logic abort;
  logic stale;
  logic [FUNC_W-1:0] owner;
  logic cpl_busy;

  assign info_wdata = '{func: alloc1_func_q};

  fdl_ram_1r1w #(
      .WIDTH($bits(info_t)),
      .DEPTH(NUM_TAGS)
  ) u_info (
      .clk_i  (clk_i),
      .we_i   (alloc1_valid_q),
      .waddr_i(alloc1_tag_q),
      .wdata_i(info_wdata),
      .re_i   (1'b1),
      .raddr_i(idx_q),
      .rdata_o(info)
  );

  fdl_ram_1r1w #(
      .WIDTH($bits(stamp_t)),
      .DEPTH(NUM_TAGS)
  ) u_stamp (
      .clk_i  (clk_i),
      .we_i   (sent1_valid_q),
      .waddr_i(sent1_tag_q),
      .wdata_i(sent1_stamp_q),
      .re_i   (1'b1),
      .raddr_i(idx_q),
      .rdata_o(stamp)
  );

  assign age = now_unit_q - stamp.stamp;

  // The age must pass 2^k units, with k one more than the code. The bit
  // masks for k are decoded beside the subtract instead of comparing after it.
  // The code is the one the read was sent with, so a tag orphaned by a reset
  // does not take the reset value of its function.
  always_comb begin
    for (int b = 0; b < StampW; b++) begin
      limit_above[b] = b > 1 + int'(stamp.cto);
      limit_at[b]    = b == 1 + int'(stamp.cto);
      limit_below[b] = b < 1 + int'(stamp.cto);
    end
  end

  assign expired = stage1_sent_q && (((age & limit_above) != '0) ||
      (((age & limit_at) != '0) && ((age & limit_below) != '0)));
  assign abort = link_down_i || func_in_reset_i[info.func];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_q            <= '0;
      stage1_valid_q   <= 1'b0;
      stage1_idx_q     <= '0;
      stage1_sent_q    <= 1'b0;
      stage2_valid_q   <= 1'b0;
      stage2_idx_q     <= '0;
      stage2_func_q    <= '0;
      stage2_expired_q <= 1'b0;
      stage2_abort_q   <= 1'b0;
    end else begin
      idx_q          <= (idx_q == TagIdxW'(NUM_TAGS - 1)) ? '0 : idx_q + 1'b1;
      stage1_valid_q <= 1'b1;
      stage1_idx_q   <= idx_q;
      stage1_sent_q  <= sent_vec_i[idx_q];
      stage2_valid_q <= stage1_valid_q && held_i[stage1_idx_q];
      if (stage1_valid_q) begin
        stage2_idx_q     <= stage1_idx_q;
        stage2_func_q    <= info.func;
        stage2_expired_q <= expired;
        stage2_abort_q   <= abort;
      end
    end
  end

  // A tag allocated just before or during its visit may have been read stale
  // and is skipped, but the visit still counts for the function of its new
  // owner.
  always_comb begin
    stale = alloc_i && alloc_tag_i == stage2_idx_q;
    owner = stage2_func_q;
    for (int i = 0; i < HistDepth; i++) begin
      if (hist_valid_q[i] && hist_tag_q[i] == stage2_idx_q) begin
        stale = 1'b1;
        owner = hist_func_q[i];
      end
    end
  end

  // A completion in progress wins over the timeout, and a timeout that would
  // meet a completion error on err_o waits for the next round.
  always_comb begin
    cpl_busy = err_busy_i;
    for (int i = 0; i < int'(NUM_BUSY); i++) begin
      if (cpl_busy_valid_i[i] && cpl_busy_tag_i[i] == stage2_idx_q) begin
        cpl_busy = 1'b1;
      end
    end
  end

  logic timeout_due;
  logic answer_due;
  logic [NUM_TAGS-1:0] visit_bit;

  assign timeout_due = stage2_valid_q && !stale && !cpl_busy && stage2_expired_q;
  assign answer_due = stage2_valid_q && !stale && stage2_abort_q;

  assign visit_tag_o = stage2_idx_q;
  assign visit_func_o = stage2_func_q;
  assign timeout_o = timeout_due && held_i[stage2_idx_q] && outstanding_i[stage2_idx_q];
  assign timeout_logged_o = timeout_o && listed_i[stage2_idx_q] && !ready_i[stage2_idx_q];
  assign answer_o = answer_due && held_i[stage2_idx_q] && listed_i[stage2_idx_q] &&
      !picked_i[stage2_idx_q];

  // Per-tag results
  //
  // The tracker's tag state takes the timeout and the answer as masks. Each
  // tag's bit is formed from its own state and the decoded visit index, so
  // the indexed selects above stay off the paths into the tag state.
  assign visit_bit = NUM_TAGS'(1) << stage2_idx_q;
  assign timeout_mask_o = timeout_due ? (visit_bit & held_i & outstanding_i) : '0;
  assign answer_mask_o = (answer_due ? (visit_bit & held_i & listed_i & ~picked_i) : '0) |
      (timeout_mask_o & listed_i & ~ready_i);

  //--------------------------------------------------------------------------
  // Function busy
  //
  // seen_q collects the functions of tags allocated or visited this round, and
  // tags_held_q keeps the last full round, so a held tag is always covered. A
  // function in reset goes quiet once its completion timeout has passed since
  // the reset began, because every tag it still holds was issued before that.

  func_vec_t seen_q, seen_d;
  func_vec_t recent_allocs;
  func_vec_t tags_held_q;
  logic [NUM_FUNCTIONS-1:0] in_reset_q;
  logic [NUM_FUNCTIONS-1:0] in_reset;
  logic round_end;
  logic [TimeW-1:0] reset_start_q[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0] reset_expired_q;
  logic [FuncIdxW-1:0] func_idx_q;
  logic [TimeW-1:0] limit_mask;
  logic check_valid_q;
  logic [FuncIdxW-1:0] check_idx_q;
  logic [TimeW-1:0] check_start_q;
  logic [TimeW-1:0] check_mask_q;
  logic elapsed_valid_q;
  logic [FuncIdxW-1:0] elapsed_idx_q;
  logic [TimeLowW:0] elapsed_low_q;
  logic [TimeW-TimeLowW-1:0] elapsed_now_high_q;
  logic [TimeW-TimeLowW-1:0] elapsed_start_high_q;
  logic [TimeW-1:0] elapsed;
  logic [TimeW-1:0] elapsed_mask_q;
  logic reset_over;

  assign round_end = stage1_valid_q && stage2_idx_q == TagIdxW'(NUM_TAGS - 1);

  // A tag allocated in the last cycles of a round may miss its visit in the
  // next, so its function starts the next round already seen.
  always_comb begin
    recent_allocs = '0;
    if (alloc_i) begin
      recent_allocs[alloc_func_i] = 1'b1;
    end
    for (int i = 0; i < HistDepth; i++) begin
      if (hist_valid_q[i]) begin
        recent_allocs[hist_func_q[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    seen_d = seen_q;
    if (alloc_i) begin
      seen_d[alloc_func_i] = 1'b1;
    end
    if (stage2_valid_q) begin
      seen_d[owner] = 1'b1;
    end
  end

  assign in_reset = func_in_reset_i[NUM_FUNCTIONS-1:0];

  // Reset expiry check over three cycles: pick the function's start and
  // limit, subtract the lower half, then subtract the upper half and compare.
  // The limit is a power of two, so the compare is a mask of the elapsed bits
  // at and above it.
  if (CtoBase + (1 << $bits(cto_code_t)) > TimeW) begin : gen_limit_check
    $error("fdl_cpl_sweep: the largest reset limit does not fit the time base");
  end

  if ((1 << $bits(cto_code_t)) >= StampW) begin : gen_age_check
    $error("fdl_cpl_sweep: the largest tag timeout does not fit the stamp");
  end

  always_comb begin
    for (int b = 0; b < TimeW; b++) begin
      limit_mask[b] = b >= CtoBase + int'(cto_code_i[func_idx_q]);
    end
  end

  assign elapsed = {
    elapsed_now_high_q - elapsed_start_high_q - (TimeW - TimeLowW)'(elapsed_low_q[TimeLowW]),
    elapsed_low_q[TimeLowW-1:0]
  };
  assign reset_over = (elapsed & elapsed_mask_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q               <= '0;
      tags_held_q          <= '0;
      in_reset_q           <= '0;
      reset_start_q        <= '{default: '0};
      reset_expired_q      <= '0;
      func_idx_q           <= '0;
      check_valid_q        <= 1'b0;
      check_idx_q          <= '0;
      check_start_q        <= '0;
      check_mask_q         <= '0;
      elapsed_valid_q      <= 1'b0;
      elapsed_idx_q        <= '0;
      elapsed_low_q        <= '0;
      elapsed_now_high_q   <= '0;
      elapsed_start_high_q <= '0;
      elapsed_mask_q       <= '0;
    end else begin
      if (round_end) begin
        tags_held_q <= seen_d;
        seen_q      <= recent_allocs;
      end else begin
        seen_q <= seen_d;
      end

      in_reset_q <= in_reset;
      for (int f = 0; f < NUM_FUNCTIONS; f++) begin
        if (in_reset[f] && !in_reset_q[f]) begin
          reset_start_q[f] <= time_now;
        end
        if (!in_reset[f]) begin
          reset_expired_q[f] <= 1'b0;
        end
      end

      // The start cannot move during the check, because the function must
      // stay in reset from its first cycle to its last
      check_valid_q        <= in_reset_q[func_idx_q] && in_reset[func_idx_q];
      check_idx_q          <= func_idx_q;
      check_start_q        <= reset_start_q[func_idx_q];
      check_mask_q         <= limit_mask;
      elapsed_valid_q      <= check_valid_q && in_reset_q[check_idx_q] && in_reset[check_idx_q];
      elapsed_idx_q        <= check_idx_q;
      elapsed_low_q        <= {1'b0, now_low_q} - {1'b0, check_start_q[TimeLowW-1:0]};
      elapsed_now_high_q   <= now_high_q;
      elapsed_start_high_q <= check_start_q[TimeW-1:TimeLowW];
      elapsed_mask_q       <= check_mask_q;
      if (elapsed_valid_q && in_reset_q[elapsed_idx_q] && in_reset[elapsed_idx_q] && reset_over)
      begin
        reset_expired_q[elapsed_idx_q] <= 1'b1;
      end
      func_idx_q <= (func_idx_q == FuncIdxW'(NUM_FUNCTIONS - 1)) ? '0 : func_idx_q + 1'b1;
    end
  end

  always_comb begin
    func_busy_o = seen_q | tags_held_q;
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      if (in_reset_q[f] && reset_expired_q[f]) begin
        func_busy_o[f] = 1'b0;
      end
    end
  end

  `FDL_ASSERT(TimeoutIsHeld, timeout_o |-> held_i[visit_tag_o] && outstanding_i[visit_tag_o])
  `FDL_ASSERT(AnswerIsOpen, answer_o |-> listed_i[visit_tag_o] && !picked_i[visit_tag_o])
  `FDL_ASSERT_KNOWN(TimeoutKnown, timeout_o)
  `FDL_COVER(ResetAnswered, answer_o && !link_down_i)
  `FDL_COVER(LinkDownAnswered, answer_o && link_down_i)

endmodule
