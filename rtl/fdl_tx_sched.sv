// Ordering queues and the two pick arbiters of the transmit path
//
// The four queues of every function and VC are linked lists whose heads, tails and head
// order tags sit in flops. A posted TLP takes the next posted sequence number of its
// function and VC, and a non-posted or completion TLP keeps that number as a ticket, so it
// leaves only once both posted heads have passed it. Two arbiters pick from registered
// eligible bits that already hold the credit check. Enqueues are registered on entry, and a
// pop reads the head pointer in its first cycle and the link memory in its second. A queue
// picked again in the next cycle takes its pointer from that link read, so one queue can be
// picked on every cycle.

`include "fdl_assert.svh"

module fdl_tx_sched
  import fdl_pkg::func_vec_t, fdl_pkg::FUNC_W, fdl_pkg::txq_class_e;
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
    // Room downstream for one more pick
    input  logic                         pc_room_i,
    input  logic                         np_room_i,
    // Heads leaving, one cycle after the pick
    output pc_pop_t                      pc_pop_o,
    output np_pop_t                      np_pop_o,
    // Posted TLPs whose start reached the packer or that were dropped
    input  logic                         p_done_valid_i   [   NumPDone],
    input  logic          [    FV_W-1:0] p_done_fv_i      [   NumPDone],
    // TLPs finished downstream, by function
    input  logic                         func_done_valid_i[NumFuncDone],
    input  logic          [  FUNC_W-1:0] func_done_i      [NumFuncDone],
    output func_vec_t                    func_busy_o
);

  localparam int unsigned NumClasses = 4;
  localparam int unsigned FvIdxW = $clog2(NumFv);
  localparam int unsigned InflightW = 4;
  localparam int unsigned BusyW = 5;
  localparam int unsigned CountW = PC_PTR_W + 1;
  localparam int unsigned BusyFuncW = (NUM_FUNCTIONS > 1) ? $clog2(NUM_FUNCTIONS) : 1;
  localparam int unsigned PcBankDepth = PC_ENTRIES / PC_BANKS;
  localparam int unsigned NpBankDepth = NP_ENTRIES / NP_BANKS;
  localparam int unsigned PcBankW = $clog2(PC_BANKS);
  localparam int unsigned NpBankW = $clog2(NP_BANKS);

  typedef logic [ORDER_W-1:0] order_t;
  typedef logic [PC_PTR_W-1:0] ptr_t;

  typedef struct packed {
    ptr_t       ptr;
    order_t     seq;
    logic [2:0] lines;
  } link_t;

  typedef struct packed {
    logic            valid;
    logic [FV_W-1:0] fv;
    txq_class_e      qclass;
    logic            purge;
  } pick_t;

  typedef struct packed {
    logic  we;
    ptr_t  addr;
    link_t data;
  } link_wr_t;

  typedef struct packed {
    logic              valid;
    logic [FvIdxW-1:0] fv;
    txq_class_e        qclass;
    ptr_t              ptr;
    logic [2:0]        lines;
  } enq_t;

  // Second cycle of a pop: the old head and whether it was the last entry
  typedef struct packed {
    logic              valid;
    logic [FvIdxW-1:0] fv;
    txq_class_e        qclass;
    ptr_t              head;
    logic              last;
  } unlink_t;

  typedef struct packed {
    logic              valid;
    logic [FvIdxW-1:0] fv;
    ptr_t              head;
    logic              last;
  } np_unlink_t;

  // Queue heads and tails
  logic [NumClasses-1:0][NumFv-1:0] nonempty_d, nonempty_q;
  ptr_t [NumClasses-1:0][NumFv-1:0] head_d, head_q;
  ptr_t [NumClasses-1:0][NumFv-1:0] tail_d, tail_q;
  order_t [NumClasses-1:0][NumFv-1:0] head_seq_d, head_seq_q;
  logic [NumClasses-1:0][NumFv-1:0][2:0] head_lines_d, head_lines_q;
  order_t p_seq_d[NumFv], p_seq_q[NumFv];

  // Entries not picked before last cycle, per queue. The pick of last cycle is taken off a
  // cycle late, from its register, to keep the counter adders out of the pick path.
  logic [NumClasses-1:0][NumFv-1:0][CountW-1:0] count_d, count_q;
  logic [NumClasses-1:0][NumFv-1:0] count_one;

  // Links, one array per memory bank; entry i holds the successor of entry i
  link_t pc_link_rd[PC_BANKS];
  link_t np_link_rd[NP_BANKS];
  ptr_t pc_head;
  logic [NP_PTR_W-1:0] np_head;
  logic pc_link_we[NumPcEnq];
  ptr_t pc_link_addr[NumPcEnq];
  link_t pc_link_data[NumPcEnq];
  logic np_link_we[NumNpEnq];
  ptr_t np_link_addr[NumNpEnq];
  link_t np_link_data[NumNpEnq];

  // Link writes land a cycle late, and the unlink reads them through a bypass meanwhile
  link_wr_t pc_link_wr_q[NumPcEnq];
  link_wr_t np_link_wr_q[NumNpEnq];
  link_t pc_link_next, np_link_next;

  // Eligibility
  logic [NumClasses-1:0][NumFv-1:0] elig_d, elig_q;
  logic [NumFv-1:0] purge_d, purge_q;
  logic [NumClasses-1:0][NumFv-1:0] cand;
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
  logic pc_purge;
  logic [NumClasses-1:0][NumFv-1:0] recent_d, recent_q;
  logic [NumClasses-1:0][NumFv-1:0] again_d, again_q;

  pick_t pc_pick_d, pc_pick_q, np_pick_d, np_pick_q;

  // Registered enqueues and the pop pipeline
  enq_t pc_enq_q[NumPcEnq];
  enq_t np_enq_q[NumNpEnq];
  logic pc_enq_hit, np_enq_hit;
  logic pc_last, np_last;
  logic pc_again, np_again;
  link_t pc_pick_entry, np_pick_entry;
  unlink_t pc_unlink_d, pc_unlink_q;
  np_unlink_t np_unlink_d, np_unlink_q;

  // Work in flight below the queues
  logic [InflightW-1:0] inflight_q[NumFv];
  logic [NUM_FUNCTIONS-1:0] busy_count;

  function automatic logic precedes(order_t first, order_t second);
    order_t diff;
    diff = first - second;
    return diff[ORDER_W-1];
  endfunction

  // Built with fewer functions, the upper function bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FvIdxW-1:0] fv_index(logic [FV_W-1:0] fv);
    return fv[FvIdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Enqueue registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_enq_q <= '{default: enq_t'('0)};
      np_enq_q <= '{default: enq_t'('0)};
    end else begin
      for (int unsigned port = 0; port < NumPcEnq; port++) begin
        pc_enq_q[port] <= '{
            valid: pc_enq_valid_i[port],
            fv: fv_index(pc_enq_fv_i[port]),
            qclass: pc_enq_class_i[port],
            ptr: pc_enq_ptr_i[port],
            lines: pc_enq_lines_i[port]
        };
      end
      for (int unsigned port = 0; port < NumNpEnq; port++) begin
        np_enq_q[port] <= '{
            valid: np_enq_valid_i[port],
            fv: fv_index(np_enq_fv_i[port]),
            qclass: TXQ_NP,
            ptr: ptr_t'(np_enq_ptr_i[port]),
            lines: np_enq_lines_i[port]
        };
      end
    end
  end

  // Heads of the queues picked last cycle. A queue picked twice in a row has its old head
  // in the unlink stage, so the new head is the link read there. The popped entry is the
  // last one when no unpicked entry is counted and no enqueue links behind it this cycle.
  assign pc_again = pc_pick_q.valid && pc_unlink_q.valid && pc_unlink_q.fv == fv_index(
      pc_pick_q.fv
  ) && pc_unlink_q.qclass == pc_pick_q.qclass;
  assign np_again = np_pick_q.valid && np_unlink_q.valid && np_unlink_q.fv == fv_index(
      np_pick_q.fv
  );

  always_comb begin
    pc_pick_entry = '{
        ptr: head_q[pc_pick_q.qclass][fv_index(pc_pick_q.fv)],
        seq: head_seq_q[pc_pick_q.qclass][fv_index(pc_pick_q.fv)],
        lines: head_lines_q[pc_pick_q.qclass][fv_index(pc_pick_q.fv)]
    };
    if (pc_again) begin
      pc_pick_entry = pc_link_next;
    end
    np_pick_entry = '{
        ptr: head_q[TXQ_NP][fv_index(np_pick_q.fv)],
        seq: head_seq_q[TXQ_NP][fv_index(np_pick_q.fv)],
        lines: head_lines_q[TXQ_NP][fv_index(np_pick_q.fv)]
    };
    if (np_again) begin
      np_pick_entry = np_link_next;
    end
  end

  assign pc_head = pc_pick_entry.ptr;
  assign np_head = NP_PTR_W'(np_pick_entry.ptr);

  always_comb begin
    pc_enq_hit = 1'b0;
    for (int unsigned port = 0; port < NumPcEnq; port++) begin
      pc_enq_hit |= pc_enq_q[port].valid && pc_enq_q[port].fv == fv_index(pc_pick_q.fv) &&
          pc_enq_q[port].qclass == pc_pick_q.qclass;
    end
    np_enq_hit = 1'b0;
    for (int unsigned port = 0; port < NumNpEnq; port++) begin
      np_enq_hit |= np_enq_q[port].valid && np_enq_q[port].fv == fv_index(np_pick_q.fv);
    end
  end

  assign pc_last = count_one[pc_pick_q.qclass][fv_index(pc_pick_q.fv)] && !pc_enq_hit;
  assign np_last = count_one[TXQ_NP][fv_index(np_pick_q.fv)] && !np_enq_hit;

  assign pc_unlink_d = '{
          valid: pc_pick_q.valid,
          fv: fv_index(pc_pick_q.fv),
          qclass: pc_pick_q.qclass,
          head: pc_head,
          last: pc_last
      };
  assign np_unlink_d = '{
          valid: np_pick_q.valid,
          fv: fv_index(np_pick_q.fv),
          head: ptr_t'(np_head),
          last: np_last
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_unlink_q <= '0;
      np_unlink_q <= '0;
    end else begin
      pc_unlink_q <= pc_unlink_d;
      np_unlink_q <= np_unlink_d;
    end
  end

  assign pc_pop_o = '{
          valid: pc_pick_q.valid,
          ptr: pc_head,
          fv: pc_pick_q.fv,
          qclass: pc_pick_q.qclass,
          purge: pc_pick_q.purge
      };
  assign np_pop_o = '{
          valid: np_pick_q.valid,
          ptr: np_head,
          fv: np_pick_q.fv,
          purge: np_pick_q.purge
      };

  // Queue updates: unlinks first, then enqueues. An unlink that moves a head and an
  // enqueue that sets one never meet on the same queue.
  always_comb begin
    logic [FvIdxW-1:0] fv;
    link_t pc_next, np_next;
    txq_class_e qclass;
    order_t seq;
    logic popped_last;

    nonempty_d = nonempty_q;
    head_d = head_q;
    tail_d = tail_q;
    head_seq_d = head_seq_q;
    head_lines_d = head_lines_q;
    p_seq_d = p_seq_q;
    pc_link_we = '{default: 1'b0};
    pc_link_addr = '{default: '0};
    pc_link_data = '{default: '0};
    np_link_we = '{default: 1'b0};
    np_link_addr = '{default: '0};
    np_link_data = '{default: '0};

    pc_next = pc_link_next;
    if (pc_unlink_q.valid) begin
      if (pc_unlink_q.last) begin
        nonempty_d[pc_unlink_q.qclass][pc_unlink_q.fv] = 1'b0;
      end else begin
        head_d[pc_unlink_q.qclass][pc_unlink_q.fv] = pc_next.ptr;
        head_seq_d[pc_unlink_q.qclass][pc_unlink_q.fv] = pc_next.seq;
        head_lines_d[pc_unlink_q.qclass][pc_unlink_q.fv] = pc_next.lines;
      end
    end

    np_next = np_link_next;
    if (np_unlink_q.valid) begin
      if (np_unlink_q.last) begin
        nonempty_d[TXQ_NP][np_unlink_q.fv] = 1'b0;
      end else begin
        head_d[TXQ_NP][np_unlink_q.fv] = np_next.ptr;
        head_seq_d[TXQ_NP][np_unlink_q.fv] = np_next.seq;
        head_lines_d[TXQ_NP][np_unlink_q.fv] = np_next.lines;
      end
    end

    for (int unsigned port = 0; port < NumPcEnq; port++) begin
      fv = pc_enq_q[port].fv;
      qclass = pc_enq_q[port].qclass;
      seq = p_seq_q[fv];
      popped_last = pc_unlink_q.valid && pc_unlink_q.last && pc_unlink_q.fv == fv &&
          pc_unlink_q.qclass == qclass;
      pc_link_addr[port] = tail_q[qclass][fv];
      pc_link_data[port] = '{ptr: pc_enq_q[port].ptr, seq: seq, lines: pc_enq_q[port].lines};
      if (pc_enq_q[port].valid) begin
        if (qclass == TXQ_P_STRICT || qclass == TXQ_P_RELAXED) begin
          p_seq_d[fv] = p_seq_q[fv] + 1'b1;
        end
        pc_link_we[port] = nonempty_q[qclass][fv] && !popped_last;
      end
    end

    for (int unsigned port = 0; port < NumNpEnq; port++) begin
      fv = np_enq_q[port].fv;
      popped_last = np_unlink_q.valid && np_unlink_q.last && np_unlink_q.fv == fv;
      np_link_addr[port] = tail_q[TXQ_NP][fv];
      np_link_data[port] = '{
          ptr: np_enq_q[port].ptr,
          seq: p_seq_q[fv],
          lines: np_enq_q[port].lines
      };
      if (np_enq_q[port].valid) begin
        np_link_we[port] = nonempty_q[TXQ_NP][fv] && !popped_last;
      end
    end

    // Heads and tails set by enqueues, decided per queue from its own state so that no
    // emptiness is read through the wide index mux first
    for (int unsigned entry_class = 0; entry_class < NumClasses; entry_class++) begin
      for (int unsigned queue = 0; queue < NumFv; queue++) begin
        logic pc_last_here, np_last_here;
        pc_last_here = pc_unlink_q.valid && pc_unlink_q.last &&
            pc_unlink_q.fv == FvIdxW'(queue) && pc_unlink_q.qclass == txq_class_e'(entry_class);
        np_last_here = np_unlink_q.valid && np_unlink_q.last &&
            np_unlink_q.fv == FvIdxW'(queue) && entry_class == 32'(TXQ_NP);
        for (int unsigned port = 0; port < NumPcEnq; port++) begin
          if (pc_enq_q[port].valid && pc_enq_q[port].fv == FvIdxW'(queue) &&
              pc_enq_q[port].qclass == txq_class_e'(entry_class)) begin
            if (!nonempty_q[entry_class][queue] || pc_last_here) begin
              nonempty_d[entry_class][queue] = 1'b1;
              head_d[entry_class][queue] = pc_enq_q[port].ptr;
              head_seq_d[entry_class][queue] = p_seq_q[queue];
              head_lines_d[entry_class][queue] = pc_enq_q[port].lines;
            end
            tail_d[entry_class][queue] = pc_enq_q[port].ptr;
          end
        end
        for (int unsigned port = 0; port < NumNpEnq; port++) begin
          if (np_enq_q[port].valid && np_enq_q[port].fv == FvIdxW'(queue) &&
              entry_class == 32'(TXQ_NP)) begin
            if (!nonempty_q[entry_class][queue] || np_last_here) begin
              nonempty_d[entry_class][queue] = 1'b1;
              head_d[entry_class][queue] = np_enq_q[port].ptr;
              head_seq_d[entry_class][queue] = p_seq_q[queue];
              head_lines_d[entry_class][queue] = np_enq_q[port].lines;
            end
            tail_d[entry_class][queue] = np_enq_q[port].ptr;
          end
        end
      end
    end
  end

  // Order and purge eligibility, registered. A queue in either cycle of a pop uses only
  // the emptiness of the queues that can block it, since its new head tag is not known
  // yet. In the first cycle it stays marked nonempty, so its own last-entry check decides.
  always_comb begin
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      logic strict_ne, relaxed_ne;
      logic strict_before_relaxed, strict_before_np, relaxed_before_np;
      logic strict_before_cpl, relaxed_before_cpl;
      logic no_inflight, purge, credit;
      logic [NumClasses-1:0] ordered, quick, left, popped, unlinked;
      strict_ne = nonempty_q[TXQ_P_STRICT][fv];
      relaxed_ne = nonempty_q[TXQ_P_RELAXED][fv];
      strict_before_relaxed = precedes(head_seq_q[TXQ_P_STRICT][fv], head_seq_q[TXQ_P_RELAXED][fv]);
      strict_before_np = precedes(head_seq_q[TXQ_P_STRICT][fv], head_seq_q[TXQ_NP][fv]);
      relaxed_before_np = precedes(head_seq_q[TXQ_P_RELAXED][fv], head_seq_q[TXQ_NP][fv]);
      strict_before_cpl = precedes(head_seq_q[TXQ_P_STRICT][fv], head_seq_q[TXQ_CPL][fv]);
      relaxed_before_cpl = precedes(head_seq_q[TXQ_P_RELAXED][fv], head_seq_q[TXQ_CPL][fv]);
      no_inflight = (inflight_q[fv] == '0);
      purge = func_in_reset_i[fv/2] || link_down_i;

      ordered[TXQ_P_STRICT] = !relaxed_ne || strict_before_relaxed;
      ordered[TXQ_P_RELAXED] = 1'b1;
      ordered[TXQ_NP] = (!strict_ne || !strict_before_np) && (!relaxed_ne || !relaxed_before_np) &&
          no_inflight;
      ordered[TXQ_CPL] = (!strict_ne || !strict_before_cpl) && (!relaxed_ne || !relaxed_before_cpl);
      quick[TXQ_P_STRICT] = !relaxed_ne;
      quick[TXQ_P_RELAXED] = 1'b1;
      quick[TXQ_NP] = !strict_ne && !relaxed_ne && no_inflight;
      quick[TXQ_CPL] = !strict_ne && !relaxed_ne;

      for (int unsigned qclass = 0; qclass < NumClasses; qclass++) begin
        popped[qclass] = (qclass == 32'(TXQ_NP)) ?
            (np_pick_q.valid && fv_index(np_pick_q.fv) == FvIdxW'(fv)) :
            (pc_pick_q.valid && fv_index(pc_pick_q.fv) == FvIdxW'(fv) &&
             pc_pick_q.qclass == txq_class_e'(qclass));
        unlinked[qclass] = (qclass == 32'(TXQ_NP)) ?
            (np_unlink_q.valid && np_unlink_q.fv == FvIdxW'(fv)) :
            (pc_unlink_q.valid && pc_unlink_q.fv == FvIdxW'(fv) &&
             pc_unlink_q.qclass == txq_class_e'(qclass));
        if (popped[qclass]) begin
          left[qclass] = (qclass == 32'(TXQ_NP)) ? !np_last : !pc_last;
        end else begin
          left[qclass] = nonempty_d[qclass][fv];
        end
        if (qclass == 32'(TXQ_CPL) ? link_down_i : purge) begin
          elig_d[qclass][fv] = left[qclass];
        end else if (popped[qclass] || unlinked[qclass]) begin
          elig_d[qclass][fv] = left[qclass] && quick[qclass];
        end else begin
          elig_d[qclass][fv] = nonempty_q[qclass][fv] && ordered[qclass];
        end

        // Credits are registered with the order, so the pick never waits for the credit
        // manager's bits. Its headroom covers the extra cycle.
        case (txq_class_e'(qclass))
          TXQ_NP:  credit = purge || tx_ok_i.np_ok[fv[0]];
          TXQ_CPL: credit = link_down_i || tx_ok_i.cpl_ok;
          default: credit = purge || tx_ok_i.p_ok[fv[0]];
        endcase
        elig_d[qclass][fv] = elig_d[qclass][fv] && credit;

        // Picked this cycle, the queue may go again next cycle if an entry stays behind
        again_d[qclass][fv] = (count_q[qclass][fv] > CountW'(1) + CountW'(recent_q[qclass][fv])) &&
            ((qclass == 32'(TXQ_CPL) ? link_down_i : purge) || quick[qclass]);
      end
      purge_d[fv] = purge;
    end
  end

  // Entries not yet picked: enqueues add and picks take away
  always_comb begin
    count_d = count_q;
    for (int unsigned qclass = 0; qclass < NumClasses; qclass++) begin
      for (int unsigned fv = 0; fv < NumFv; fv++) begin
        logic added;
        added = 1'b0;
        for (int unsigned port = 0; port < NumPcEnq; port++) begin
          added |= pc_enq_q[port].valid && pc_enq_q[port].fv == FvIdxW'(fv) &&
              pc_enq_q[port].qclass == txq_class_e'(qclass);
        end
        for (int unsigned port = 0; port < NumNpEnq; port++) begin
          added |= np_enq_q[port].valid && np_enq_q[port].fv == FvIdxW'(fv) &&
              qclass == 32'(TXQ_NP);
        end
        count_d[qclass][fv] = count_q[qclass][fv] + CountW'(added) - CountW'(recent_q[qclass][fv]);
        count_one[qclass][fv] = (count_q[qclass][fv] == CountW'(1));
      end
    end
  end

  // Candidates: eligible with credits, and not picked last cycle unless an entry stays
  // behind that pick
  always_comb begin
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      for (int unsigned qclass = 0; qclass < NumClasses; qclass++) begin
        cand[qclass][fv] = elig_q[qclass][fv] && (!recent_q[qclass][fv] || again_q[qclass][fv]);
      end
    end
  end

  // Purges go first, so a function reset ends in about one pick per queued TLP however busy
  // the other functions are. Whether any purge waits is registered with the eligible bits, so
  // a cycle in which every purge candidate was just picked goes by without a pick.
  assign pc_purging_d = |((elig_d[TXQ_P_STRICT] | elig_d[TXQ_P_RELAXED]) & purge_d);
  assign np_purging_d = |(elig_d[TXQ_NP] & purge_d);
  assign pc_purge_req = (cand[TXQ_P_STRICT] | cand[TXQ_P_RELAXED]) & purge_q;
  assign np_purge_req = cand[TXQ_NP] & purge_q;
  assign pc_req = pc_purging_q ? pc_purge_req :
      (cand[TXQ_P_STRICT] | cand[TXQ_P_RELAXED] | cand[TXQ_CPL]);
  assign np_req = np_purging_q ? np_purge_req : cand[TXQ_NP];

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
    logic purge;
    picked = '0;
    rotate = '0;
    purge  = 1'b0;
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      logic [3:0] class_cand;
      logic found;
      logic [1:0] slot;
      class_cand = {
        1'b0, !pc_purging_q && cand[TXQ_CPL][fv], cand[TXQ_P_RELAXED][fv], cand[TXQ_P_STRICT][fv]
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
      purge |= pc_gnt[fv] && ((fv_class[fv] == TXQ_CPL) ? link_down_i : pc_purging_q);
    end
    pc_class  = txq_class_e'(picked);
    pc_rotate = rotate;
    pc_purge  = purge;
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
      np_pick_d.purge = np_purging_q;
    end
  end

  // Debits of the picks made last cycle
  always_comb begin
    debit_o = '0;
    debit_o.p_valid = pc_pick_q.valid && !pc_pick_q.purge && pc_pick_q.qclass != TXQ_CPL;
    debit_o.p_vc = pc_pick_q.fv[0];
    debit_o.p_lines = pc_pick_entry.lines;
    debit_o.np_valid = np_pick_q.valid && !np_pick_q.purge;
    debit_o.np_vc = np_pick_q.fv[0];
    debit_o.np_lines = np_pick_entry.lines;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      elig_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      head_seq_q <= '0;
      head_lines_q <= '0;
      count_q <= '0;
      again_q <= '0;
      for (int unsigned fv = 0; fv < NumFv; fv++) begin
        p_seq_q[fv] <= '0;
      end
      purge_q <= '0;
      pc_purging_q <= 1'b0;
      np_purging_q <= 1'b0;
      pc_pick_q <= '0;
      np_pick_q <= '0;
      rotate_q <= '0;
      recent_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
      head_q <= head_d;
      tail_q <= tail_d;
      head_seq_q <= head_seq_d;
      head_lines_q <= head_lines_d;
      count_q <= count_d;
      again_q <= again_d;
      p_seq_q <= p_seq_d;
      elig_q <= elig_d;
      purge_q <= purge_d;
      pc_purging_q <= pc_purging_d;
      np_purging_q <= np_purging_d;
      pc_pick_q <= pc_pick_d;
      recent_q <= recent_d;
      np_pick_q <= np_pick_d;
      if (pc_take) begin
        rotate_q <= pc_rotate;
      end
    end
  end

  // Delayed link writes and the bypass to the unlink
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_link_wr_q <= '{default: '0};
      np_link_wr_q <= '{default: '0};
    end else begin
      for (int unsigned port = 0; port < NumPcEnq; port++) begin
        pc_link_wr_q[port] <= '{
            we: pc_link_we[port],
            addr: pc_link_addr[port],
            data: pc_link_data[port]
        };
      end
      for (int unsigned port = 0; port < NumNpEnq; port++) begin
        np_link_wr_q[port] <= '{
            we: np_link_we[port],
            addr: np_link_addr[port],
            data: np_link_data[port]
        };
      end
    end
  end

  always_comb begin
    pc_link_next = pc_link_rd[pc_unlink_q.head[PC_PTR_W-1-:PcBankW]];
    for (int unsigned port = 0; port < NumPcEnq; port++) begin
      if (pc_link_wr_q[port].we && pc_link_wr_q[port].addr == pc_unlink_q.head) begin
        pc_link_next = pc_link_wr_q[port].data;
      end
    end
    np_link_next = np_link_rd[np_unlink_q.head[NP_PTR_W-1-:NpBankW]];
    for (int unsigned port = 0; port < NumNpEnq; port++) begin
      if (np_link_wr_q[port].we && np_link_wr_q[port].addr == np_unlink_q.head) begin
        np_link_next = np_link_wr_q[port].data;
      end
    end
  end

  // Link memories, one per header bank, data only
  for (genvar bank = 0; bank < PC_BANKS; bank++) begin : gen_pc_link
    link_t link_q[PcBankDepth];

    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < NumPcEnq; port++) begin
        if (pc_link_wr_q[port].we &&
            pc_link_wr_q[port].addr[PC_PTR_W-1-:PcBankW] == PcBankW'(bank)) begin
          link_q[pc_link_wr_q[port].addr[PC_PTR_W-PcBankW-1:0]] <= pc_link_wr_q[port].data;
        end
      end
    end

    assign pc_link_rd[bank] = link_q[pc_unlink_q.head[PC_PTR_W-PcBankW-1:0]];
  end

  for (genvar bank = 0; bank < NP_BANKS; bank++) begin : gen_np_link
    link_t link_q[NpBankDepth];

    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < NumNpEnq; port++) begin
        if (np_link_wr_q[port].we &&
            np_link_wr_q[port].addr[NP_PTR_W-1-:NpBankW] == NpBankW'(bank)) begin
          link_q[np_link_wr_q[port].addr[NP_PTR_W-NpBankW-1:0]] <= np_link_wr_q[port].data;
        end
      end
    end

    assign np_link_rd[bank] = link_q[np_unlink_q.head[NP_PTR_W-NpBankW-1:0]];
  end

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
      logic queued;
      queued = 1'b0;
      for (int unsigned qclass = 0; qclass < NumClasses; qclass++) begin
        queued |= nonempty_q[qclass][2*func] | nonempty_q[qclass][2*func+1];
      end
      for (int unsigned port = 0; port < NumPcEnq; port++) begin
        queued |= pc_enq_q[port].valid && pc_enq_q[port].fv[FvIdxW-1:1] == (FvIdxW - 1)'(func);
      end
      for (int unsigned port = 0; port < NumNpEnq; port++) begin
        queued |= np_enq_q[port].valid && np_enq_q[port].fv[FvIdxW-1:1] == (FvIdxW - 1)'(func);
      end
      func_busy_o[func] = queued || busy_count[func];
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
                precedes(
                    pc_pick_entry.seq, head_seq_q[TXQ_P_RELAXED][fv]
                ))
    `FDL_ASSERT(CplAfterPosted,
                pc_here && pc_pick_q.qclass == TXQ_CPL |->
                (!nonempty_q[TXQ_P_STRICT][fv] ||
                 !precedes(
                    head_seq_q[TXQ_P_STRICT][fv], pc_pick_entry.seq
                )) && (!nonempty_q[TXQ_P_RELAXED][fv] || !precedes(
                    head_seq_q[TXQ_P_RELAXED][fv], pc_pick_entry.seq
                )))
    `FDL_ASSERT(NpAfterPosted,
                np_here |-> (!nonempty_q[TXQ_P_STRICT][fv] || !precedes(
                    head_seq_q[TXQ_P_STRICT][fv], np_pick_entry.seq
                )) && (!nonempty_q[TXQ_P_RELAXED][fv] || !precedes(
                    head_seq_q[TXQ_P_RELAXED][fv], np_pick_entry.seq
                )))
    `FDL_ASSERT(InflightBounded, inflight_q[fv] != '1)
  end

  `FDL_ASSERT(PickedNotEmpty, pc_pick_q.valid |-> nonempty_q[pc_pick_q.qclass][fv_index(
                              pc_pick_q.fv)])
  `FDL_ASSERT(NpPickedNotEmpty, np_pick_q.valid |-> nonempty_q[TXQ_NP][fv_index(np_pick_q.fv)])
  `FDL_ASSERT(NpPickIsNp, !np_pick_q.valid || np_pick_q.qclass == TXQ_NP)
  `FDL_ASSERT(AgainNotLast, pc_again |-> !pc_unlink_q.last)
  `FDL_ASSERT(PopCounted, pc_pick_q.valid |-> count_q[pc_pick_q.qclass][fv_index(pc_pick_q.fv
                          )] != '0)
  `FDL_ASSERT(NpPopCounted, np_pick_q.valid |-> count_q[TXQ_NP][fv_index(np_pick_q.fv)] != '0)
  `FDL_ASSERT(NpAgainNotLast, np_again |-> !np_unlink_q.last)
  `FDL_ASSERT(UnlinkNotEmpty, pc_unlink_q.valid |-> nonempty_q[pc_unlink_q.qclass][pc_unlink_q.fv])
  `FDL_ASSERT(NpUnlinkNotEmpty, np_unlink_q.valid |-> nonempty_q[TXQ_NP][np_unlink_q.fv])
  `FDL_ASSERT(UnlinkHeadKept,
              pc_unlink_q.valid |-> head_q[pc_unlink_q.qclass][pc_unlink_q.fv] == pc_unlink_q.head)
  `FDL_ASSERT(NpUnlinkHeadKept,
              np_unlink_q.valid |-> head_q[TXQ_NP][np_unlink_q.fv] == np_unlink_q.head)
  `FDL_ASSERT(PcPickNotNp, !pc_pick_q.valid || pc_pick_q.qclass != TXQ_NP)
  `FDL_ASSERT(NpGrantMatches, !np_gnt_valid || np_gnt[np_gnt_idx])
  `FDL_ASSERT(
      RecentIsPick,
      recent_q == ({NumClasses * NumFv{1'b0}} | ((NumClasses * NumFv)'(pc_pick_q.valid) << (32'(pc_pick_q.qclass) * NumFv + 32'(fv_index(
      pc_pick_q.fv
      )))) | ((NumClasses * NumFv)'(np_pick_q.valid) << (32'(TXQ_NP) * NumFv + 32'(fv_index(
      np_pick_q.fv))))))
  `FDL_ASSERT(
      LinkWritesApart,
      !(pc_link_wr_q[0].we && pc_link_wr_q[1].we && pc_link_wr_q[0].addr == pc_link_wr_q[1].addr) && !(pc_link_wr_q[0].we && pc_link_wr_q[2].we && pc_link_wr_q[0].addr == pc_link_wr_q[2].addr) && !(pc_link_wr_q[1].we && pc_link_wr_q[2].we && pc_link_wr_q[1].addr == pc_link_wr_q[2].addr) && !(np_link_wr_q[0].we && np_link_wr_q[1].we && np_link_wr_q[0].addr == np_link_wr_q[1].addr))
  `FDL_ASSERT(
      PcEnqNotNp,
      (!pc_enq_q[0].valid || pc_enq_q[0].qclass != TXQ_NP) && (!pc_enq_q[1].valid || pc_enq_q[1].qclass != TXQ_NP) && (!pc_enq_q[2].valid || pc_enq_q[2].qclass != TXQ_NP))
  `FDL_ASSERT(PcClassCandidate, pc_gnt_valid |-> cand[pc_class][pc_gnt_idx])

  // A purge request wins the arbiter whenever one exists, so the purge bit of a pick
  // follows from the request set alone
  `FDL_ASSERT(
      PcPurgeOfGrant,
      pc_take |-> pc_pick_d.purge == ((pc_class == TXQ_CPL) ? link_down_i : purge_q[pc_gnt_idx]))
  `FDL_ASSERT(NpPurgeOfGrant, np_take |-> np_pick_d.purge == purge_q[np_gnt_idx])
  `FDL_COVER(TwoPicks, pc_pick_q.valid && np_pick_q.valid)
  `FDL_COVER(PickedAgain, pc_again)
  `FDL_COVER(NpPickedAgain, np_again)

endmodule
