// Eligibility and the two pick arbiters of the transmit scheduler
//
// Each queue gets a registered eligible bit that already holds the ordering rules and the
// credit check. One round-robin arbiter picks a posted or completion queue and another a
// non-posted queue, each at most once a cycle. Queues of a function in reset, and the
// entries that a link down left behind, are purged ahead of everything else.

`include "fdl_assert.svh"

module fdl_tx_pick
  import fdl_pkg::func_vec_t, fdl_pkg::txq_class_e;
  import fdl_pkg::TXQ_P_STRICT, fdl_pkg::TXQ_P_RELAXED, fdl_pkg::TXQ_NP, fdl_pkg::TXQ_CPL;
  import fdl_credit_pkg::*;
  import fdl_txq_pkg::*;
#(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned NumFv = 2 * NUM_FUNCTIONS,
    localparam int unsigned CountW = PC_PTR_W + 1,
    localparam int unsigned WaitTickW = 4
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  func_vec_t                                              func_in_reset_i,
    input  logic                                                   link_down_i,
    input  tx_credit_ok_t                                          tx_ok_i,
    output tx_debit_t                                              debit_o,
    // Queue state
    input  logic          [TXQ_CLASSES-1:0][NumFv-1:0]             nonempty_i,
    input  logic          [TXQ_CLASSES-1:0][NumFv-1:0]             nonempty_next_i,
    input  order_t        [TXQ_CLASSES-1:0][NumFv-1:0]             head_seq_i,
    input  logic          [TXQ_CLASSES-1:0][NumFv-1:0][CountW-1:0] count_i,
    input  logic          [TXQ_CLASSES-1:0][NumFv-1:0]             unlinking_i,
    input  logic          [TXQ_CLASSES-1:0][NumFv-1:0]             added_i,
    input  logic          [TXQ_CLASSES-1:0][NumFv-1:0]             stale_added_i,
    input  logic                                                   pc_last_i,
    input  logic                                                   np_last_i,
    input  logic          [            2:0]                        pc_head_lines_i,
    input  logic          [            2:0]                        np_head_lines_i,
    // Posted TLPs picked but not yet at the packer, one bit per function and VC
    input  logic          [      NumFv-1:0]                        inflight_i,
    // Room downstream for one more pick
    input  logic                                                   pc_room_i,
    input  logic                                                   np_room_i,
    // Picks, registered
    output txq_pick_t                                              pc_pick_o,
    output txq_pick_t                                              np_pick_o,
    output logic                                                   pc_cut_o,
    output logic          [TXQ_CLASSES-1:0][NumFv-1:0]             recent_o
);

  localparam int unsigned FvIdxW = $clog2(NumFv);

  logic [TXQ_CLASSES-1:0][NumFv-1:0] elig_d, elig_q;
  logic [NumFv-1:0] purge_d, purge_q;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] cand;
  logic [NumFv-1:0] pc_req, np_req;
  logic [NumFv-1:0] pc_purge_req, np_purge_req;
  logic pc_purging_d, pc_purging_q, np_purging_d, np_purging_q;
  logic pc_take, np_take;
  logic [NumFv-1:0] pc_gnt, np_gnt;
  logic [FvIdxW-1:0] pc_gnt_idx, np_gnt_idx;
  logic pc_gnt_valid, np_gnt_valid;
  logic [1:0] rotate_q;
  txq_class_e pc_class;
  txq_class_e fv_class[NumFv];
  logic [1:0] pc_rotate;
  logic pc_purge, pc_cut;
  logic pc_cut_q;
  logic [NumFv-1:0] stale_pc, np_purge_of;
  logic [NumFv-1:0] hold_d, hold_q;
  logic [NumFv-1:0][1:0] wait_d, wait_q;
  logic [NumFv-1:0] long_wait, np_cand_first, np_reserved;
  logic np_long_any_d, np_long_any_q;
  logic [1:0] reserve_d, reserve_q;
  logic [WaitTickW-1:0] tick_q;
  logic tick;

  // Entries that a link down left in each queue and that are not picked yet. They are the
  // first ones of their queue, so a queue with any has a stale head.
  logic [TXQ_CLASSES-1:0][NumFv-1:0][CountW-1:0] stale_d, stale_q, stale_now;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] taken_d, taken_q;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] stale_head_d, stale_head_q;
  logic link_down_q, stale_load, stale_load_q;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] recent_d, recent_q;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] again_d, again_q;
  txq_pick_t pc_pick_d, pc_pick_q, np_pick_d, np_pick_q;

  // Built with fewer functions, the upper function bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FvIdxW-1:0] fv_index(logic [FV_W-1:0] fv);
    return fv[FvIdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Order and purge eligibility, registered. A queue in either cycle of a pop uses only
  // the emptiness of the queues that can block it, since its new head tag is not known
  // yet. In the first cycle it stays marked nonempty, so its own last-entry check decides.
  always_comb begin
    reserve_d = '0;
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      logic strict_ne, relaxed_ne;
      logic strict_before_relaxed, strict_before_np, relaxed_before_np;
      logic strict_before_cpl, relaxed_before_cpl;
      logic no_inflight, purge, credit, queued_first, waiting;
      logic [TXQ_CLASSES-1:0] ordered, quick, left, popped;
      strict_ne = nonempty_i[TXQ_P_STRICT][fv];
      relaxed_ne = nonempty_i[TXQ_P_RELAXED][fv];
      strict_before_relaxed =
          order_precedes(head_seq_i[TXQ_P_STRICT][fv], head_seq_i[TXQ_P_RELAXED][fv]);
      strict_before_np = order_precedes(head_seq_i[TXQ_P_STRICT][fv], head_seq_i[TXQ_NP][fv]);
      relaxed_before_np = order_precedes(head_seq_i[TXQ_P_RELAXED][fv], head_seq_i[TXQ_NP][fv]);
      strict_before_cpl = order_precedes(head_seq_i[TXQ_P_STRICT][fv], head_seq_i[TXQ_CPL][fv]);
      relaxed_before_cpl = order_precedes(head_seq_i[TXQ_P_RELAXED][fv], head_seq_i[TXQ_CPL][fv]);
      no_inflight = !inflight_i[fv];
      purge = func_in_reset_i[fv/2];

      ordered[TXQ_P_STRICT] = !relaxed_ne || strict_before_relaxed;
      ordered[TXQ_P_RELAXED] = 1'b1;
      ordered[TXQ_NP] = (!strict_ne || !strict_before_np) && (!relaxed_ne || !relaxed_before_np) &&
          no_inflight;
      ordered[TXQ_CPL] = (!strict_ne || !strict_before_cpl) && (!relaxed_ne || !relaxed_before_cpl);
      quick[TXQ_P_STRICT] = !relaxed_ne;
      quick[TXQ_P_RELAXED] = 1'b1;
      quick[TXQ_NP] = !strict_ne && !relaxed_ne && no_inflight;
      quick[TXQ_CPL] = !strict_ne && !relaxed_ne;

      // A non-posted head that has waited three ticks for posted TLPs in flight holds back
      // the posted picks of its function and VC until it is picked. Otherwise a stream of
      // writes keeps the in-flight count above zero and the read never leaves. The hold
      // lapses while the credit bit is clear, since the peer may need the posted TLPs first,
      // but the wait goes on so that the hold comes back with the credits.
      queued_first = nonempty_i[TXQ_NP][fv] && (!strict_ne || !strict_before_np) &&
          (!relaxed_ne || !relaxed_before_np) && !purge && !stale_head_q[TXQ_NP][fv];
      waiting = queued_first && !recent_d[TXQ_NP][fv];
      if (!waiting) begin
        wait_d[fv] = '0;
      end else if (tick && wait_q[fv] != 2'd3) begin
        wait_d[fv] = wait_q[fv] + 1'b1;
      end else begin
        wait_d[fv] = wait_q[fv];
      end
      hold_d[fv] = waiting && tx_ok_i.np_ok[fv[0]] && wait_q[fv] == 2'd3 &&
          (inflight_i[fv] || hold_q[fv]);
      // The reservation leaves out this cycle's grant to keep it off the pick path, so it
      // may outlast a held read by a cycle
      reserve_d[fv[0]] |= queued_first && tx_ok_i.np_ok[fv[0]] && wait_q[fv] == 2'd3 &&
          (inflight_i[fv] || hold_q[fv]);

      for (int unsigned qclass = 0; qclass < TXQ_CLASSES; qclass++) begin
        popped[qclass] = (qclass == 32'(TXQ_NP)) ?
            (np_pick_q.valid && fv_index(np_pick_q.fv) == FvIdxW'(fv)) :
            (pc_pick_q.valid && fv_index(pc_pick_q.fv) == FvIdxW'(fv) &&
             pc_pick_q.qclass == txq_class_e'(qclass));
        if (popped[qclass]) begin
          left[qclass] = (qclass == 32'(TXQ_NP)) ? !np_last_i : !pc_last_i;
        end else begin
          left[qclass] = nonempty_next_i[qclass][fv];
        end
        if (qclass != 32'(TXQ_CPL) && purge) begin
          elig_d[qclass][fv] = left[qclass];
        end else if (popped[qclass] || unlinking_i[qclass][fv]) begin
          elig_d[qclass][fv] = left[qclass] && quick[qclass];
        end else begin
          elig_d[qclass][fv] = nonempty_i[qclass][fv] && ordered[qclass];
        end

        // Credits are registered with the order, so the pick never waits for the credit
        // manager's bits. Its headroom covers the extra cycle.
        case (txq_class_e'(qclass))
          TXQ_NP:  credit = purge || tx_ok_i.np_ok[fv[0]];
          TXQ_CPL: credit = tx_ok_i.cpl_ok;
          default: credit = purge || tx_ok_i.p_ok[fv[0]];
        endcase
        elig_d[qclass][fv] = elig_d[qclass][fv] && credit;

        // Picked this cycle, the queue may go again next cycle if an entry stays behind
        again_d[qclass][fv] = (count_i[qclass][fv] > CountW'(1) + CountW'(recent_q[qclass][fv])) &&
            ((qclass != 32'(TXQ_CPL) && purge) || quick[qclass]);
      end
      purge_d[fv] = purge;
    end
  end

  // Candidates: eligible with credits, and not picked last cycle unless an entry stays
  // behind that pick
  always_comb begin
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      for (int unsigned qclass = 0; qclass < TXQ_CLASSES; qclass++) begin
        cand[qclass][fv] = elig_q[qclass][fv] && (!recent_q[qclass][fv] || again_q[qclass][fv]);
      end
      cand[TXQ_P_STRICT][fv] &= !hold_q[fv];
      cand[TXQ_P_RELAXED][fv] &= !hold_q[fv];
    end
  end

  assign tick = tick_q == '1;

  // Stale counts. The count of unpicked entries comes a cycle late, so the link down is
  // stretched by a cycle to take in the entries that reached the queues in its last cycle.
  // Afterwards only the enqueues that the input stage marks as stale add to the counts.
  assign stale_load = link_down_i || link_down_q;

  // The register holds the count before last cycle's stale pick, which comes off a cycle
  // late. The grant then only selects between two compares, and no subtract follows it.
  // The enqueue bits come late from the lists, so the compares are made on the count without
  // the enqueue and those bits only select between them as well.
  always_comb begin
    for (int unsigned qclass = 0; qclass < TXQ_CLASSES; qclass++) begin
      for (int unsigned fv = 0; fv < NumFv; fv++) begin
        logic [CountW-1:0] queued;
        logic added, nonzero, above_one;
        stale_now[qclass][fv] = stale_q[qclass][fv] - CountW'(taken_q[qclass][fv]);
        if (stale_load) begin
          queued = count_i[qclass][fv] - CountW'(recent_q[qclass][fv]);
          added = added_i[qclass][fv];
        end else begin
          queued = stale_now[qclass][fv];
          added = stale_added_i[qclass][fv];
        end
        nonzero = added || queued != '0;
        above_one = added ? queued != '0 : queued > CountW'(1);
        taken_d[qclass][fv] = recent_d[qclass][fv] && (stale_load || stale_head_q[qclass][fv]);
        stale_d[qclass][fv] = queued + CountW'(added);
        stale_head_d[qclass][fv] = taken_d[qclass][fv] ? above_one : nonzero;
      end
    end
  end

  // A stale head is purged whatever its order and credits. The stale bits are exact in
  // every cycle, so they bypass the registered eligible bits.
  assign stale_pc = stale_head_q[TXQ_P_STRICT] | stale_head_q[TXQ_P_RELAXED] |
      stale_head_q[TXQ_CPL];

  // Purges go first, so a function reset ends in about one pick per queued TLP however busy
  // the other functions are. Whether any purge waits is registered with the eligible bits, so
  // a cycle in which every purge candidate was just picked goes by without a pick. The stale
  // heads go into the same register, which keeps a single flop ahead of the request select,
  // and the cycle after the last stale pick may go by without a pick as well.
  assign pc_purging_d = |((elig_d[TXQ_P_STRICT] | elig_d[TXQ_P_RELAXED]) & purge_d) || |stale_pc;
  assign np_purging_d = |(elig_d[TXQ_NP] & purge_d) || |stale_head_q[TXQ_NP];
  assign pc_purge_req = ((cand[TXQ_P_STRICT] | cand[TXQ_P_RELAXED]) & purge_q) | stale_pc;
  assign np_purge_req = (cand[TXQ_NP] & purge_q) | stale_head_q[TXQ_NP];
  assign pc_req = pc_purging_q ? pc_purge_req :
      (cand[TXQ_P_STRICT] | cand[TXQ_P_RELAXED] | cand[TXQ_CPL] | stale_pc);

  // Reads that waited three ticks go ahead of the others. While one holds back posted picks,
  // the other reads of its VC wait too, so that they cannot use up the credits before the
  // posted lane has drained.
  always_comb begin
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      long_wait[fv] = wait_q[fv] == 2'd3;
      np_reserved[fv] = reserve_q[fv%2] && !long_wait[fv];
    end
  end
  // A read picked last cycle has restarted its wait, so its recent bit needs no check here
  assign np_cand_first = elig_q[TXQ_NP] & long_wait;

  // The flag is last cycle's OR of the long candidates, to keep the grant out of its cone. A
  // new long candidate therefore goes first a cycle late, and the cycle after the last one is
  // picked may go by without a non-posted pick.
  assign np_long_any_d = |np_cand_first;
  assign np_req = np_purging_q ? np_purge_req :
      np_long_any_q ? np_cand_first : ((cand[TXQ_NP] & ~np_reserved) | stale_head_q[TXQ_NP]);
  assign np_purge_of = stale_head_q[TXQ_NP] | purge_q;

  // Room downstream only holds back the grant, so it stays out of the arbiters
  assign pc_take = pc_gnt_valid && pc_room_i;
  assign np_take = np_gnt_valid && np_room_i;

  fdl_rr_arb #(
      .N(NumFv)
  ) u_pc_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pc_req),
      .advance_i  (pc_room_i),
      .gnt_o      (pc_gnt),
      .gnt_idx_o  (pc_gnt_idx),
      .gnt_valid_o(pc_gnt_valid)
  );

  fdl_rr_arb #(
      .N(NumFv)
  ) u_np_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (np_req),
      .advance_i  (np_room_i),
      .gnt_o      (np_gnt),
      .gnt_idx_o  (np_gnt_idx),
      .gnt_valid_o(np_gnt_valid)
  );

  // Queue of each function and VC, rotating over strict, relaxed and completion. The choice
  // is made for every function and VC ahead of the grant, which then only selects it.
  always_comb begin
    logic [1:0] picked, rotate;
    logic purge, cut;
    picked = '0;
    rotate = '0;
    purge  = 1'b0;
    cut    = 1'b0;
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      logic [3:0] class_cand;
      logic found;
      logic [1:0] slot;
      logic posted_ok;
      posted_ok = !pc_purging_q || purge_q[fv];
      class_cand = {
        1'b0,
        stale_head_q[TXQ_CPL][fv] || (!pc_purging_q && cand[TXQ_CPL][fv]),
        stale_head_q[TXQ_P_RELAXED][fv] || (posted_ok && cand[TXQ_P_RELAXED][fv]),
        stale_head_q[TXQ_P_STRICT][fv] || (posted_ok && cand[TXQ_P_STRICT][fv])
      };
      found = 1'b0;
      fv_class[fv] = TXQ_P_STRICT;
      slot = rotate_q;
      for (int unsigned step = 0; step < 3; step++) begin
        if (!found && class_cand[slot]) begin
          found = 1'b1;
          fv_class[fv] = (slot == 2'd2) ? TXQ_CPL : txq_class_e'(slot);
        end
        slot = (slot == 2'd2) ? 2'd0 : slot + 1'b1;
      end
      picked |= {2{pc_gnt[fv]}} & 2'(fv_class[fv]);
      rotate |= {2{pc_gnt[fv]}} & ((fv_class[fv] == TXQ_CPL) ? 2'd0 : 2'(fv_class[fv]) + 2'd1);
      purge |= pc_gnt[fv] && (stale_head_q[fv_class[fv]][fv] ||
                              (fv_class[fv] != TXQ_CPL && purge_q[fv]));
      cut |= pc_gnt[fv] && stale_head_q[fv_class[fv]][fv];
    end
    pc_class  = txq_class_e'(picked);
    pc_rotate = rotate;

    // A pick made while the link is down is dropped, although its eligible bit may come
    // from the cycle before
    pc_purge  = purge || link_down_i;
    pc_cut    = cut || link_down_i;
  end

  // Queues picked this cycle, from the one-hot grants so that no index is decoded
  always_comb begin
    recent_d = '0;
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      recent_d[TXQ_NP][fv] = np_take && np_gnt[fv];
      recent_d[TXQ_P_STRICT][fv] = pc_take && pc_gnt[fv] && fv_class[fv] == TXQ_P_STRICT;
      recent_d[TXQ_P_RELAXED][fv] = pc_take && pc_gnt[fv] && fv_class[fv] == TXQ_P_RELAXED;
      recent_d[TXQ_CPL][fv] = pc_take && pc_gnt[fv] && fv_class[fv] == TXQ_CPL;
    end
  end

  always_comb begin
    pc_pick_d = '0;
    np_pick_d = '0;
    if (pc_take) begin
      pc_pick_d.valid = 1'b1;
      pc_pick_d.fv[FvIdxW-1:0] = pc_gnt_idx;
      pc_pick_d.qclass = pc_class;
      pc_pick_d.purge = pc_purge;
    end
    if (np_take) begin
      np_pick_d.valid = 1'b1;
      np_pick_d.fv[FvIdxW-1:0] = np_gnt_idx;
      np_pick_d.qclass = TXQ_NP;
      np_pick_d.purge = |(np_gnt & np_purge_of) || link_down_i;
    end
  end

  // Debits of the picks made last cycle
  always_comb begin
    debit_o = '0;
    debit_o.p_valid = pc_pick_q.valid && !pc_pick_q.purge && pc_pick_q.qclass != TXQ_CPL &&
        !link_down_i;
    debit_o.p_vc = pc_pick_q.fv[0];
    debit_o.p_lines = pc_head_lines_i;
    debit_o.np_valid = np_pick_q.valid && !np_pick_q.purge && !link_down_i;
    debit_o.np_vc = np_pick_q.fv[0];
    debit_o.np_lines = np_head_lines_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q <= '0;
      again_q <= '0;
      purge_q <= '0;
      pc_purging_q <= 1'b0;
      np_purging_q <= 1'b0;
      pc_pick_q <= '0;
      pc_cut_q <= 1'b0;
      np_pick_q <= '0;
      rotate_q <= '0;
      recent_q <= '0;
      hold_q <= '0;
      reserve_q <= '0;
      np_long_any_q <= 1'b0;
      wait_q <= '0;
      tick_q <= '0;
      stale_q <= '0;
      taken_q <= '0;
      stale_head_q <= '0;
      link_down_q <= 1'b0;
      stale_load_q <= 1'b0;
    end else begin
      again_q <= again_d;
      elig_q <= elig_d;
      purge_q <= purge_d;
      pc_purging_q <= pc_purging_d;
      np_purging_q <= np_purging_d;
      pc_pick_q <= pc_pick_d;
      pc_cut_q <= pc_take && pc_cut;
      recent_q <= recent_d;
      hold_q <= hold_d;
      reserve_q <= reserve_d;
      np_long_any_q <= np_long_any_d;
      wait_q <= wait_d;
      tick_q <= tick_q + 1'b1;
      stale_q <= stale_d;
      taken_q <= taken_d;
      stale_head_q <= stale_head_d;
      link_down_q <= link_down_i;
      stale_load_q <= stale_load;
      np_pick_q <= np_pick_d;
      if (pc_take) begin
        rotate_q <= pc_rotate;
      end
    end
  end

  assign pc_pick_o = pc_pick_q;
  assign np_pick_o = np_pick_q;
  assign pc_cut_o  = pc_cut_q;
  assign recent_o  = recent_q;

  `FDL_ASSERT(NpPickIsNp, !np_pick_q.valid || np_pick_q.qclass == TXQ_NP)
  `FDL_ASSERT(PcPickNotNp, !pc_pick_q.valid || pc_pick_q.qclass != TXQ_NP)
  `FDL_ASSERT(NpGrantMatches, !np_gnt_valid || np_gnt[np_gnt_idx])
  `FDL_ASSERT(
      RecentIsPick,
      recent_q == ({TXQ_CLASSES * NumFv{1'b0}} | ((TXQ_CLASSES * NumFv)'(pc_pick_q.valid) << (32'(pc_pick_q.qclass) * NumFv + 32'(fv_index(
      pc_pick_q.fv
      )))) | ((TXQ_CLASSES * NumFv)'(np_pick_q.valid) << (32'(TXQ_NP) * NumFv + 32'(fv_index(
      np_pick_q.fv))))))
  `FDL_ASSERT(PcClassCandidate,
              pc_gnt_valid |-> cand[pc_class][pc_gnt_idx] || stale_head_q[pc_class][pc_gnt_idx])

  // A function reset purge request wins the arbiter whenever one exists, so a posted pick
  // of a function in reset is always a purge
  `FDL_ASSERT(
      PcPurgeOfGrant,
      pc_take |-> pc_pick_d.purge == (stale_head_q[pc_class][pc_gnt_idx] || link_down_i || (pc_class != TXQ_CPL && purge_q[pc_gnt_idx])))
  `FDL_ASSERT(
      NpPurgeOfGrant,
      np_take |-> np_pick_d.purge == (stale_head_q[TXQ_NP][np_gnt_idx] || link_down_i || purge_q[np_gnt_idx]))
  `FDL_ASSERT(HeldNotPicked,
              pc_take && pc_class != TXQ_CPL && hold_q[pc_gnt_idx] |-> pc_pick_d.purge)
  for (genvar qclass = 0; qclass < TXQ_CLASSES; qclass++) begin : gen_stale_check
    for (genvar fv = 0; fv < NumFv; fv++) begin : gen_queue
      `FDL_ASSERT(StaleFlag, stale_head_q[qclass][fv] == (stale_now[qclass][fv] != '0))
      `FDL_ASSERT(StaleWithinCount,
                  stale_now[qclass][fv] <= count_i[qclass][fv] - CountW'(recent_q[qclass][fv]))
      // After a load every unpicked entry is stale, none more and none fewer
      `FDL_ASSERT(StaleLoadExact,
                  stale_load_q |->
                  stale_now[qclass][fv] == count_i[qclass][fv] - CountW'(recent_q[qclass][fv]))
      // A stale_head_q enqueue lands only behind stale_head_q entries, so those stay at the head
      `FDL_ASSERT(StaleAtHead,
                  stale_added_i[qclass][fv] && !stale_load |->
                  stale_now[qclass][fv] == count_i[qclass][fv] - CountW'(recent_q[qclass][fv]))
    end
  end
  `FDL_COVER(StalePurgeAfterLinkDown, pc_take && pc_cut && !link_down_i)
  `FDL_ASSERT(LongWaitNotRecent, (long_wait & recent_q[TXQ_NP]) == '0)
  `FDL_ASSERT(LongAnyMatches, np_long_any_q == $past(np_cand_first != '0))
  `FDL_ASSERT(HeldReadWins, np_take && !np_purging_q && np_long_any_q |-> |(np_gnt & long_wait))
  for (genvar fv = 0; fv < NumFv; fv++) begin : gen_hold_check
    // Posted TLPs may pass a read that has no credits, so the hold needs the credit bit
    `FDL_ASSERT(HoldNeedsCredit, hold_q[fv] |-> $past(tx_ok_i.np_ok[fv%2]))
  end
  `FDL_COVER(PostedHeldForRead, |hold_q)
  `FDL_COVER(HeldReadBeatsRival, np_take && np_long_any_q && (cand[TXQ_NP] & ~long_wait) != '0)
  `FDL_COVER(TwoPicks, pc_pick_q.valid && np_pick_q.valid)

endmodule
