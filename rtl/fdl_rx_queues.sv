// Receive buffer queues: one linked list of header slots per class and VC.
// Only the heads, the tails and the counts are in flops beside the links.
// Up to two TLPs join in a cycle, lane 0 first, and each queue gives up its
// head when the header store reads it.

`include "fdl_assert.svh"

module fdl_rx_queues
  import fdl_pkg::*;
  import fdl_rx_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(RX_HDR_CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // TLPs joining, lane 0 first
    input logic                  enq0_i,
    input logic [RX_QUEUE_W-1:0] enq0_queue_i,
    input logic [ RX_SLOT_W-1:0] slot0_i,
    input logic                  enq1_i,
    input logic [RX_QUEUE_W-1:0] enq1_queue_i,
    input logic [ RX_SLOT_W-1:0] slot1_i,

    // Heads read by the header store
    input  logic [RX_NUM_QUEUES-1:0]                  dequeue_i,
    output logic [RX_NUM_QUEUES-1:0][  RX_SLOT_W-1:0] queue_head_o,
    output logic [RX_NUM_QUEUES-1:0][QueueCountW-1:0] queue_count_o
);

  logic enq0, enq1;
  logic [RX_QUEUE_W-1:0] enq0_queue, enq1_queue;
  logic [RX_SLOT_W-1:0] slot0, slot1;
  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] queue_head_q, queue_head_d;
  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] queue_next_q, queue_next_d;
  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] queue_tail_q, queue_tail_d;
  logic [RX_NUM_QUEUES-1:0][QueueCountW-1:0] queue_count_q, queue_count_d;
  logic [RX_SLOT_W-1:0] next_slot_q[RX_HDR_CREDITS];
  logic [RX_NUM_QUEUES-1:0] dequeue;
  logic link0_valid, link1_valid;
  logic [RX_SLOT_W-1:0] link0_addr, link1_addr;
  logic [RX_SLOT_W-1:0] link0_data, link1_data;

  assign enq0 = enq0_i;
  assign enq1 = enq1_i;
  assign enq0_queue = enq0_queue_i;
  assign enq1_queue = enq1_queue_i;
  assign slot0 = slot0_i;
  assign slot1 = slot1_i;
  assign dequeue = dequeue_i;
  assign queue_head_o = queue_head_q;
  assign queue_count_o = queue_count_q;

  // Each queue also keeps the slot behind its head, so that a dequeue moves
  // that register into the head and the link lookup starts from a register.
  // The lookup through the head slot ran into the header read choice and
  // missed the clock.
  always_comb begin
    queue_head_d  = queue_head_q;
    queue_next_d  = queue_next_q;
    queue_tail_d  = queue_tail_q;
    queue_count_d = queue_count_q;
    link0_valid   = 1'b0;
    link0_addr    = '0;
    link0_data    = '0;
    link1_valid   = 1'b0;
    link1_addr    = '0;
    link1_data    = '0;
    for (int unsigned q = 0; q < RX_NUM_QUEUES; q++) begin
      logic add0;
      logic add1;
      logic was_empty;
      logic [QueueCountW-1:0] kept;
      logic [RX_SLOT_W-1:0] first_new;
      logic [RX_SLOT_W-1:0] second_new;
      add0 = enq0 && enq0_queue == RX_QUEUE_W'(q);
      add1 = enq1 && enq1_queue == RX_QUEUE_W'(q);
      was_empty = (queue_count_q[q] == '0);
      first_new = add0 ? slot0 : slot1;
      second_new = slot1;

      // Old entries left after the dequeue, then the new ones behind them
      kept = queue_count_q[q] - QueueCountW'(dequeue[q]);
      if (dequeue[q]) begin
        queue_head_d[q] = queue_next_q[q];
        queue_next_d[q] = next_slot_q[queue_next_q[q]];
      end
      if (add0 || add1) begin
        if (kept == '0) begin
          queue_head_d[q] = first_new;
          queue_next_d[q] = second_new;
        end else if (kept == QueueCountW'(1)) begin
          queue_next_d[q] = first_new;
        end
      end

      // A new tail is linked behind the old one even when the old one leaves in
      // the same cycle. That link is never read, and leaving it keeps the
      // header read choice off the link writes.
      if (add0) begin
        if (!was_empty) begin
          link0_valid = 1'b1;
          link0_addr  = queue_tail_q[q];
          link0_data  = slot0;
        end
        queue_tail_d[q] = slot0;
      end
      if (add1) begin
        if (add0) begin
          link1_valid = 1'b1;
          link1_addr  = slot0;
          link1_data  = slot1;
        end else if (!was_empty) begin
          link1_valid = 1'b1;
          link1_addr  = queue_tail_q[q];
          link1_data  = slot1;
        end
        queue_tail_d[q] = slot1;
      end
      queue_count_d[q] = queue_count_q[q] - QueueCountW'(dequeue[q]) + QueueCountW'(add0)
          + QueueCountW'(add1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_next_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_head_q  <= queue_head_d;
      queue_next_q  <= queue_next_d;
      queue_tail_q  <= queue_tail_d;
      queue_count_q <= queue_count_d;
    end
  end

  // A slot's link is read only after it was written, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (link0_valid) begin
      next_slot_q[link0_addr] <= link0_data;
    end
    if (link1_valid) begin
      next_slot_q[link1_addr] <= link1_data;
    end
  end

  for (genvar q = 0; q < RX_NUM_QUEUES; q++) begin : gen_next_check
    `FDL_ASSERT(
        NextFollowsHead,
        queue_count_q[q] >= QueueCountW'(2) |-> queue_next_q[q] == next_slot_q[queue_head_q[q]])
  end

  `FDL_ASSERT(
      QueueCountInRange,
      queue_count_q[0] + queue_count_q[1] + queue_count_q[2] + queue_count_q[3] <= QueueCountW'(RX_HDR_CREDITS))

endmodule
