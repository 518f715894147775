// Transmit side of the credit manager: peer limits, consumption and pick eligibility
//
// We keep the peer's cumulative limits and our own consumption for the ten counters and
// register one eligible bit per class and VC. The scheduler registers the bit once more
// with its order checks, so a bit computed in one cycle allows picks up to two cycles
// later. A bit is set only when the credits left after every pick still in flight cover
// three more of the largest TLP of that class, for the picks of this cycle and the next
// two. Each debit takes dedicated credits when they fit and otherwise the shared pool, and
// shared borrows are charged to their class until the peer returns them (returns are
// matched to borrows oldest first).

`include "fdl_assert.svh"

module fdl_credit_tx
  import fdl_pkg::*;
  import fdl_credit_pkg::*;
#(
    parameter int unsigned BORROW_DEPTH = 256
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 session_i,
    input  logic                 up_i,
    input  logic                 flit_boundary_i,
    input  logic                 rx_cu_valid_i,
    input  credit_update_t       rx_cu_i,
    input  logic           [8:0] cap_hdr_i,
    input  logic           [8:0] cap_data_i,
    output tx_credit_ok_t        tx_ok_o,
    input  tx_debit_t            debit_i,
    output tx_debit_pool_t       debit_pool_o,
    output logic                 conf_valid_o,
    output credit_update_t       conf_o,
    input  logic                 conf_taken_i,
    output logic                 credits_ready_o
);

  localparam int unsigned BorrowPtrW = $clog2(BORROW_DEPTH);
  // A pick made on the last eligible bit before a reclaim request reaches debit_q four
  // cycles after the request, and the limit may only be lowered once it has been counted
  localparam int unsigned DrainCycles = 4;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);
  // Picks that no debit has reached when an eligible bit is computed, and the shared
  // borrows they and the two debits in flight may push
  localparam int unsigned UncountedPicks = 3;
  localparam int unsigned BorrowsInFlight = 2 * (UncountedPicks + 2);
  localparam int unsigned ClassCount = NUM_CREDIT_IDX - 1;
  // Arrays cover every counter index code, so no read can land outside them
  localparam int unsigned CreditSlots = 2 ** CREDIT_IDX_W;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [9:0] amount_t;

  typedef struct packed {
    logic [1:0] idx;
    logic [2:0] lines;
  } borrow_t;

  credit_t limit_d[NUM_CREDIT_TYPES][CreditSlots], limit_q[NUM_CREDIT_TYPES][CreditSlots];
  credit_t consumed_d[NUM_CREDIT_TYPES][CreditSlots];
  credit_t consumed_q[NUM_CREDIT_TYPES][CreditSlots];
  credit_t outstanding[NUM_CREDIT_TYPES][CreditSlots];
  credit_t avail[NUM_CREDIT_TYPES][CreditSlots];
  logic gives_up[NUM_CREDIT_TYPES][CreditSlots];
  credit_t lowered[NUM_CREDIT_TYPES][CreditSlots];
  logic [NUM_CU_SEL-1:0] seen_d, seen_q;

  tx_debit_t debit_next, debit_q;
  logic [1:0] session_hist_q;
  tx_debit_pool_t pool_d, pool_q;
  tx_credit_ok_t ok_d, ok_q;

  // Shared borrows in the order they were taken
  borrow_t borrow_fifo_q[BORROW_DEPTH];
  logic [BorrowPtrW-1:0] borrow_wr_q, borrow_rd_q;
  logic [BorrowPtrW:0] borrow_count_d, borrow_count_q;
  amount_t borrow_hdr_d[ClassCount], borrow_hdr_q[ClassCount];
  amount_t borrow_data_d[ClassCount], borrow_data_q[ClassCount];
  credit_t returns_d, returns_q;

  // Reclaim requests from the peer
  logic rq_active_d, rq_active_q;
  logic rq_type_d, rq_type_q;
  logic [CREDIT_IDX_W-1:0] rq_idx_d, rq_idx_q;
  logic rq_id_d, rq_id_q;
  logic [RECLAIM_KEEP_W-1:0] rq_keep_d, rq_keep_q;
  logic [DrainW-1:0] drain_d, drain_q;
  logic conf_pending_d, conf_pending_q;
  credit_update_t conf_d, conf_q;

  logic cu_limit, cu_request;
  logic [CREDIT_IDX_W-1:0] cu_idx;
  logic cu_type;
  logic p_shared, np_shared;
  logic p_fits_d, p_fits_q, np_fits_d, np_fits_q;
  logic [CREDIT_IDX_W-1:0] p_idx, np_idx;

  // Whether a difference less a debit, saturated at zero like avail, still covers a need.
  // Debit and need stay below eight, so we test the ranges on the bits instead of
  // subtracting. A difference at or below the debit covers only a zero need.
  function automatic logic covers(credit_t diff, logic [2:0] debit, logic [2:0] need);
    logic reaches, positive;
    reaches  = (diff[CREDIT_W-1:4] != '0) || (diff[3:0] >= {1'b0, debit} + {1'b0, need});
    positive = !diff[CREDIT_W-1] || ((diff[CREDIT_W-2:3] == '0) && (diff[2:0] < debit));
    return (need == '0) || (reaches && positive);
  endfunction

  for (genvar ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin : gen_avail_type
    for (genvar idx = 0; idx < CreditSlots; idx++) begin : gen_avail_idx
      assign outstanding[ctype][idx] = limit_q[ctype][idx] - consumed_q[ctype][idx];
      assign avail[ctype][idx] = outstanding[ctype][idx][CREDIT_W-1] ? '0 : outstanding[ctype][idx];
    end
  end

  // Limit of each counter if a reclaim gives it up now. Every counter has its own compare
  // and sum, so the request's index only picks a result.
  for (genvar ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin : gen_lower_type
    for (genvar idx = 0; idx < CreditSlots; idx++) begin : gen_lower_idx
      assign gives_up[ctype][idx] = avail[ctype][idx] > credit_t'(rq_keep_q);
      assign lowered[ctype][idx] = gives_up[ctype][idx] ?
          consumed_q[ctype][idx] + credit_t'(rq_keep_q) : limit_q[ctype][idx];
    end
  end

  // Incoming update decode
  assign cu_idx = rx_cu_i.cu_sel[3:1];
  assign cu_type = rx_cu_i.cu_sel[0];
  assign cu_limit = rx_cu_valid_i && rx_cu_i.cu_valid && (rx_cu_i.cu_sel < 4'(NUM_CU_SEL));
  assign cu_request = rx_cu_valid_i && rx_cu_i.cu_valid && (rx_cu_i.cu_sel[3:1] == 3'b101);

  // Eligibility
  always_comb begin
    int unsigned sh_need_hdr, sh_need_data;
    logic sh_ok;

    sh_need_hdr  = UncountedPicks * 2;
    sh_need_data = UncountedPicks * (P_MAX_LINES + NP_MAX_LINES);
    if (debit_q.p_valid) begin
      sh_need_hdr += 1;
      sh_need_data += int'(debit_q.p_lines);
    end
    if (debit_q.np_valid) begin
      sh_need_hdr += 1;
      sh_need_data += int'(debit_q.np_lines);
    end
    if (debit_i.p_valid) begin
      sh_need_hdr += 1;
      sh_need_data += P_MAX_LINES;
    end
    if (debit_i.np_valid) begin
      sh_need_hdr += 1;
      sh_need_data += NP_MAX_LINES;
    end
    sh_ok = (int'(avail[CREDIT_TYPE_HDR][CREDIT_IDX_SHARED]) >= sh_need_hdr) &&
        (int'(avail[CREDIT_TYPE_DATA][CREDIT_IDX_SHARED]) >= sh_need_data) &&
        (int'(borrow_count_q) + BorrowsInFlight <= BORROW_DEPTH) &&
        !(rq_active_q && rq_idx_q == CREDIT_IDX_SHARED);

    ok_d = '0;
    ok_d.cpl_ok = up_i;
    for (int unsigned idx = 0; idx < ClassCount; idx++) begin
      int unsigned need_hdr, need_data, max_lines;
      logic is_np, vc, ded_ok, cap_ok, blocked;
      is_np = idx[0];
      vc = idx[1];
      max_lines = is_np ? NP_MAX_LINES : P_MAX_LINES;
      need_hdr = UncountedPicks;
      need_data = UncountedPicks * max_lines;
      if (!is_np && debit_q.p_valid && debit_q.p_vc == vc) begin
        need_hdr += 1;
        need_data += int'(debit_q.p_lines);
      end
      if (is_np && debit_q.np_valid && debit_q.np_vc == vc) begin
        need_hdr += 1;
        need_data += int'(debit_q.np_lines);
      end
      if ((!is_np && debit_i.p_valid && debit_i.p_vc == vc) ||
          (is_np && debit_i.np_valid && debit_i.np_vc == vc)) begin
        need_hdr += 1;
        need_data += max_lines;
      end
      ded_ok = (int'(avail[CREDIT_TYPE_HDR][idx]) >= need_hdr) &&
          (int'(avail[CREDIT_TYPE_DATA][idx]) >= need_data);
      cap_ok = (int'(borrow_hdr_q[idx]) + need_hdr <= int'(cap_hdr_i)) &&
          (int'(borrow_data_q[idx]) + need_data <= int'(cap_data_i));
      blocked = rq_active_q && (rq_idx_q == CREDIT_IDX_W'(idx));
      if (is_np) begin
        ok_d.np_ok[vc] = up_i && !blocked && (ded_ok || (sh_ok && cap_ok));
      end else begin
        ok_d.p_ok[vc] = up_i && !blocked && (ded_ok || (sh_ok && cap_ok));
      end
    end
  end

  // Take a debit only once the session has lasted two cycles. A pick in the two cycles
  // after the link goes down can still follow an eligible bit of the old session, and
  // after a one-cycle Down its debit would land on the counters of the new one.
  assign debit_next = (session_i && session_hist_q == '1) ? debit_i : '0;

  // Dedicated fit of the next debits
  // We test the counters as they will stand next cycle, after this cycle's limit change
  // and dedicated debit, so the pool choice of a debit comes from a register. The fit
  // matters only for a debit that is taken, so it skips the session gate.
  always_comb begin
    logic [ClassCount-1:0] fits;
    for (int unsigned idx = 0; idx < ClassCount; idx++) begin
      logic [NUM_CREDIT_TYPES-1:0] type_fits;
      logic [2:0] debit_lines, need_lines;
      logic is_np, vc, dedicated;
      is_np = idx[0];
      vc = idx[1];
      if (is_np) begin
        dedicated   = debit_q.np_valid && !np_shared && debit_q.np_vc == vc;
        debit_lines = debit_q.np_lines;
        need_lines  = debit_i.np_lines;
      end else begin
        dedicated   = debit_q.p_valid && !p_shared && debit_q.p_vc == vc;
        debit_lines = debit_q.p_lines;
        need_lines  = debit_i.p_lines;
      end
      for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        logic [2:0] debit, need;
        credit_t kept_diff, updated;
        if (ctype == CREDIT_TYPE_HDR) begin
          debit = {2'b00, dedicated};
          need  = 3'd1;
        end else begin
          debit = dedicated ? debit_lines : 3'd0;
          need  = need_lines;
        end

        // A lowered limit is the consumption plus the kept amount
        kept_diff = gives_up[ctype][idx] ? credit_t'(rq_keep_q) : outstanding[ctype][idx];
        updated   = rx_cu_i.cu_value - (consumed_q[ctype][idx] + credit_t'(debit));

        if (rq_active_q && drain_q == '0 && flit_boundary_i && rq_type_q == ctype[0] &&
            rq_idx_q == CREDIT_IDX_W'(idx)) begin
          type_fits[ctype] = covers(kept_diff, debit, need);
        end else if (cu_limit && cu_type == ctype[0] && cu_idx == CREDIT_IDX_W'(idx)) begin
          type_fits[ctype] = (need == '0) || (!updated[CREDIT_W-1] && updated >= credit_t'(need));
        end else begin
          type_fits[ctype] = covers(outstanding[ctype][idx], debit, need);
        end
      end
      fits[idx] = &type_fits;
    end
    p_fits_d  = fits[{debit_i.p_vc, 1'b0}];
    np_fits_d = fits[{debit_i.np_vc, 1'b1}];
  end

  // Debit, two cycles after the pick
  assign p_idx = {1'b0, debit_q.p_vc, 1'b0};
  assign np_idx = {1'b0, debit_q.np_vc, 1'b1};
  assign p_shared = debit_q.p_valid && !p_fits_q;
  assign np_shared = debit_q.np_valid && !np_fits_q;
  assign pool_d = '{p_shared: p_shared, np_shared: np_shared};

  always_comb begin
    logic pop;
    logic [BorrowPtrW:0] count_left;
    amount_t hdr_added[ClassCount];
    amount_t data_added[ClassCount];
    credit_t delta;

    delta = '0;
    limit_d = limit_q;
    consumed_d = consumed_q;
    seen_d = seen_q;
    borrow_hdr_d = borrow_hdr_q;
    borrow_data_d = borrow_data_q;
    returns_d = returns_q;
    rq_active_d = rq_active_q;
    rq_type_d = rq_type_q;
    rq_idx_d = rq_idx_q;
    rq_id_d = rq_id_q;
    rq_keep_d = rq_keep_q;
    drain_d = drain_q;
    conf_pending_d = conf_pending_q;
    conf_d = conf_q;

    // Consumption
    if (debit_q.p_valid) begin
      if (p_shared) begin
        consumed_d[CREDIT_TYPE_HDR][CREDIT_IDX_SHARED] += 1'b1;
        consumed_d[CREDIT_TYPE_DATA][CREDIT_IDX_SHARED] += credit_t'(debit_q.p_lines);
      end else begin
        consumed_d[CREDIT_TYPE_HDR][p_idx] += 1'b1;
        consumed_d[CREDIT_TYPE_DATA][p_idx] += credit_t'(debit_q.p_lines);
      end
    end
    if (debit_q.np_valid) begin
      if (np_shared) begin
        consumed_d[CREDIT_TYPE_HDR][CREDIT_IDX_SHARED] += 1'b1;
        consumed_d[CREDIT_TYPE_DATA][CREDIT_IDX_SHARED] += credit_t'(debit_q.np_lines);
      end else begin
        consumed_d[CREDIT_TYPE_HDR][np_idx] += 1'b1;
        consumed_d[CREDIT_TYPE_DATA][np_idx] += credit_t'(debit_q.np_lines);
      end
    end

    // Returns of shared headers, matched to the oldest borrow
    pop = (returns_q != '0) && (borrow_count_q != '0);
    if (pop) begin
      returns_d = returns_q - 1'b1;
    end else if (borrow_count_q == '0) begin
      // Growth of the pool, not a return
      returns_d = '0;
    end
    for (int unsigned idx = 0; idx < ClassCount; idx++) begin
      amount_t hdr_left, data_left;
      logic takes;
      hdr_left  = borrow_hdr_q[idx];
      data_left = borrow_data_q[idx];
      if (pop && borrow_fifo_q[borrow_rd_q].idx == 2'(idx)) begin
        hdr_left  = hdr_left - 1'b1;
        data_left = data_left - amount_t'(borrow_fifo_q[borrow_rd_q].lines);
      end
      if (idx[0]) begin
        takes = np_shared && np_idx[1:0] == 2'(idx);
        data_added[idx] = data_left + amount_t'(debit_q.np_lines);
      end else begin
        takes = p_shared && p_idx[1:0] == 2'(idx);
        data_added[idx] = data_left + amount_t'(debit_q.p_lines);
      end
      hdr_added[idx] = hdr_left + 1'b1;
      borrow_hdr_d[idx] = takes ? hdr_added[idx] : hdr_left;
      borrow_data_d[idx] = takes ? data_added[idx] : data_left;
    end
    count_left = borrow_count_q - (BorrowPtrW + 1)'(pop);
    unique case ({p_shared, np_shared})
      2'b00:   borrow_count_d = count_left;
      2'b11:   borrow_count_d = count_left + (BorrowPtrW + 1)'(2);
      default: borrow_count_d = count_left + (BorrowPtrW + 1)'(1);
    endcase

    // Limits from the peer
    if (cu_limit) begin
      if (rx_cu_i.cu_sel == CU_SH_HDR) begin
        delta = rx_cu_i.cu_value - limit_q[CREDIT_TYPE_HDR][CREDIT_IDX_SHARED];
        if (!delta[CREDIT_W-1]) begin
          returns_d = returns_d + delta;
        end
      end
      limit_d[cu_type][cu_idx] = rx_cu_i.cu_value;
      seen_d[rx_cu_i.cu_sel]   = 1'b1;
    end

    // Reclaim request: block the class, let the picks in flight land, then give up at a
    // flit boundary what is not consumed beyond the kept amount
    if (cu_request && !rq_active_q && !conf_pending_q &&
        rx_cu_i.cu_value[11:9] <= CREDIT_IDX_SHARED) begin
      rq_active_d = 1'b1;
      rq_type_d = cu_type;
      rq_idx_d = rx_cu_i.cu_value[11:9];
      rq_id_d = rx_cu_i.cu_value[8];
      rq_keep_d = rx_cu_i.cu_value[RECLAIM_KEEP_W-1:0];
      drain_d = DrainW'(DrainCycles);
    end else if (rq_active_q && drain_q != '0) begin
      drain_d = drain_q - 1'b1;
    end
    if (rq_active_q && drain_q == '0 && flit_boundary_i) begin
      // Giving up all but the kept amount leaves the consumption plus the kept amount as
      // the limit, which keeps the subtractions off the path into the limit registers
      limit_d[rq_type_q][rq_idx_q] = lowered[rq_type_q][rq_idx_q];
      rq_active_d = 1'b0;
      conf_pending_d = 1'b1;
      conf_d.cu_valid = 1'b1;
      conf_d.cu_sel = cu_sel_e'(CU_RECLAIM_CONF | {2'b00, rq_id_q, rq_type_q});
      conf_d.cu_value = {rq_idx_q, limit_d[rq_type_q][rq_idx_q][RECLAIM_LIMIT_W-1:0]};
    end
    if (conf_taken_i) begin
      conf_pending_d = 1'b0;
    end

    // A new session starts from nothing
    if (!session_i) begin
      for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        for (int unsigned idx = 0; idx < CreditSlots; idx++) begin
          limit_d[ctype][idx] = '0;
          consumed_d[ctype][idx] = '0;
        end
      end
      for (int unsigned idx = 0; idx < ClassCount; idx++) begin
        borrow_hdr_d[idx]  = '0;
        borrow_data_d[idx] = '0;
      end
      seen_d = '0;
      returns_d = '0;
      borrow_count_d = '0;
      rq_active_d = 1'b0;
      drain_d = '0;
      conf_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        for (int unsigned idx = 0; idx < CreditSlots; idx++) begin
          limit_q[ctype][idx] <= '0;
          consumed_q[ctype][idx] <= '0;
        end
      end
      for (int unsigned idx = 0; idx < ClassCount; idx++) begin
        borrow_hdr_q[idx]  <= '0;
        borrow_data_q[idx] <= '0;
      end
      seen_q <= '0;
      debit_q <= '0;
      p_fits_q <= 1'b0;
      np_fits_q <= 1'b0;
      session_hist_q <= '0;
      pool_q <= '0;
      ok_q <= '0;
      returns_q <= '0;
      borrow_wr_q <= '0;
      borrow_rd_q <= '0;
      borrow_count_q <= '0;
      rq_active_q <= 1'b0;
      rq_type_q <= 1'b0;
      rq_idx_q <= '0;
      rq_id_q <= 1'b0;
      rq_keep_q <= '0;
      drain_q <= '0;
      conf_pending_q <= 1'b0;
      conf_q <= '0;
    end else begin
      limit_q <= limit_d;
      consumed_q <= consumed_d;
      borrow_hdr_q <= borrow_hdr_d;
      borrow_data_q <= borrow_data_d;
      seen_q <= seen_d;
      debit_q <= debit_next;
      p_fits_q <= p_fits_d;
      np_fits_q <= np_fits_d;
      session_hist_q <= {session_hist_q[0], session_i};
      pool_q <= pool_d;
      ok_q <= ok_d;
      returns_q <= returns_d;
      borrow_count_q <= borrow_count_d;
      rq_active_q <= rq_active_d;
      rq_type_q <= rq_type_d;
      rq_idx_q <= rq_idx_d;
      rq_id_q <= rq_id_d;
      rq_keep_q <= rq_keep_d;
      drain_q <= drain_d;
      conf_pending_q <= conf_pending_d;
      conf_q <= conf_d;
      if (!session_i) begin
        borrow_wr_q <= '0;
        borrow_rd_q <= '0;
      end else begin
        borrow_wr_q <= borrow_wr_q + BorrowPtrW'(p_shared) + BorrowPtrW'(np_shared);
        if ((returns_q != '0) && (borrow_count_q != '0)) begin
          borrow_rd_q <= borrow_rd_q + 1'b1;
        end
      end
    end
  end

  // Borrow order, data only
  always_ff @(posedge clk_i) begin
    if (p_shared) begin
      borrow_fifo_q[borrow_wr_q] <= '{idx: p_idx[1:0], lines: debit_q.p_lines};
    end
    if (np_shared) begin
      borrow_fifo_q[borrow_wr_q+BorrowPtrW'(p_shared)] <= '{
          idx: np_idx[1:0],
          lines: debit_q.np_lines
      };
    end
  end

  assign tx_ok_o = ok_q;
  assign debit_pool_o = pool_q;
  // Offered only during a session, because the pending flag clears a cycle after the
  // session ends and nothing may go out in the first Down cycle
  assign conf_valid_o = conf_pending_q && session_i;
  assign conf_o = conf_q;
  assign credits_ready_o = session_i && (seen_q == '1);

  // Never consume past a limit
  for (genvar ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin : gen_check_type
    for (genvar idx = 0; idx < NUM_CREDIT_IDX; idx++) begin : gen_check_idx
      `FDL_ASSERT(WithinLimit, !outstanding[ctype][idx][CREDIT_W-1])
    end
  end

  // The registered fit matches the counters of the debit's own cycle
  `FDL_ASSERT(
      FitsNow,
      debit_q.p_valid |-> p_fits_q == ((avail[CREDIT_TYPE_HDR][p_idx] != '0) && (avail[CREDIT_TYPE_DATA][p_idx] >= credit_t'(debit_q.p_lines))))
  `FDL_ASSERT(
      NpFitsNow,
      debit_q.np_valid |-> np_fits_q == ((avail[CREDIT_TYPE_HDR][np_idx] != '0) && (avail[CREDIT_TYPE_DATA][np_idx] >= credit_t'(debit_q.np_lines))))

  `FDL_ASSERT(
      SharedCovers,
      (p_shared || np_shared) |-> (int'(avail[CREDIT_TYPE_HDR][CREDIT_IDX_SHARED]) >= int'(p_shared) + int'(np_shared)) && (int'(avail[CREDIT_TYPE_DATA][CREDIT_IDX_SHARED]) >= (p_shared ? int'(debit_q.p_lines) : 0) + (np_shared ? int'(debit_q.np_lines) : 0)))
  `FDL_ASSERT(BorrowRoom, int'(borrow_count_q) <= BORROW_DEPTH)
  `FDL_ASSERT(
      ReclaimLimit,
      rq_active_q && drain_q == '0 && flit_boundary_i && session_i |-> limit_d[rq_type_q][rq_idx_q] == limit_q[rq_type_q][rq_idx_q] - ((avail[rq_type_q][rq_idx_q] > credit_t'(rq_keep_q)) ? avail[rq_type_q][rq_idx_q] - credit_t'(rq_keep_q) : '0))
`ifndef SYNTHESIS
  logic [NUM_VCS-1:0] p_ok_before_q, np_ok_before_q, p_ok_last_q, np_ok_last_q;
  always_ff @(posedge clk_i) begin
    p_ok_last_q <= ok_q.p_ok;
    np_ok_last_q <= ok_q.np_ok;
    p_ok_before_q <= p_ok_last_q;
    np_ok_before_q <= np_ok_last_q;
  end
`endif

  // A pick made at cycle t arrives here at t+1 and was allowed by the bit of cycle t-1
  `FDL_ASSERT(PickNeedsCredit, debit_i.p_valid |-> p_ok_before_q[debit_i.p_vc])
  `FDL_ASSERT(NpPickNeedsCredit, debit_i.np_valid |-> np_ok_before_q[debit_i.np_vc])
  `FDL_ASSERT(LinesInRange,
              debit_i.p_lines <= 3'(P_MAX_LINES) && debit_i.np_lines <= 3'(NP_MAX_LINES))
  `FDL_ASSERT_KNOWN(OkKnown, ok_q)
  `FDL_COVER(SharedUsed, p_shared || np_shared)
  `FDL_COVER(ReclaimGiven, rq_active_q && drain_q == '0 && flit_boundary_i)

endmodule
