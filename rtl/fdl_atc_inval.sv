// Invalidation queue, epoch counters and invalidation completions
//
// Invalidations are taken at once into a queue of 32 and walked one at a time. Every ok
// lookup result counts under the current epoch until it is released, and the walk of an
// invalidation closes the current epoch when it has cleared its last set. The completion
// leaves once that epoch has no lookup left in the pipeline and its count, and the count of
// every earlier epoch, has drained to zero.

`include "fdl_assert.svh"

module fdl_atc_inval
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
#(
    parameter  int unsigned INV_DEPTH = INV_QUEUE_DEPTH,
    localparam int unsigned InvPtrW   = $clog2(INV_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation requests from the receive buffer
    input  logic     inv_valid_i,
    input  tlp_hdr_t inv_i,
    output logic     inv_ready_o,

    // An invalidation of this function arrived
    output logic              cross_o,
    output logic [FUNC_W-1:0] cross_func_o,

    // Queue head to the walker
    output logic     head_valid_o,
    output atc_inv_t head_o,
    output logic     epoch_room_o,
    input  logic     head_take_i,
    input  logic     walk_done_i,

    // Epoch accounting
    output logic      [   EPOCH_W-1:0] epoch_o,
    input  logic                       count_i,
    input  logic      [   EPOCH_W-1:0] count_epoch_i,
    input  xlat_tag_t                  release_i        [NUM_XLAT_RELEASE],
    input  logic      [NUM_EPOCHS-1:0] epoch_in_flight_i,

    // Invalidation completion offered to the transmit queues
    output logic      cpl_valid_o,
    output txq_desc_t cpl_desc_o,
    input  logic      cpl_take_i,
    input  logic      cpl_held_i,

    input  func_vec_t  func_in_reset_i,
    input  logic       link_down_i,
    output func_vec_t  busy_o,
    output err_event_t err_o
);

  // At most NUM_EPOCHS - 1 epochs are closed, and the store rounds up to a power of two
  localparam int unsigned ClosedDepth = NUM_EPOCHS - 1;
  localparam int unsigned ClosedEntries = NUM_EPOCHS;
  localparam int unsigned ClosedPtrW = EPOCH_W;
  localparam int unsigned ReleaseStepW = $clog2(NUM_XLAT_RELEASE + 1);

  // Queue
  atc_inv_t queue_q[INV_DEPTH];
  logic [InvPtrW-1:0] head_q;
  logic [InvPtrW-1:0] tail_q;
  logic [InvPtrW:0] fill_q;
  logic push;
  logic pop;
  logic full;
  atc_inv_t arriving;
  info_inv_t arriving_info;

  assign arriving_info = info_inv_t'(inv_i.info);
  always_comb begin
    arriving = '0;
    arriving.tag = inv_i.tag;
    arriving.func = arriving_info.target;
    arriving.size_log2 = arriving_info.size_log2;
    arriving.page = arriving_info.page;
  end

  logic walk_valid_q;
  logic [EPOCH_W:0] closed_fill_q;

  // Every invalidation is taken at once. One that arrives during link down is dropped.
  logic ready_q;
  logic arrive;

  assign inv_ready_o = ready_q;
  assign arrive = inv_valid_i && inv_ready_o && !link_down_i;
  // The queue depth bounds every invalidation not yet completed: queued, walked, closed, and
  // the completion held in the transmit queue register
  logic [InvPtrW+1:0] outstanding;

  assign outstanding = (InvPtrW + 2)'(fill_q) + (InvPtrW + 2)'(walk_valid_q) +
      (InvPtrW + 2)'(closed_fill_q) + (InvPtrW + 2)'(cpl_held_i);
  assign full = (outstanding >= (InvPtrW + 2)'(INV_DEPTH));
  assign push = arrive && !func_in_reset_i[arriving.func] && !full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign cross_o = arrive;
  assign cross_func_o = arriving.func;

  // Head, skipping entries whose function was reset. The mark is a cycle late, so a head
  // taken in the cycle its function enters reset is walked and its completion discarded.
  logic head_discard;

  assign head_discard = queue_q[head_q].discard;
  assign head_valid_o = (fill_q != '0) && !head_discard;
  assign head_o = queue_q[head_q];
  assign pop = (fill_q != '0) && (head_discard || head_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else if (link_down_i) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      fill_q <= fill_q + (InvPtrW + 1)'(push) - (InvPtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < INV_DEPTH; entry++) begin
      if (push && tail_q == InvPtrW'(entry)) begin
        queue_q[entry] <= arriving;
      end else if (func_in_reset_i[queue_q[entry].func]) begin
        queue_q[entry].discard <= 1'b1;
      end
    end
  end

  // Queued entries whose function is in reset and not yet marked
  always_comb begin
    busy_o = '0;
    for (int entry = 0; entry < INV_DEPTH; entry++) begin
      logic [InvPtrW-1:0] offset;
      offset = InvPtrW'(entry) - head_q;
      if ((InvPtrW + 1)'(offset) < fill_q && !queue_q[entry].discard) begin
        busy_o[queue_q[entry].func] = 1'b1;
      end
    end
    busy_o = busy_o & func_in_reset_i;
  end

  // Overflow is logged as unsupported
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid <= arrive && !func_in_reset_i[arriving.func] && full;
      err_o.func_known <= 1'b1;
      err_o.func <= arriving.func;
      err_o.code <= ERR_UNSUPPORTED;
      err_o.hdr <= inv_i;
    end
  end

  // Walk in progress
  logic walk_discard_q;
  logic [TAG_W-1:0] walk_tag_q;
  logic [FUNC_W-1:0] walk_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q   <= 1'b0;
      walk_discard_q <= 1'b0;
    end else if (head_take_i) begin
      walk_valid_q   <= 1'b1;
      walk_discard_q <= link_down_i;
    end else begin
      if (walk_done_i) walk_valid_q <= 1'b0;
      if (link_down_i || func_in_reset_i[walk_func_q]) walk_discard_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_take_i) begin
      walk_tag_q  <= queue_q[head_q].tag;
      walk_func_q <= queue_q[head_q].func;
    end
  end

  // Epoch counters. Releases are registered first, which only delays a drain.
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_COUNT_W-1:0] count_q[NUM_EPOCHS];
  xlat_tag_t release_q[NUM_XLAT_RELEASE];
  logic [ReleaseStepW-1:0] release_n[NUM_EPOCHS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NUM_XLAT_RELEASE; index++) begin
        release_q[index] <= '0;
      end
    end else begin
      release_q <= release_i;
    end
  end

  always_comb begin
    for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
      release_n[epoch] = '0;
      for (int index = 0; index < NUM_XLAT_RELEASE; index++) begin
        release_n[epoch] += ReleaseStepW'(release_q[index].valid &&
                                          release_q[index].epoch == EPOCH_W'(epoch));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
        count_q[epoch] <= '0;
      end
    end else begin
      if (walk_done_i) epoch_q <= epoch_q + 1'b1;
      for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
        count_q[epoch] <= count_q[epoch] +
            EPOCH_COUNT_W'(count_i && count_epoch_i == EPOCH_W'(epoch)) -
            EPOCH_COUNT_W'(release_n[epoch]);
      end
    end
  end

  assign epoch_o = epoch_q;

  // Closed epochs in order, each with the invalidation that closed it
  logic [NUM_EPOCHS-1:0] closed_epoch_q;
  logic [EPOCH_W-1:0] closed_id_q[ClosedEntries];
  logic [TAG_W-1:0] closed_tag_q[ClosedEntries];
  logic [FUNC_W-1:0] closed_func_q[ClosedEntries];
  logic [ClosedEntries-1:0] closed_discard_q;
  logic [ClosedPtrW-1:0] closed_head_q;
  logic [ClosedPtrW-1:0] closed_tail_q;
  logic closed_push;
  logic closed_pop;
  logic head_drained;
  logic [EPOCH_W-1:0] closed_head_epoch;

  assign closed_push = walk_done_i;
  assign closed_head_epoch = closed_id_q[closed_head_q];
  assign head_drained = (closed_fill_q != '0) && !epoch_in_flight_i[closed_head_epoch] &&
      (count_q[closed_head_epoch] == '0);
  assign cpl_valid_o = head_drained && !closed_discard_q[closed_head_q];
  assign closed_pop = head_drained && (closed_discard_q[closed_head_q] || cpl_take_i);
  assign epoch_room_o = (closed_fill_q != (ClosedPtrW + 1)'(ClosedDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_head_q <= '0;
      closed_tail_q <= '0;
      closed_fill_q <= '0;
      closed_discard_q <= '0;
      closed_epoch_q <= '0;
    end else begin
      if (closed_push) begin
        closed_tail_q <= closed_tail_q + 1'b1;
        closed_epoch_q[epoch_q] <= 1'b1;
      end
      if (closed_pop) begin
        closed_head_q <= closed_head_q + 1'b1;
        closed_epoch_q[closed_head_epoch] <= 1'b0;
      end
      closed_fill_q <= closed_fill_q + (ClosedPtrW + 1)'(closed_push) -
          (ClosedPtrW + 1)'(closed_pop);
      for (int entry = 0; entry < ClosedEntries; entry++) begin
        if (closed_push && closed_tail_q == ClosedPtrW'(entry)) begin
          closed_discard_q[entry] <= walk_discard_q || link_down_i || func_in_reset_i[walk_func_q];
        end else if (link_down_i || func_in_reset_i[closed_func_q[entry]]) begin
          closed_discard_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (closed_push) begin
      closed_id_q[closed_tail_q]   <= epoch_q;
      closed_tag_q[closed_tail_q]  <= walk_tag_q;
      closed_func_q[closed_tail_q] <= walk_func_q;
    end
  end

  // Completion TLP
  tlp_hdr_t  cpl_hdr;
  info_inv_t cpl_info;

  always_comb begin
    cpl_info = '0;
    cpl_info.target = closed_func_q[closed_head_q];
    cpl_hdr = '0;
    cpl_hdr.tlp_type = TLP_INV_CPL;
    cpl_hdr.tag = closed_tag_q[closed_head_q];
    cpl_hdr.req_id = 16'(closed_func_q[closed_head_q]);
    cpl_hdr.info = 64'(cpl_info);
    cpl_desc_o = '0;
    cpl_desc_o.func = closed_func_q[closed_head_q];
    cpl_desc_o.hdr = cpl_hdr;
  end

  // Checks
  for (genvar epoch = 0; epoch < NUM_EPOCHS; epoch++) begin : gen_epoch_check
    `FDL_ASSERT(CountNoUnderflow,
                (EPOCH_COUNT_W + 1)'(count_q[epoch]) + (EPOCH_COUNT_W + 1)'(count_i &&
                count_epoch_i == EPOCH_W'(epoch)) >= (EPOCH_COUNT_W + 1)'(release_n[epoch]))
    `FDL_ASSERT(CountNoOverflow, count_q[epoch] != '1)
    // Only the current epoch and closed ones waiting for their completion hold requests
    `FDL_ASSERT(IdleEpochEmpty,
                epoch_q != EPOCH_W'(epoch) && !closed_epoch_q[epoch] |-> count_q[epoch] == '0)
  end

  // An invalidation completion leaves only when neither its epoch nor any earlier one holds
  // a request. The age of an epoch counts back from the current one, and the closed epoch
  // at the head is as old as the number of closed epochs.
  for (genvar epoch = 0; epoch < NUM_EPOCHS; epoch++) begin : gen_completion_check
    logic [EPOCH_W-1:0] age;
    assign age = epoch_q - EPOCH_W'(epoch);
    `FDL_ASSERT(CompletionAfterEarlierEpochs,
                cpl_valid_o && cpl_take_i && ((EPOCH_W + 1)'(age) >= closed_fill_q) |->
                count_q[epoch] == '0)
  end

  // An invalidation completion leaves only when no earlier epoch holds a request
  `FDL_ASSERT(CompletionAfterDrain, cpl_valid_o && cpl_take_i |-> count_q[closed_head_epoch] == '0)
  // Closed epochs are the ones just before the current epoch, oldest at the head
  `FDL_ASSERT(HeadIsOldest,
              closed_fill_q != '0 |-> closed_head_epoch == epoch_q - EPOCH_W'(closed_fill_q))
  `FDL_ASSERT(NoPushWithoutRoom, closed_push |-> closed_fill_q != (ClosedPtrW + 1)'(ClosedDepth))
  `FDL_ASSERT(NoCurrentClosed, closed_push |-> !closed_epoch_q[epoch_q])
  `FDL_ASSERT(TakeHead, head_take_i |-> head_valid_o)
  `FDL_ASSERT(OneWalk, head_take_i |-> !walk_valid_q)
  `FDL_ASSERT(DoneAfterTake, walk_done_i |-> walk_valid_q)
  `FDL_ASSERT(InvFifoNoOverflow, push |-> fill_q != (InvPtrW + 1)'(INV_DEPTH))
  `FDL_ASSERT_KNOWN(QueueKnown, {fill_q, closed_fill_q, epoch_q})

  // An epoch number is taken again only once the epoch that last had it has drained
  `FDL_ASSERT(ReopenDrained,
              walk_done_i |-> count_q[epoch_q+1'b1] == '0 && !epoch_in_flight_i[epoch_q+1'b1])

`ifndef SYNTHESIS
  // Completions in arrival order, from arrival numbers kept beside the queue
  int unsigned arrival_count_q;
  int unsigned queue_number_q[INV_DEPTH];
  int unsigned walk_number_q;
  int unsigned closed_number_q[ClosedEntries];
  int unsigned last_number_q;
  logic completed_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_count_q <= 0;
      last_number_q   <= 0;
      completed_any_q <= 1'b0;
    end else begin
      if (push) begin
        queue_number_q[tail_q] <= arrival_count_q;
        arrival_count_q <= arrival_count_q + 1;
      end
      if (head_take_i) walk_number_q <= queue_number_q[head_q];
      if (closed_push) closed_number_q[closed_tail_q] <= walk_number_q;
      if (cpl_valid_o && cpl_take_i) begin
        last_number_q   <= closed_number_q[closed_head_q];
        completed_any_q <= 1'b1;
      end
    end
  end

  `FDL_ASSERT(
      CompletionInOrder,
      cpl_valid_o && cpl_take_i && completed_any_q |-> closed_number_q[closed_head_q] > last_number_q)
`endif

endmodule
