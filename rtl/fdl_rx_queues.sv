// Receive buffer queues: one linked list of header slots per class and VC.
// Only the heads, the tails and the counts are in flops beside the links.
// Up to two TLPs join in a cycle, lane 0 first, and a non-posted request that
// comes back from the held lists joins behind them. Each queue gives up its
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

    // Held request coming back to its VC's non-posted queue
    input logic                 back_i,
    input logic                 back_vc_i,
    input logic [RX_SLOT_W-1:0] back_slot_i,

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
  logic link0_valid, link1_valid, link2_valid;
  logic [RX_SLOT_W-1:0] link0_addr, link1_addr, link2_addr;
  logic [RX_SLOT_W-1:0] link0_data, link1_data, link2_data;
  logic [RX_QUEUE_W-1:0] back_queue;
  logic [2:0] link_valid_q;
  logic [2:0][RX_SLOT_W-1:0] link_addr_q;
  logic [2:0][RX_SLOT_W-1:0] link_data_q;

  // Link of a slot, with a link written in the cycle before that has not yet
  // reached the table
  function automatic logic [RX_SLOT_W-1:0] link_of(logic [RX_SLOT_W-1:0] slot);
    logic [RX_SLOT_W-1:0] link;
    link = next_slot_q[slot];
    for (int unsigned k = 0; k < 3; k++) begin
      if (link_valid_q[k] && link_addr_q[k] == slot) begin
        link = link_data_q[k];
      end
    end
    return link;
  endfunction

  assign enq0 = enq0_i;
  assign enq1 = enq1_i;
  assign enq0_queue = enq0_queue_i;
  assign enq1_queue = enq1_queue_i;
  assign slot0 = slot0_i;
  assign slot1 = slot1_i;
  assign dequeue = dequeue_i;
  assign queue_head_o = queue_head_q;
  assign queue_count_o = queue_count_q;
  assign back_queue = {back_vc_i, 1'b1};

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
    link2_valid   = 1'b0;
    link2_addr    = '0;
    link2_data    = '0;
    for (int unsigned q = 0; q < RX_NUM_QUEUES; q++) begin
      logic add0;
      logic add1;
      logic add2;
      logic was_empty;
      logic [3:0][QueueCountW-1:0] count_in;
      logic [3:0][QueueCountW-1:0] count_out;
      logic [1:0] adds;
      logic [RX_SLOT_W-1:0] first_new;
      logic [RX_SLOT_W-1:0] second_new;
      logic [RX_SLOT_W-1:0] head_stay, next_stay;
      logic [RX_SLOT_W-1:0] head_go, next_go;
      add0 = enq0 && enq0_queue == RX_QUEUE_W'(q);
      add1 = enq1 && enq1_queue == RX_QUEUE_W'(q);
      add2 = back_i && back_queue == RX_QUEUE_W'(q);
      was_empty = (queue_count_q[q] == '0);
      first_new = add0 ? slot0 : (add1 ? slot1 : back_slot_i);
      second_new = (add0 && add1) ? slot1 : back_slot_i;

      // Old entries left with and without the dequeue, then the new ones
      // behind them. The header read choice comes late, so it only steers the
      // last select.
      head_stay = queue_head_q[q];
      next_stay = queue_next_q[q];
      head_go = queue_next_q[q];
      next_go = link_of(queue_next_q[q]);
      if (add0 || add1 || add2) begin
        if (was_empty) begin
          head_stay = first_new;
          next_stay = second_new;
        end else if (queue_count_q[q] == QueueCountW'(1)) begin
          next_stay = first_new;
          head_go   = first_new;
          next_go   = second_new;
        end else if (queue_count_q[q] == QueueCountW'(2)) begin
          next_go = first_new;
        end
      end
      queue_head_d[q] = dequeue[q] ? head_go : head_stay;
      queue_next_d[q] = dequeue[q] ? next_go : next_stay;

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
      if (add2) begin
        if (add0 || add1) begin
          link2_valid = 1'b1;
          link2_addr  = add1 ? slot1 : slot0;
          link2_data  = back_slot_i;
        end else if (!was_empty) begin
          link2_valid = 1'b1;
          link2_addr  = queue_tail_q[q];
          link2_data  = back_slot_i;
        end
        queue_tail_d[q] = back_slot_i;
      end
      // The count too is formed for both outcomes of the read choice. Every
      // count that the cycle can reach is formed from the register, and the
      // number of new entries and the read choice select.
      for (int unsigned k = 0; k <= 3; k++) begin
        count_in[k] = queue_count_q[q] + QueueCountW'(k);
        count_out[k] = queue_count_q[q] + QueueCountW'(k) - QueueCountW'(1);
      end
      adds = 2'(add0) + 2'(add1) + 2'(add2);
      queue_count_d[q] = dequeue[q] ? count_out[adds] : count_in[adds];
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

  // Link writes reach the table a cycle late, from registers, which keeps the
  // enqueue decisions off the write decoders of its 384 entries. A lookup in
  // between takes the link from the register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= '0;
    end else begin
      link_valid_q <= {link2_valid, link1_valid, link0_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (link0_valid) begin
      link_addr_q[0] <= link0_addr;
      link_data_q[0] <= link0_data;
    end
    if (link1_valid) begin
      link_addr_q[1] <= link1_addr;
      link_data_q[1] <= link1_data;
    end
    if (link2_valid) begin
      link_addr_q[2] <= link2_addr;
      link_data_q[2] <= link2_data;
    end
  end

  // A slot's link is read only after it was written, so it needs no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 3; k++) begin
      if (link_valid_q[k]) begin
        next_slot_q[link_addr_q[k]] <= link_data_q[k];
      end
    end
  end

  for (genvar q = 0; q < RX_NUM_QUEUES; q++) begin : gen_next_check
    `FDL_ASSERT(NextFollowsHead,
                queue_count_q[q] >= QueueCountW'(2) |-> queue_next_q[q] == link_of(queue_head_q[q]))
  end

  // Links written in one cycle are to different slots
  for (genvar k = 0; k < 3; k++) begin : gen_link_check
    for (genvar m = k + 1; m < 3; m++) begin : gen_pair
      `FDL_ASSERT(LinksApart,
                  link_valid_q[k] && link_valid_q[m] |-> link_addr_q[k] != link_addr_q[m])
    end
  end

  `FDL_ASSERT(BackSlotNew,
              back_i |-> !(enq0 && slot0 == back_slot_i) && !(enq1 && slot1 == back_slot_i))
  `FDL_ASSERT(
      QueueCountInRange,
      queue_count_q[0] + queue_count_q[1] + queue_count_q[2] + queue_count_q[3] <= QueueCountW'(RX_HDR_CREDITS))

endmodule
