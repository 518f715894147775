// Receive buffer allocation: takes the head pair of the lane FIFOs, gives each
// arriving TLP a header slot and each payload line a free line, in link order
// with lane 0 first, and links them into their queue and chain. It writes the
// records a cycle later and sends invalidations to their port at once, leaving
// a placeholder in the posted queue. A TLP still open when the link goes down
// never gets its other beats, so we close its lane and have its record marked
// cut off.

`include "fdl_assert.svh"

module fdl_rx_alloc
  import fdl_pkg::*;
  import fdl_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_down_i,

    // Head pair of the lane FIFOs
    input  rx_lane_t [1:0] head_i,
    input  logic           head_valid_i,
    output logic           head_pop_o,

    // Pairs in the lane FIFOs, and a pair entering in this cycle
    input logic [1:0] pair_count_i,
    input logic       pair_push_i,

    // Free header slots
    input  logic [RX_HDR_BANKS-1:0]                    hdr_free_empty_i,
    input  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_index_i,
    output logic [RX_HDR_BANKS-1:0]                    hdr_free_pop_o,

    // Free lines, and the banks that the engines read this cycle
    input  logic [RX_LINE_BANKS-1:0]                     line_free_empty_i,
    input  logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_index_i,
    input  logic [RX_LINE_BANKS-1:0]                     line_bank_read_i,
    output logic [RX_LINE_BANKS-1:0]                     line_free_pop_o,

    // TLPs joining their queues, lane 0 first
    output logic                  enq0_o,
    output logic [RX_QUEUE_W-1:0] enq0_queue_o,
    output logic [ RX_SLOT_W-1:0] slot0_o,
    output logic                  enq1_o,
    output logic [RX_QUEUE_W-1:0] enq1_queue_o,
    output logic [ RX_SLOT_W-1:0] slot1_o,

    // Header writes, a cycle after allocation, and the banks they use
    output logic          [             1:0] hdr_write_valid_o,
    output rx_hdr_write_t [             1:0] hdr_write_o,
    output logic          [RX_HDR_BANKS-1:0] hdr_bank_written_o,

    // TLPs still arriving on each lane
    output logic [1:0]                open_valid_o,
    output logic [1:0][RX_SLOT_W-1:0] open_slot_o,

    // Open TLP cut off by link down, a cycle after its lane closes
    output logic       cut_valid_o,
    output logic       cut_lane_o,
    output logic [2:0] cut_lines_o,

    // Line writes and chain links
    output logic [1:0]                     line_write_o,
    output logic [1:0][RX_LINE_BANK_W-1:0] line_write_bank_o,
    output logic [1:0]                     chain_o,
    output logic [1:0][ RX_LINE_IDX_W-1:0] chain_from_o,
    output logic [1:0][ RX_LINE_IDX_W-1:0] chain_to_o,

    // Invalidation requests
    output logic     inv_valid_o,
    output tlp_hdr_t inv_o,
    input  logic     inv_ready_i
);

  // Helpers look at a few header fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RX_QUEUE_W-1:0] queue_of(tlp_hdr_t hdr);
    return {hdr.vc, is_non_posted(hdr.tlp_type)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  rx_lane_t [1:0] head;
  logic head_valid;
  logic head_pop;
  logic [RX_HDR_BANKS-1:0] hdr_free_empty;
  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_index;
  logic [RX_HDR_BANKS-1:0] hdr_free_pop;
  logic [RX_LINE_BANKS-1:0] line_free_empty;
  logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_index;
  logic [RX_LINE_BANKS-1:0] line_free_pop;
  logic [RX_LINE_BANKS-1:0] line_bank_read;
  logic [RX_LINE_BANK_W-1:0] line_rr_q;
  logic lane0_done_q, lane0_done_d;
  logic [RX_HDR_BANK_W-1:0] hdr_rr_q;
  logic lane0_pending;
  logic need_hdr0, need_line0, need_hdr1, need_line1;
  logic [RX_HDR_BANK_W-1:0] bank0, bank1;
  logic bank0_found, bank1_found;
  logic [RX_LINE_BANK_W-1:0] line_bank0, line_bank1;
  logic line0_found, line1_found;
  logic do0, do1;
  logic write0, write1;
  logic lane0_finished;
  logic cutting;
  logic [RX_SLOT_W-1:0] slot0, slot1;
  logic [RX_LINE_IDX_W-1:0] new_line0, new_line1;
  logic [FUNC_W:0] target0, target1;
  rx_rec_t rec0, rec1;
  logic enq0, enq1;
  logic [RX_QUEUE_W-1:0] enq0_queue, enq1_queue;

  rx_beat_t [1:0] lane_beat;
  logic [1:0] lane_do;
  logic [1:0] lane_write;
  logic [1:0][RX_SLOT_W-1:0] lane_slot;
  logic [1:0][RX_LINE_IDX_W-1:0] lane_new_line;
  logic [1:0] open_valid_q;
  logic [1:0][RX_SLOT_W-1:0] open_slot_q;
  logic [1:0][RX_LINE_IDX_W-1:0] prev_line_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_arrived_q, p_arrived_d;

  assign head = head_i;
  assign head_valid = head_valid_i;
  assign head_pop_o = head_pop;
  assign hdr_free_empty = hdr_free_empty_i;
  assign hdr_free_index = hdr_free_index_i;
  assign hdr_free_pop_o = hdr_free_pop;
  assign line_free_empty = line_free_empty_i;
  assign line_free_index = line_free_index_i;
  assign line_bank_read = line_bank_read_i;
  assign line_free_pop_o = line_free_pop;
  assign enq0_o = enq0;
  assign enq0_queue_o = enq0_queue;
  assign slot0_o = slot0;
  assign enq1_o = enq1;
  assign enq1_queue_o = enq1_queue;
  assign slot1_o = slot1;
  assign open_valid_o = open_valid_q;
  assign open_slot_o = open_slot_q;
  assign line_write_o = lane_write;
  assign line_write_bank_o = {line_bank1, line_bank0};

  assign lane0_pending = head[0].valid && !lane0_done_q;
  assign need_hdr0 = lane0_pending && head[0].beat.sop;
  assign need_line0 = lane0_pending && head[0].beat.data_valid;
  assign need_hdr1 = head[1].valid && head[1].beat.sop;
  assign need_line1 = head[1].valid && head[1].beat.data_valid;

  // First bank with a free entry, from a rotating start
  function automatic logic [RX_HDR_BANK_W:0] pick_hdr_bank(logic [RX_HDR_BANKS-1:0] avail,
                                                           logic [RX_HDR_BANK_W-1:0] start);
    logic [RX_HDR_BANK_W-1:0] bank;
    for (int unsigned k = 0; k < RX_HDR_BANKS; k++) begin
      bank = start + RX_HDR_BANK_W'(k);
      if (avail[bank]) return {1'b1, bank};
    end
    return '0;
  endfunction

  function automatic logic [RX_LINE_BANK_W:0] pick_line_bank(logic [RX_LINE_BANKS-1:0] avail,
                                                             logic [RX_LINE_BANK_W-1:0] start);
    logic [RX_LINE_BANK_W-1:0] bank;
    for (int unsigned k = 0; k < RX_LINE_BANKS; k++) begin
      bank = start + RX_LINE_BANK_W'(k);
      if (avail[bank]) return {1'b1, bank};
    end
    return '0;
  endfunction

  // More than one bank open, from a count of the open banks
  function automatic logic two_open(logic [3:0] avail);
    return 3'(avail[0]) + 3'(avail[1]) + 3'(avail[2]) + 3'(avail[3]) >= 3'd2;
  endfunction

  // Whether a lane finds a bank depends on the open banks alone and not on the
  // rotating start, which keeps the start off the path into the queues.
  always_comb begin
    logic [RX_HDR_BANKS-1:0] avail;
    logic unused_found;
    avail = ~hdr_free_empty;
    bank0_found = |avail;
    bank1_found = need_hdr0 ? two_open(avail) : bank0_found;
    {unused_found, bank0} = pick_hdr_bank(avail, hdr_rr_q);
    if (need_hdr0) begin
      avail[bank0] = 1'b0;
      {unused_found, bank1} = pick_hdr_bank(avail, hdr_rr_q + 1'b1);
    end else begin
      bank1 = bank0;
    end
  end

  // Lines of the cycle go to two different banks that the engines are not
  // reading. The reads were registered a cycle earlier, so this choice sees
  // only flops. Two reads leave at least two of the four banks open, and a
  // lane whose banks are all read or empty waits a cycle.
  always_comb begin
    logic [RX_LINE_BANKS-1:0] avail;
    logic unused_found;
    avail = ~line_free_empty & ~line_bank_read;
    line0_found = |avail;
    line1_found = need_line0 ? two_open(avail) : line0_found;
    {unused_found, line_bank0} = pick_line_bank(avail, line_rr_q);
    if (need_line0) begin
      avail[line_bank0] = 1'b0;
      {unused_found, line_bank1} = pick_line_bank(avail, line_rr_q + 1'b1);
    end else begin
      line_bank1 = line_bank0;
    end
  end

  // Pairs of a session that has ended. A pair still in the lane FIFOs at the
  // end of a link-down cycle came before it, and the link can be back before
  // the pair is allocated. We drop an invalidation of such a pair here, because
  // the translation cache only discards what it holds when it sees the link
  // down. The dispatch drops its placeholder.
  logic [1:0] old_pairs_q, old_pairs_d;
  logic head_old;

  assign head_old = link_down_i || old_pairs_q != '0;

  always_comb begin
    old_pairs_d = old_pairs_q;
    if (link_down_i) begin
      old_pairs_d = pair_count_i + 2'(pair_push_i) - 2'(head_pop);
    end else if (head_pop && old_pairs_q != '0) begin
      old_pairs_d = old_pairs_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_pairs_q <= '0;
    end else begin
      old_pairs_q <= old_pairs_d;
    end
  end

  // An invalidation goes to its port as it is allocated and leaves only a
  // placeholder in the posted queue, which keeps the posted count in order.
  // It waits only while the two-entry port FIFO is full, which it never is
  // while the translation cache takes each invalidation at once.
  logic inv0, inv1;
  logic inv_room;
  logic inv_push;
  tlp_hdr_t inv_in;
  logic [1:0] unused_inv_count;

  assign inv0 = need_hdr0 && head[0].beat.hdr.tlp_type == TLP_INV_REQ && !head_old;
  assign inv1 = need_hdr1 && head[1].beat.hdr.tlp_type == TLP_INV_REQ && !head_old;

  assign do0 = head_valid && lane0_pending && !cutting && (!need_hdr0 || bank0_found)
      && (!need_line0 || line0_found) && !(inv0 && !inv_room);
  assign lane0_finished = !head[0].valid || lane0_done_q || do0;
  assign do1 = head_valid && head[1].valid && lane0_finished && !cutting
      && (!need_hdr1 || bank1_found) && (!need_line1 || line1_found)
      && !(inv1 && (!inv_room || inv0));
  assign head_pop = head_valid && lane0_finished && (!head[1].valid || do1);

  always_comb begin
    lane0_done_d = lane0_done_q;
    if (head_pop) begin
      lane0_done_d = 1'b0;
    end else if (do0) begin
      lane0_done_d = 1'b1;
    end
  end

  assign slot0 = {hdr_free_index[bank0], bank0};
  assign slot1 = {hdr_free_index[bank1], bank1};
  assign new_line0 = {line_free_index[line_bank0], line_bank0};
  assign new_line1 = {line_free_index[line_bank1], line_bank1};
  assign target0 = head[0].target;
  assign target1 = head[1].target;
  assign enq0 = do0 && head[0].beat.sop;
  assign enq1 = do1 && head[1].beat.sop;
  assign write0 = do0 && need_line0;
  assign write1 = do1 && need_line1;
  assign enq0_queue = queue_of(head[0].beat.hdr);
  assign enq1_queue = queue_of(head[1].beat.hdr);

  assign lane_beat = {head[1].beat, head[0].beat};
  assign lane_do = {do1, do0};
  assign lane_write = {write1, write0};
  assign lane_slot = {slot1, slot0};
  assign lane_new_line = {new_line1, new_line0};

  always_comb begin
    hdr_free_pop = '0;
    if (enq0) begin
      hdr_free_pop[bank0] = 1'b1;
    end
    if (enq1) begin
      hdr_free_pop[bank1] = 1'b1;
    end
    line_free_pop = '0;
    if (write0) begin
      line_free_pop[line_bank0] = 1'b1;
    end
    if (write1) begin
      line_free_pop[line_bank1] = 1'b1;
    end
  end

  // Records and posted tickets in link order, lane 0 first
  always_comb begin
    p_arrived_d = p_arrived_q;
    rec0 = '0;
    rec0.hdr = head[0].beat.hdr;
    rec0.func_known = target0[FUNC_W];
    rec0.func = target0[FUNC_W-1:0];
    rec0.first_line = new_line0;
    rec0.flr = is_flr_write(head[0].beat);
    rec0.ticket = p_arrived_d[head[0].beat.hdr.vc];
    if (enq0 && !is_non_posted(head[0].beat.hdr.tlp_type)) begin
      p_arrived_d[head[0].beat.hdr.vc] = p_arrived_d[head[0].beat.hdr.vc] + 1'b1;
    end
    rec1 = '0;
    rec1.hdr = head[1].beat.hdr;
    rec1.func_known = target1[FUNC_W];
    rec1.func = target1[FUNC_W-1:0];
    rec1.first_line = new_line1;
    rec1.flr = is_flr_write(head[1].beat);
    rec1.ticket = p_arrived_d[head[1].beat.hdr.vc];
    if (enq1 && !is_non_posted(head[1].beat.hdr.tlp_type)) begin
      p_arrived_d[head[1].beat.hdr.vc] = p_arrived_d[head[1].beat.hdr.vc] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane0_done_q <= 1'b0;
      hdr_rr_q     <= '0;
      line_rr_q    <= '0;
      p_arrived_q  <= '0;
    end else begin
      lane0_done_q <= lane0_done_d;
      p_arrived_q  <= p_arrived_d;
      if (enq0 || enq1) begin
        hdr_rr_q <= hdr_rr_q + 1'b1;
      end
      if (write1) begin
        line_rr_q <= line_bank1 + 1'b1;
      end else if (write0) begin
        line_rr_q <= line_bank0 + 1'b1;
      end
    end
  end

  // Link down cut. The unpacker offers nothing while the link is down, so an
  // open TLP is finished once its lane FIFO holds none of its beats. The
  // doomed bit keeps that knowledge past the link down, for beats that were
  // still queued when it ended. Lane 0 is cut first, and nothing is allocated
  // in a cutting cycle, so the record patch has its header bank to itself.
  logic [1:0] doomed_q;
  logic [1:0][2:0] open_lines_q;
  logic [1:0] lane_continues;
  logic [1:0] cut;
  logic cut_valid_q;
  logic cut_lane_q;
  logic [2:0] cut_lines_q;

  assign lane_continues[0] = head_valid && lane0_pending && !head[0].beat.sop;
  assign lane_continues[1] = head_valid && head[1].valid && !head[1].beat.sop;
  assign cut[0] = open_valid_q[0] && doomed_q[0] && !lane_continues[0];
  assign cut[1] = open_valid_q[1] && doomed_q[1] && !lane_continues[1] && !cut[0];
  assign cutting = |cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
      cut_lane_q  <= 1'b0;
      cut_lines_q <= '0;
    end else begin
      cut_valid_q <= cutting;
      cut_lane_q  <= cut[1];
      cut_lines_q <= open_lines_q[cut[1]];
    end
  end

  assign cut_valid_o = cut_valid_q;
  assign cut_lane_o  = cut_lane_q;
  assign cut_lines_o = cut_lines_q;

  // Open TLP, its lines so far and last line of each lane
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_state
    logic open_d;

    always_comb begin
      open_d = open_valid_q[lane];
      if (cut[lane]) begin
        open_d = 1'b0;
      end else if (lane_do[lane]) begin
        open_d = !lane_beat[lane].eop;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_valid_q[lane] <= 1'b0;
        doomed_q[lane]     <= 1'b0;
      end else begin
        open_valid_q[lane] <= open_d;
        doomed_q[lane]     <= open_d && (doomed_q[lane] || link_down_i);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_slot_q[lane]  <= '0;
        open_lines_q[lane] <= '0;
        prev_line_q[lane]  <= '0;
      end else if (lane_do[lane]) begin
        if (lane_beat[lane].sop) begin
          open_slot_q[lane]  <= lane_slot[lane];
          open_lines_q[lane] <= 3'(lane_write[lane]);
        end else begin
          open_lines_q[lane] <= open_lines_q[lane] + 3'(lane_write[lane]);
        end
        if (lane_write[lane]) begin
          prev_line_q[lane] <= lane_new_line[lane];
        end
      end
    end
  end

  assign inv_push = (enq0 && inv0) || (enq1 && inv1);
  assign inv_in   = inv0 ? head[0].beat.hdr : head[1].beat.hdr;

  fdl_fifo #(
      .WIDTH($bits(tlp_hdr_t)),
      .DEPTH(2)
  ) u_inv_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_down_i),
      .in_valid_i (inv_push),
      .in_ready_o (inv_room),
      .in_data_i  (inv_in),
      .out_valid_o(inv_valid_o),
      .out_ready_i(inv_ready_i),
      .out_data_o (inv_o),
      .count_o    (unused_inv_count)
  );

  // Header writes, one cycle after allocation
  logic [1:0] hdr_write_valid_q;
  rx_hdr_write_t [1:0] hdr_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_write_valid_q <= '0;
    end else begin
      hdr_write_valid_q <= {enq1, enq0};
    end
  end

  always_ff @(posedge clk_i) begin
    hdr_write_q[0].bank <= bank0;
    hdr_write_q[0].addr <= hdr_free_index[bank0];
    hdr_write_q[0].rec  <= rec0;
    hdr_write_q[1].bank <= bank1;
    hdr_write_q[1].addr <= hdr_free_index[bank1];
    hdr_write_q[1].rec  <= rec1;
  end

  assign hdr_write_valid_o = hdr_write_valid_q;
  assign hdr_write_o = hdr_write_q;

  // Banks written this cycle, registered one-hot at allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_bank_written_o <= '0;
    end else begin
      hdr_bank_written_o <= '0;
      if (enq0) begin
        hdr_bank_written_o[bank0] <= 1'b1;
      end
      if (enq1) begin
        hdr_bank_written_o[bank1] <= 1'b1;
      end
      if (cutting) begin
        hdr_bank_written_o[open_slot_q[cut[1]][RX_HDR_BANK_W-1:0]] <= 1'b1;
      end
    end
  end

  // A line that continues a TLP is linked behind the lane's last line
  for (genvar lane = 0; lane < 2; lane++) begin : gen_chain
    assign chain_o[lane] = lane_write[lane] && !lane_beat[lane].sop;
  end
  assign chain_from_o = prev_line_q;
  assign chain_to_o   = lane_new_line;

  // ---------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(HeaderSpaceCovered, enq0 |-> bank0_found)
  // Credits cover every arrival, so only banks that are read hold a line back
  `FDL_ASSERT(LineSpaceCovered, head_valid && need_line0 |-> |(~line_free_empty))
  `FDL_ASSERT(
      NoStuckArrival,
      head_valid && lane0_pending && !cutting && (!need_line0 || line0_found) && !(inv0 && !inv_room) |-> do0)
  `FDL_ASSERT(Lane0StartsWhenClosed, head_valid && need_hdr0 |-> !open_valid_q[0])
  `FDL_ASSERT(Lane1StartsWhenClosed, head_valid && need_hdr1 |-> !open_valid_q[1])
  `FDL_ASSERT(Lane0ContinuesOpen,
              head_valid && lane0_pending && !head[0].beat.sop |-> open_valid_q[0])
  `FDL_ASSERT(Lane1ContinuesOpen,
              head_valid && head[1].valid && !head[1].beat.sop |-> open_valid_q[1])
  // Link down flushes the invalidation FIFO
  logic inv_waits;
  assign inv_waits = inv_valid_o && !inv_ready_i && !link_down_i;

  `FDL_ASSERT(InvHeld, inv_waits |=> inv_valid_o && $stable(inv_o))
  `FDL_ASSERT(OldPairsQueued, old_pairs_q <= pair_count_i)
  `FDL_ASSERT(NoOldInvalidation, inv_push |-> !head_old)
  `FDL_COVER(TwoArrivals, enq0 && enq1)
  `FDL_COVER(SplitPair, do0 && !head_pop)
  `FDL_COVER(TwoLineWrites, write0 && write1)
  `FDL_COVER(LineWaitsForRead, head_valid && lane0_pending && need_line0 && !line0_found)
  `FDL_COVER(BothLanesOpen, open_valid_q == 2'b11)
  `FDL_COVER(LaneCutOff, cutting)
  `FDL_COVER(BothLanesCutOff, cut_valid_q && cut[1])
  `FDL_COVER(CutWhileNewStartWaits, cut[0] && head_valid && need_hdr0)
  `FDL_COVER(OldInvalidationDropped,
             enq0 && !link_down_i && head_old && head[0].beat.hdr.tlp_type == TLP_INV_REQ)

endmodule
