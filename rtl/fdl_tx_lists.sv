// Linked-list queues of the transmit scheduler
//
// The four queues of every function and VC are linked lists whose heads, tails, head order
// tags and counts sit in flops, and whose links sit in one small memory per header bank.
// Enqueues are registered on entry. A pop reads the head in the cycle after its pick and
// the link memory in the cycle after that, and a queue picked again in the next cycle takes
// its head from that link read, so one queue can be popped on every cycle.

`include "fdl_assert.svh"

module fdl_tx_lists
  import fdl_pkg::txq_class_e;
  import fdl_pkg::TXQ_P_STRICT, fdl_pkg::TXQ_P_RELAXED, fdl_pkg::TXQ_NP;
  import fdl_txq_pkg::*;
#(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned NumFv = 2 * NUM_FUNCTIONS,
    localparam int unsigned NumPcEnq = 3,
    localparam int unsigned NumNpEnq = 2,
    localparam int unsigned CountW = PC_PTR_W + 1
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Enqueue into the posted and completion queues
    input  logic                                                  pc_enq_valid_i [NumPcEnq],
    input  logic       [         FV_W-1:0]                        pc_enq_fv_i    [NumPcEnq],
    input  txq_class_e                                            pc_enq_class_i [NumPcEnq],
    input  logic       [     PC_PTR_W-1:0]                        pc_enq_ptr_i   [NumPcEnq],
    input  logic       [              2:0]                        pc_enq_lines_i [NumPcEnq],
    // Enqueue into the non-posted queues
    input  logic                                                  np_enq_valid_i [NumNpEnq],
    input  logic       [         FV_W-1:0]                        np_enq_fv_i    [NumNpEnq],
    input  logic       [     NP_PTR_W-1:0]                        np_enq_ptr_i   [NumNpEnq],
    input  logic       [              2:0]                        np_enq_lines_i [NumNpEnq],
    // Enqueues of TLPs that a link down met before they reached the queues
    input  logic                                                  pc_enq_stale_i [NumPcEnq],
    input  logic                                                  np_enq_stale_i [NumNpEnq],
    // Picks of last cycle, and the same picks as one bit per queue. The purge bits and
    // the class of a non-posted pick play no part here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  txq_pick_t                                             pc_pick_i,
    input  txq_pick_t                                             np_pick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  TXQ_CLASSES-1:0][NumFv-1:0]             recent_i,
    // Queue state for the eligibility
    output logic       [  TXQ_CLASSES-1:0][NumFv-1:0]             nonempty_o,
    output logic       [  TXQ_CLASSES-1:0][NumFv-1:0]             nonempty_next_o,
    output order_t     [  TXQ_CLASSES-1:0][NumFv-1:0]             head_seq_o,
    output logic       [  TXQ_CLASSES-1:0][NumFv-1:0][CountW-1:0] count_o,
    output logic       [  TXQ_CLASSES-1:0][NumFv-1:0]             unlinking_o,
    // Entries that reach each queue this cycle, all of them and the stale ones
    output logic       [  TXQ_CLASSES-1:0][NumFv-1:0]             added_o,
    output logic       [  TXQ_CLASSES-1:0][NumFv-1:0]             stale_added_o,
    output logic                                                  pc_last_o,
    output logic                                                  np_last_o,
    // Heads of the picked queues
    output logic       [     PC_PTR_W-1:0]                        pc_head_o,
    output order_t                                                pc_head_seq_o,
    output logic       [              2:0]                        pc_head_lines_o,
    output logic       [     NP_PTR_W-1:0]                        np_head_o,
    output order_t                                                np_head_seq_o,
    output logic       [              2:0]                        np_head_lines_o,
    // Functions with a queued TLP
    output logic       [NUM_FUNCTIONS-1:0]                        queued_o
);

  localparam int unsigned FvIdxW = $clog2(NumFv);
  localparam int unsigned PcBankDepth = PC_ENTRIES / PC_BANKS;
  localparam int unsigned NpBankDepth = NP_ENTRIES / NP_BANKS;
  localparam int unsigned PcBankW = $clog2(PC_BANKS);
  localparam int unsigned NpBankW = $clog2(NP_BANKS);

  typedef logic [PC_PTR_W-1:0] ptr_t;

  typedef struct packed {
    ptr_t       ptr;
    order_t     seq;
    logic [2:0] lines;
  } link_t;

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
    logic              stale;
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

  // Heads and tails
  logic [TXQ_CLASSES-1:0][NumFv-1:0] nonempty_d, nonempty_q;
  ptr_t [TXQ_CLASSES-1:0][NumFv-1:0] head_d, head_q;
  ptr_t [TXQ_CLASSES-1:0][NumFv-1:0] tail_d, tail_q;
  order_t [TXQ_CLASSES-1:0][NumFv-1:0] head_seq_d, head_seq_q;
  logic [TXQ_CLASSES-1:0][NumFv-1:0][2:0] head_lines_d, head_lines_q;
  order_t p_seq_d[NumFv], p_seq_q[NumFv];

  // Entries not picked before last cycle, per queue. The pick of last cycle is taken off a
  // cycle late, from its register, to keep the counter adders out of the pick path.
  logic [TXQ_CLASSES-1:0][NumFv-1:0][CountW-1:0] count_d, count_q;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] count_one;
  logic [TXQ_CLASSES-1:0][NumFv-1:0] added_any, stale_added;

  // Links, one array per header bank; entry i holds the successor of entry i
  link_t pc_link_rd[PC_BANKS];
  link_t np_link_rd[NP_BANKS];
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

  // Registered enqueues and the pop pipeline
  enq_t pc_enq_q[NumPcEnq];
  enq_t np_enq_q[NumNpEnq];
  logic pc_enq_hit, np_enq_hit;
  logic pc_last, np_last;
  logic pc_again, np_again;
  link_t pc_pick_entry, np_pick_entry;
  unlink_t pc_unlink_d, pc_unlink_q;
  np_unlink_t np_unlink_d, np_unlink_q;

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
            lines: pc_enq_lines_i[port],
            stale: pc_enq_stale_i[port]
        };
      end
      for (int unsigned port = 0; port < NumNpEnq; port++) begin
        np_enq_q[port] <= '{
            valid: np_enq_valid_i[port],
            fv: fv_index(np_enq_fv_i[port]),
            qclass: TXQ_NP,
            ptr: ptr_t'(np_enq_ptr_i[port]),
            lines: np_enq_lines_i[port],
            stale: np_enq_stale_i[port]
        };
      end
    end
  end

  // Heads of the queues picked last cycle. A queue picked twice in a row has its old head
  // in the unlink stage, so the new head is the link read there. The popped entry is the
  // last one when no unpicked entry is counted and no enqueue links behind it this cycle.
  assign pc_again = pc_pick_i.valid && pc_unlink_q.valid && pc_unlink_q.fv == fv_index(
      pc_pick_i.fv
  ) && pc_unlink_q.qclass == pc_pick_i.qclass;
  assign np_again = np_pick_i.valid && np_unlink_q.valid && np_unlink_q.fv == fv_index(
      np_pick_i.fv
  );

  always_comb begin
    pc_pick_entry = '{
        ptr: head_q[pc_pick_i.qclass][fv_index(pc_pick_i.fv)],
        seq: head_seq_q[pc_pick_i.qclass][fv_index(pc_pick_i.fv)],
        lines: head_lines_q[pc_pick_i.qclass][fv_index(pc_pick_i.fv)]
    };
    if (pc_again) begin
      pc_pick_entry = pc_link_next;
    end
    np_pick_entry = '{
        ptr: head_q[TXQ_NP][fv_index(np_pick_i.fv)],
        seq: head_seq_q[TXQ_NP][fv_index(np_pick_i.fv)],
        lines: head_lines_q[TXQ_NP][fv_index(np_pick_i.fv)]
    };
    if (np_again) begin
      np_pick_entry = np_link_next;
    end
  end

  assign pc_head_o = pc_pick_entry.ptr;
  assign pc_head_seq_o = pc_pick_entry.seq;
  assign pc_head_lines_o = pc_pick_entry.lines;
  assign np_head_o = NP_PTR_W'(np_pick_entry.ptr);
  assign np_head_seq_o = np_pick_entry.seq;
  assign np_head_lines_o = np_pick_entry.lines;

  always_comb begin
    pc_enq_hit = 1'b0;
    for (int unsigned port = 0; port < NumPcEnq; port++) begin
      pc_enq_hit |= pc_enq_q[port].valid && pc_enq_q[port].fv == fv_index(pc_pick_i.fv) &&
          pc_enq_q[port].qclass == pc_pick_i.qclass;
    end
    np_enq_hit = 1'b0;
    for (int unsigned port = 0; port < NumNpEnq; port++) begin
      np_enq_hit |= np_enq_q[port].valid && np_enq_q[port].fv == fv_index(np_pick_i.fv);
    end
  end

  assign pc_last = count_one[pc_pick_i.qclass][fv_index(pc_pick_i.fv)] && !pc_enq_hit;
  assign np_last = count_one[TXQ_NP][fv_index(np_pick_i.fv)] && !np_enq_hit;
  assign pc_last_o = pc_last;
  assign np_last_o = np_last;

  assign pc_unlink_d = '{
          valid: pc_pick_i.valid,
          fv: fv_index(pc_pick_i.fv),
          qclass: pc_pick_i.qclass,
          head: pc_pick_entry.ptr,
          last: pc_last
      };
  assign np_unlink_d = '{
          valid: np_pick_i.valid,
          fv: fv_index(np_pick_i.fv),
          head: ptr_t'(np_head_o),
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

  // Queues in their second pop cycle, decoded
  always_comb begin
    unlinking_o = '0;
    for (int unsigned fv = 0; fv < NumFv; fv++) begin
      for (int unsigned qclass = 0; qclass < TXQ_CLASSES; qclass++) begin
        unlinking_o[qclass][fv] = (qclass == 32'(TXQ_NP)) ?
            (np_unlink_q.valid && np_unlink_q.fv == FvIdxW'(fv)) :
            (pc_unlink_q.valid && pc_unlink_q.fv == FvIdxW'(fv) &&
             pc_unlink_q.qclass == txq_class_e'(qclass));
      end
    end
  end

  // Queue updates: unlinks first, then enqueues. An unlink that moves a head and an
  // enqueue that sets one never meet on the same queue.
  always_comb begin
    logic [FvIdxW-1:0] fv;
    txq_class_e qclass;
    logic popped_last;

    nonempty_d = nonempty_q;
    head_d = head_q;
    tail_d = tail_q;
    head_seq_d = head_seq_q;
    head_lines_d = head_lines_q;
    pc_link_we = '{default: 1'b0};
    pc_link_addr = '{default: '0};
    pc_link_data = '{default: '0};
    np_link_we = '{default: 1'b0};
    np_link_addr = '{default: '0};
    np_link_data = '{default: '0};

    if (pc_unlink_q.valid) begin
      if (pc_unlink_q.last) begin
        nonempty_d[pc_unlink_q.qclass][pc_unlink_q.fv] = 1'b0;
      end else begin
        head_d[pc_unlink_q.qclass][pc_unlink_q.fv] = pc_link_next.ptr;
        head_seq_d[pc_unlink_q.qclass][pc_unlink_q.fv] = pc_link_next.seq;
        head_lines_d[pc_unlink_q.qclass][pc_unlink_q.fv] = pc_link_next.lines;
      end
    end

    if (np_unlink_q.valid) begin
      if (np_unlink_q.last) begin
        nonempty_d[TXQ_NP][np_unlink_q.fv] = 1'b0;
      end else begin
        head_d[TXQ_NP][np_unlink_q.fv] = np_link_next.ptr;
        head_seq_d[TXQ_NP][np_unlink_q.fv] = np_link_next.seq;
        head_lines_d[TXQ_NP][np_unlink_q.fv] = np_link_next.lines;
      end
    end

    for (int unsigned port = 0; port < NumPcEnq; port++) begin
      fv = pc_enq_q[port].fv;
      qclass = pc_enq_q[port].qclass;
      popped_last = pc_unlink_q.valid && pc_unlink_q.last && pc_unlink_q.fv == fv &&
          pc_unlink_q.qclass == qclass;
      pc_link_addr[port] = tail_q[qclass][fv];
      pc_link_data[port] = '{
          ptr: pc_enq_q[port].ptr,
          seq: p_seq_q[fv],
          lines: pc_enq_q[port].lines
      };
      if (pc_enq_q[port].valid) begin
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
    for (int unsigned entry_class = 0; entry_class < TXQ_CLASSES; entry_class++) begin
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

  // Posted order numbers
  // Every queue decodes its own bump from the enqueue ports, because an
  // indexed write through the wide function mux did not meet the clock.
  always_comb begin
    for (int unsigned queue = 0; queue < NumFv; queue++) begin
      logic bump;
      bump = 1'b0;
      for (int unsigned port = 0; port < NumPcEnq; port++) begin
        bump |= pc_enq_q[port].valid && pc_enq_q[port].fv == FvIdxW'(queue) &&
            (pc_enq_q[port].qclass == TXQ_P_STRICT || pc_enq_q[port].qclass == TXQ_P_RELAXED);
      end
      p_seq_d[queue] = bump ? p_seq_q[queue] + 1'b1 : p_seq_q[queue];
    end
  end

  // Entries not yet picked
  always_comb begin
    count_d = count_q;
    for (int unsigned qclass = 0; qclass < TXQ_CLASSES; qclass++) begin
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
        added_any[qclass][fv] = added;
        count_d[qclass][fv] = count_q[qclass][fv] + CountW'(added) - CountW'(recent_i[qclass][fv]);
        count_one[qclass][fv] = (count_q[qclass][fv] == CountW'(1));
      end
    end
  end

  // Enqueues that a link down met on their way in
  always_comb begin
    for (int unsigned qclass = 0; qclass < TXQ_CLASSES; qclass++) begin
      for (int unsigned fv = 0; fv < NumFv; fv++) begin
        stale_added[qclass][fv] = 1'b0;
        for (int unsigned port = 0; port < NumPcEnq; port++) begin
          stale_added[qclass][fv] |= pc_enq_q[port].valid && pc_enq_q[port].stale &&
              pc_enq_q[port].fv == FvIdxW'(fv) && pc_enq_q[port].qclass == txq_class_e'(qclass);
        end
        for (int unsigned port = 0; port < NumNpEnq; port++) begin
          stale_added[qclass][fv] |= np_enq_q[port].valid && np_enq_q[port].stale &&
              np_enq_q[port].fv == FvIdxW'(fv) && qclass == 32'(TXQ_NP);
        end
      end
    end
  end

  assign added_o = added_any;
  assign stale_added_o = stale_added;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      head_seq_q <= '0;
      head_lines_q <= '0;
      count_q <= '0;
      for (int unsigned fv = 0; fv < NumFv; fv++) begin
        p_seq_q[fv] <= '0;
      end
    end else begin
      nonempty_q <= nonempty_d;
      head_q <= head_d;
      tail_q <= tail_d;
      head_seq_q <= head_seq_d;
      head_lines_q <= head_lines_d;
      count_q <= count_d;
      p_seq_q <= p_seq_d;
    end
  end

  assign nonempty_o = nonempty_q;
  assign nonempty_next_o = nonempty_d;
  assign head_seq_o = head_seq_q;
  assign count_o = count_q;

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

  // Functions with a TLP in a queue or an enqueue register
  always_comb begin
    queued_o = '0;
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      logic queued;
      queued = 1'b0;
      for (int unsigned qclass = 0; qclass < TXQ_CLASSES; qclass++) begin
        queued |= nonempty_q[qclass][2*func] | nonempty_q[qclass][2*func+1];
      end
      for (int unsigned port = 0; port < NumPcEnq; port++) begin
        queued |= pc_enq_q[port].valid && pc_enq_q[port].fv[FvIdxW-1:1] == (FvIdxW - 1)'(func);
      end
      for (int unsigned port = 0; port < NumNpEnq; port++) begin
        queued |= np_enq_q[port].valid && np_enq_q[port].fv[FvIdxW-1:1] == (FvIdxW - 1)'(func);
      end
      queued_o[func] = queued;
    end
  end

  `FDL_ASSERT(PickedNotEmpty, pc_pick_i.valid |-> nonempty_q[pc_pick_i.qclass][fv_index(
                              pc_pick_i.fv)])
  `FDL_ASSERT(NpPickedNotEmpty, np_pick_i.valid |-> nonempty_q[TXQ_NP][fv_index(np_pick_i.fv)])
  `FDL_ASSERT(AgainNotLast, pc_again |-> !pc_unlink_q.last)
  `FDL_ASSERT(PopCounted, pc_pick_i.valid |-> count_q[pc_pick_i.qclass][fv_index(pc_pick_i.fv
                          )] != '0)
  `FDL_ASSERT(NpPopCounted, np_pick_i.valid |-> count_q[TXQ_NP][fv_index(np_pick_i.fv)] != '0)
  `FDL_ASSERT(NpAgainNotLast, np_again |-> !np_unlink_q.last)
  `FDL_ASSERT(UnlinkNotEmpty, pc_unlink_q.valid |-> nonempty_q[pc_unlink_q.qclass][pc_unlink_q.fv])
  `FDL_ASSERT(NpUnlinkNotEmpty, np_unlink_q.valid |-> nonempty_q[TXQ_NP][np_unlink_q.fv])
  `FDL_ASSERT(UnlinkHeadKept,
              pc_unlink_q.valid |-> head_q[pc_unlink_q.qclass][pc_unlink_q.fv] == pc_unlink_q.head)
  `FDL_ASSERT(NpUnlinkHeadKept,
              np_unlink_q.valid |-> head_q[TXQ_NP][np_unlink_q.fv] == np_unlink_q.head)
  `FDL_ASSERT(
      LinkWritesApart,
      !(pc_link_wr_q[0].we && pc_link_wr_q[1].we && pc_link_wr_q[0].addr == pc_link_wr_q[1].addr) && !(pc_link_wr_q[0].we && pc_link_wr_q[2].we && pc_link_wr_q[0].addr == pc_link_wr_q[2].addr) && !(pc_link_wr_q[1].we && pc_link_wr_q[2].we && pc_link_wr_q[1].addr == pc_link_wr_q[2].addr) && !(np_link_wr_q[0].we && np_link_wr_q[1].we && np_link_wr_q[0].addr == np_link_wr_q[1].addr))
  `FDL_ASSERT(
      PcEnqNotNp,
      (!pc_enq_q[0].valid || pc_enq_q[0].qclass != TXQ_NP) && (!pc_enq_q[1].valid || pc_enq_q[1].qclass != TXQ_NP) && (!pc_enq_q[2].valid || pc_enq_q[2].qclass != TXQ_NP))
  `FDL_COVER(PickedAgain, pc_again)
  `FDL_COVER(NpPickedAgain, np_again)

endmodule
