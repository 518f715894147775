// Transmit scheduler: ordering queues, picks and the work in flight below them
//
// Every function and VC has four queues in fdl_tx_lists, and fdl_tx_pick picks up to one
// posted or completion queue and one non-posted queue a cycle from registered eligible
// bits. A posted TLP takes the next posted sequence number of its function and VC, and a
// non-posted or completion TLP keeps that number as a ticket, so it leaves only once both
// posted heads have passed it. Here we also count the posted TLPs between pick and packer
// and the TLPs of each function not yet finished downstream, and flag the functions whose
// posted TLPs wait on a VC that has picked no posted TLP for 256 cycles.

`include "fdl_assert.svh"

module fdl_tx_sched
  import fdl_pkg::func_vec_t, fdl_pkg::FUNC_W, fdl_pkg::NUM_VCS, fdl_pkg::txq_class_e;
  import fdl_pkg::TXQ_P_STRICT, fdl_pkg::TXQ_P_RELAXED, fdl_pkg::TXQ_NP, fdl_pkg::TXQ_CPL;
  import fdl_credit_pkg::*;
  import fdl_txq_pkg::*;
#(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned NumFv = 2 * NUM_FUNCTIONS,
    localparam int unsigned NumPcEnq = 3,
    localparam int unsigned NumNpEnq = 2,
    localparam int unsigned NumPDone = 3,
    localparam int unsigned NumFuncDone = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  func_vec_t                    func_in_reset_i,
    input  logic                         link_down_i,
    input  tx_credit_ok_t                tx_ok_i,
    output tx_debit_t                    debit_o,
    // Enqueue into the posted and completion queues
    input  logic                         pc_enq_valid_i   [   NumPcEnq],
    input  logic          [    FV_W-1:0] pc_enq_fv_i      [   NumPcEnq],
    input  txq_class_e                   pc_enq_class_i   [   NumPcEnq],
    input  logic          [PC_PTR_W-1:0] pc_enq_ptr_i     [   NumPcEnq],
    input  logic          [         2:0] pc_enq_lines_i   [   NumPcEnq],
    // Enqueue into the non-posted queues
    input  logic                         np_enq_valid_i   [   NumNpEnq],
    input  logic          [    FV_W-1:0] np_enq_fv_i      [   NumNpEnq],
    input  logic          [NP_PTR_W-1:0] np_enq_ptr_i     [   NumNpEnq],
    input  logic          [         2:0] np_enq_lines_i   [   NumNpEnq],
    // Enqueues of TLPs that a link down met on their way in
    input  logic                         pc_enq_stale_i   [   NumPcEnq],
    input  logic                         np_enq_stale_i   [   NumNpEnq],
    // Room downstream for one more pick
    input  logic                         pc_room_i,
    input  logic                         np_room_i,
    // Heads leaving, one cycle after the pick
    output pc_pop_t                      pc_pop_o,
    output np_pop_t                      np_pop_o,
    output logic                         pc_pop_cut_o,
    // Posted TLPs whose start reached the packer or that were dropped
    input  logic                         p_done_valid_i   [   NumPDone],
    input  logic          [    FV_W-1:0] p_done_fv_i      [   NumPDone],
    // TLPs finished downstream, by function
    input  logic                         func_done_valid_i[NumFuncDone],
    input  logic          [  FUNC_W-1:0] func_done_i      [NumFuncDone],
    output func_vec_t                    func_busy_o,
    output func_vec_t     [ NUM_VCS-1:0] posted_stall_o,
    output func_vec_t     [ NUM_VCS-1:0] posted_listed_o
);

  localparam int unsigned FvIdxW = $clog2(NumFv);
  localparam int unsigned InflightW = 4;
  localparam int unsigned BusyW = 5;
  localparam int unsigned CountW = PC_PTR_W + 1;
  localparam int unsigned BusyFuncW = (NUM_FUNCTIONS > 1) ? $clog2(NUM_FUNCTIONS) : 1;
  localparam int unsigned StallCycles = 256;
  localparam int unsigned WaitW = $clog2(StallCycles);

  // Between the lists and the picks
  logic [TXQ_CLASSES-1:0][NumFv-1:0] nonempty_q, nonempty_next, unlinking, recent;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] added, stale_added;
  order_t [TXQ_CLASSES-1:0][NumFv-1:0] head_seq;
  logic [TXQ_CLASSES-1:0][NumFv-1:0][CountW-1:0] queue_count;
  logic pc_last, np_last;
  logic [PC_PTR_W-1:0] pc_head;
  logic [NP_PTR_W-1:0] np_head;
  order_t pc_head_seq, np_head_seq;
  logic [2:0] pc_head_lines, np_head_lines;
  logic [NUM_FUNCTIONS-1:0] queued;
  txq_pick_t pc_pick_q, np_pick_q;
  logic pc_cut_q;

  // Work in flight below the queues
  logic [InflightW-1:0] inflight_q[NumFv];
  logic [NumFv-1:0] inflight;
  logic [NUM_FUNCTIONS-1:0] busy_count;

  // Built with fewer functions, the upper function bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FvIdxW-1:0] fv_index(logic [FV_W-1:0] fv);
    return fv[FvIdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  fdl_tx_lists #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_lists (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pc_enq_valid_i (pc_enq_valid_i),
      .pc_enq_fv_i    (pc_enq_fv_i),
      .pc_enq_class_i (pc_enq_class_i),
      .pc_enq_ptr_i   (pc_enq_ptr_i),
      .pc_enq_lines_i (pc_enq_lines_i),
      .np_enq_valid_i (np_enq_valid_i),
      .np_enq_fv_i    (np_enq_fv_i),
      .np_enq_ptr_i   (np_enq_ptr_i),
      .np_enq_lines_i (np_enq_lines_i),
      .pc_enq_stale_i (pc_enq_stale_i),
      .np_enq_stale_i (np_enq_stale_i),
      .pc_pick_i      (pc_pick_q),
      .np_pick_i      (np_pick_q),
      .recent_i       (recent),
      .nonempty_o     (nonempty_q),
      .nonempty_next_o(nonempty_next),
      .head_seq_o     (head_seq),
      .count_o        (queue_count),
      .unlinking_o    (unlinking),
      .added_o        (added),
      .stale_added_o  (stale_added),
      .pc_last_o      (pc_last),
      .np_last_o      (np_last),
      .pc_head_o      (pc_head),
      .pc_head_seq_o  (pc_head_seq),
      .pc_head_lines_o(pc_head_lines),
      .np_head_o      (np_head),
      .np_head_seq_o  (np_head_seq),
      .np_head_lines_o(np_head_lines),
      .queued_o       (queued)
  );

  fdl_tx_pick #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .func_in_reset_i(func_in_reset_i),
      .link_down_i    (link_down_i),
      .tx_ok_i        (tx_ok_i),
      .debit_o        (debit_o),
      .nonempty_i     (nonempty_q),
      .nonempty_next_i(nonempty_next),
      .head_seq_i     (head_seq),
      .count_i        (queue_count),
      .unlinking_i    (unlinking),
      .added_i        (added),
      .stale_added_i  (stale_added),
      .pc_last_i      (pc_last),
      .np_last_i      (np_last),
      .pc_head_lines_i(pc_head_lines),
      .np_head_lines_i(np_head_lines),
      .inflight_i     (inflight),
      .pc_room_i      (pc_room_i),
      .np_room_i      (np_room_i),
      .pc_pick_o      (pc_pick_q),
      .np_pick_o      (np_pick_q),
      .pc_cut_o       (pc_cut_q),
      .recent_o       (recent)
  );

  // Heads leaving. A pick made just before a link down is dropped as well.
  assign pc_pop_o = '{
          valid: pc_pick_q.valid,
          ptr: pc_head,
          fv: pc_pick_q.fv,
          qclass: pc_pick_q.qclass,
          purge: pc_pick_q.purge || link_down_i
      };
  assign np_pop_o = '{
          valid: np_pick_q.valid,
          ptr: np_head,
          fv: np_pick_q.fv,
          purge: np_pick_q.purge || link_down_i
      };
  assign pc_pop_cut_o = pc_pick_q.valid && (pc_cut_q || link_down_i);

  // Posted TLPs picked but not yet started at the packer, per function and VC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned fv = 0; fv < NumFv; fv++) begin
        inflight_q[fv] <= '0;
      end
    end else begin
      for (int unsigned fv = 0; fv < NumFv; fv++) begin
        logic [InflightW-1:0] count;
        count = inflight_q[fv];
        if (pc_pick_q.valid && pc_pick_q.qclass != TXQ_CPL && fv_index(
                pc_pick_q.fv
            ) == FvIdxW'(fv)) begin
          count = count + 1'b1;
        end
        for (int unsigned port = 0; port < NumPDone; port++) begin
          if (p_done_valid_i[port] && fv_index(p_done_fv_i[port]) == FvIdxW'(fv)) begin
            count = count - 1'b1;
          end
        end
        inflight_q[fv] <= count;
      end
    end
  end

  for (genvar fv = 0; fv < NumFv; fv++) begin : gen_inflight
    assign inflight[fv] = inflight_q[fv] != '0;
  end

  // Picked TLPs not yet finished, per function
  logic [1:0] busy_inc_valid;
  logic [BusyFuncW-1:0] busy_inc_func[2];
  logic [NumFuncDone-1:0] busy_dec_valid;
  logic [BusyFuncW-1:0] busy_dec_func[NumFuncDone];

  assign busy_inc_valid = {np_pick_q.valid, pc_pick_q.valid};
  assign busy_inc_func  = '{pc_pick_q.fv[BusyFuncW:1], np_pick_q.fv[BusyFuncW:1]};

  for (genvar port = 0; port < NumFuncDone; port++) begin : gen_busy_dec
    assign busy_dec_valid[port] = func_done_valid_i[port];
    assign busy_dec_func[port]  = func_done_i[port][BusyFuncW-1:0];
  end

  fdl_busy_count #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .NUM_INC      (2),
      .NUM_DEC      (NumFuncDone),
      .COUNT_W      (BusyW)
  ) u_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(busy_inc_valid),
      .inc_func_i (busy_inc_func),
      .dec_valid_i(busy_dec_valid),
      .dec_func_i (busy_dec_func),
      .busy_o     (busy_count)
  );

  always_comb begin
    func_busy_o = '0;
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      func_busy_o[func] = queued[func] || busy_count[func];
    end
  end

  // Posted stall. wait_q counts the cycles in a row before this one in which the VC had
  // posted TLPs listed and none was picked, up to 255. The count starts again on an empty VC
  // as well as on a pick, so a write that arrives after a quiet spell is not reported while it
  // waits for the peer's next credit update.
  logic [NUM_VCS-1:0][WaitW-1:0] wait_q;
  logic [NUM_VCS-1:0] posted_listed, posted_picked, stall_now;

  always_comb begin
    posted_listed = '0;
    posted_picked = '0;
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      posted_listed[fv%2] |= nonempty_q[TXQ_P_STRICT][fv] || nonempty_q[TXQ_P_RELAXED][fv];
    end
    if (pc_pick_q.valid && !pc_pick_q.purge && pc_pick_q.qclass != TXQ_CPL) begin
      posted_picked[pc_pick_q.fv[0]] = 1'b1;
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_stall_now
    assign stall_now[vc] = posted_listed[vc] && !posted_picked[vc] && !link_down_i &&
        wait_q[vc] == '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (link_down_i || posted_picked[vc] || !posted_listed[vc]) begin
          wait_q[vc] <= '0;
        end else if (wait_q[vc] != '1) begin
          wait_q[vc] <= wait_q[vc] + 1'b1;
        end
      end
    end
  end

  // Posted TLPs listed per function and VC, and the stalled ones among them
  func_vec_t [NUM_VCS-1:0] fv_listed;

  always_comb begin
    fv_listed = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        fv_listed[vc][func] = nonempty_q[TXQ_P_STRICT][2*func+vc]
            || nonempty_q[TXQ_P_RELAXED][2*func+vc];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_stall_o  <= '0;
      posted_listed_o <= '0;
    end else begin
      posted_listed_o <= fv_listed;
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        posted_stall_o[vc] <= stall_now[vc] ? fv_listed[vc] : '0;
      end
    end
  end

  // Ordering at the pick: no posted TLP of the function and VC earlier than the picked one
  // is still queued, unless the pick drops the TLP
  for (genvar fv = 0; fv < NumFv; fv++) begin : gen_order_check
    logic pc_here, np_here;
    assign pc_here = pc_pick_q.valid && !pc_pick_q.purge && fv_index(pc_pick_q.fv) == fv;
    assign np_here = np_pick_q.valid && !np_pick_q.purge && fv_index(np_pick_q.fv) == fv;
    `FDL_ASSERT(StrictInOrder,
                pc_here && pc_pick_q.qclass == TXQ_P_STRICT &&
                nonempty_q[TXQ_P_RELAXED][fv] |->
                order_precedes(
                    pc_head_seq, head_seq[TXQ_P_RELAXED][fv]
                ))
    `FDL_ASSERT(CplAfterPosted,
                pc_here && pc_pick_q.qclass == TXQ_CPL |->
                (!nonempty_q[TXQ_P_STRICT][fv] ||
                 !order_precedes(
                    head_seq[TXQ_P_STRICT][fv], pc_head_seq
                )) && (!nonempty_q[TXQ_P_RELAXED][fv] || !order_precedes(
                    head_seq[TXQ_P_RELAXED][fv], pc_head_seq
                )))
    `FDL_ASSERT(NpAfterPosted,
                np_here |-> (!nonempty_q[TXQ_P_STRICT][fv] || !order_precedes(
                    head_seq[TXQ_P_STRICT][fv], np_head_seq
                )) && (!nonempty_q[TXQ_P_RELAXED][fv] || !order_precedes(
                    head_seq[TXQ_P_RELAXED][fv], np_head_seq
                )))
    `FDL_ASSERT(InflightBounded, inflight_q[fv] != '1)
  end

endmodule
