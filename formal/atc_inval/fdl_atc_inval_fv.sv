// Invalidation epochs: no completion leaves while a use of its epoch or an earlier one is held
//
// We play the host, the walker, the lookup pipeline and the transmit queue register, and
// keep our own count of uses per epoch and of invalidations by arrival.

module fdl_atc_inval_fv
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
#(
    parameter bit WithLinkDown = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Host
    input logic     send_i,
    input tlp_hdr_t inv_i,

    // Walker
    input logic take_i,
    input logic done_i,

    // Lookup pipeline: a lookup reads the tags, and at stage 4 may give an ok result
    input logic read_i,
    input logic ok_i,

    // Releases and the transmit queue register
    input xlat_tag_t release_i   [NUM_XLAT_RELEASE],
    input logic      cpl_go_i,
    input logic      misc_ready_i,

    input logic link_down_i
);

  localparam int unsigned SeqW = 6;
  localparam int unsigned AgeW = EPOCH_W + 1;
  localparam int unsigned StepW = $clog2(NUM_XLAT_RELEASE + 1);
  localparam int unsigned PipeStages = 3;
  // The rest of the block holds far fewer uses than this, which keeps the 11-bit counters
  // of the unit from wrapping
  localparam logic [EPOCH_COUNT_W-1:0] MaxUses = EPOCH_COUNT_W'((1 << EPOCH_COUNT_W) - 2);

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Unit under proof
  logic inv_ready;
  logic crossed;
  logic [FUNC_W-1:0] crossed_func;
  logic head_valid;
  atc_inv_t head;
  logic epoch_room;
  logic [EPOCH_W-1:0] epoch;
  logic count;
  logic [EPOCH_W-1:0] count_epoch;
  logic [NUM_EPOCHS-1:0] epoch_in_flight;
  logic cpl_valid;
  txq_desc_t cpl_desc;
  logic cpl_take;
  logic cpl_held_q;
  func_vec_t busy;
  err_event_t err;
  logic take;
  logic done;

  // Harness state
  logic [SeqW-1:0] arrived_q;
  logic [SeqW-1:0] taken_q;
  logic [SeqW-1:0] closed_q;
  logic [SeqW-1:0] completed_q;
  logic [SeqW-1:0] answered_q;
  logic walking_q;
  logic [EPOCH_W-1:0] label_q;
  logic [EPOCH_COUNT_W-1:0] uses_q[NUM_EPOCHS];
  logic [NUM_EPOCHS-1:0] used_q;
  logic [PipeStages-1:0] stage_valid_q;
  logic [EPOCH_W-1:0] stage_epoch_q[PipeStages];
  logic arrive;
  logic leave;

  // Host: tags count arrivals, and the target follows the tag. At most 32 invalidations are
  // outstanding until their completion has left the transmit queue register.
  logic [SeqW-1:0] outstanding;
  info_inv_t sent_info;

  assign outstanding = arrived_q - answered_q;
  assign sent_info = info_inv_t'(inv_i.info);
  assign arrive = send_i && inv_ready && !link_down_i;

  always_comb begin
    if (!WithLinkDown) assume (!link_down_i);
  end

  always_comb begin
    if (send_i) begin
      assume (outstanding < SeqW'(INV_QUEUE_DEPTH));
      assume (inv_i.tag == TAG_W'(arrived_q));
      assume (sent_info.target == FUNC_W'(arrived_q));
    end
  end

  // Walker: one walk at a time, taken only with room for another closed epoch
  assign take = take_i && head_valid && epoch_room && !walking_q;
  assign done = done_i && walking_q;

  // Lookups are stamped with the epoch of the cycle they read the tags, as stage 1 does
  always_comb begin
    epoch_in_flight = '0;
    for (int stage = 0; stage < PipeStages; stage++) begin
      if (stage_valid_q[stage]) epoch_in_flight[stage_epoch_q[stage]] = 1'b1;
    end
  end

  assign count = stage_valid_q[PipeStages-1] && ok_i;
  assign count_epoch = stage_epoch_q[PipeStages-1];

  always_comb begin
    if (count) assume (uses_q[count_epoch] < MaxUses);
  end

  // Releases never exceed the uses counted before this cycle
  logic [StepW-1:0] released[NUM_EPOCHS];

  always_comb begin
    for (int label = 0; label < NUM_EPOCHS; label++) begin
      released[label] = '0;
      for (int index = 0; index < NUM_XLAT_RELEASE; index++) begin
        released[label] += StepW'(release_i[index].valid &&
                                  release_i[index].epoch == EPOCH_W'(label));
      end
      assume (EPOCH_COUNT_W'(released[label]) <= uses_q[label]);
    end
  end

  // Transmit queue register
  assign leave = cpl_held_q && misc_ready_i;
  assign cpl_take = cpl_valid && cpl_go_i && (!cpl_held_q || leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      taken_q <= '0;
      closed_q <= '0;
      completed_q <= '0;
      answered_q <= '0;
      walking_q <= 1'b0;
      label_q <= '0;
      uses_q <= '{default: '0};
      used_q <= '0;
      stage_valid_q <= '0;
      stage_epoch_q <= '{default: '0};
      cpl_held_q <= 1'b0;
    end else begin
      if (arrive) arrived_q <= arrived_q + 1'b1;
      if (take) taken_q <= taken_q + 1'b1;
      if (done) closed_q <= closed_q + 1'b1;
      if (cpl_take) completed_q <= completed_q + 1'b1;

      // Link down drops the queue and discards every invalidation walked or closed
      if (link_down_i) begin
        arrived_q   <= taken_q + SeqW'(take);
        completed_q <= taken_q + SeqW'(take);
      end
      if (leave) answered_q <= answered_q + 1'b1;
      if (take) walking_q <= 1'b1;
      if (done) walking_q <= 1'b0;
      if (done) begin
        label_q <= label_q + 1'b1;
        used_q[label_q+1'b1] <= 1'b0;
      end
      if (count) used_q[count_epoch] <= 1'b1;
      for (int label = 0; label < NUM_EPOCHS; label++) begin
        uses_q[label] <= uses_q[label] +
            EPOCH_COUNT_W'(count && count_epoch == EPOCH_W'(label)) -
            EPOCH_COUNT_W'(released[label]);
      end
      stage_valid_q <= {stage_valid_q[PipeStages-2:0], read_i};
      stage_epoch_q[0] <= label_q;
      for (int stage = 1; stage < PipeStages; stage++) begin
        stage_epoch_q[stage] <= stage_epoch_q[stage-1];
      end
      cpl_held_q <= cpl_take || (cpl_held_q && !leave);
    end
  end

  // Epochs up to the one closed by the oldest invalidation not completed. That epoch is
  // as old as the number of closed epochs without a completion.
  logic [SeqW-1:0] waiting;
  logic [NUM_EPOCHS-1:0] covered;
  logic covered_clean;
  logic closed_ready;

  assign waiting = closed_q - completed_q;
  assign closed_ready = (waiting != '0) && (waiting < SeqW'(NUM_EPOCHS));

  always_comb begin
    covered_clean = 1'b1;
    for (int label = 0; label < NUM_EPOCHS; label++) begin
      logic [EPOCH_W-1:0] age;
      age = label_q - EPOCH_W'(label);
      covered[label] = closed_ready && (SeqW'(age) >= waiting);
      if (covered[label] && (uses_q[label] != '0 || epoch_in_flight[label])) begin
        covered_clean = 1'b0;
      end
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      // No completion before the walk of its invalidation, nor while a use it covers is held
      assert (!cpl_valid || closed_ready);
      assert (!cpl_valid || covered_clean);

      // Completions in arrival order, for the right function
      if (cpl_valid) begin
        assert (cpl_desc.hdr.tlp_type == TLP_INV_CPL);
        assert (cpl_desc.hdr.tag == TAG_W'(completed_q));
        assert (cpl_desc.func == FUNC_W'(completed_q));
      end

      // Walks in arrival order
      assert (!head_valid || taken_q != arrived_q);
      if (head_valid) assert (head.tag == TAG_W'(taken_q));

      // An epoch number is reused only once its older epoch has drained
      if (done) begin
        assert (uses_q[label_q+1'b1] == '0);
        assert (!epoch_in_flight[label_q+1'b1]);
      end

      // The unit follows our epoch, and at most three epochs wait
      assert (epoch == label_q);
      if (!WithLinkDown) assert (waiting + SeqW'(walking_q) < SeqW'(NUM_EPOCHS));

      // Nothing within the advertised depth is dropped or refused
      assert (!err.valid);
    end
  end

  // The unit's queue, walk, closed store and counters match our account. Link down breaks
  // the match, because discarded invalidations stay in the closed store until they drain.
  localparam int unsigned QueueW = $clog2(INV_QUEUE_DEPTH);

  logic [SeqW-1:0] queued;
  logic [SeqW-1:0] closed_seq[NUM_EPOCHS];

  assign queued = arrived_q - taken_q;

  always_comb begin
    if (!WithLinkDown && !init_q && rst_ni) begin
      assert (completed_q - answered_q == SeqW'(cpl_held_q));
      assert (outstanding <= SeqW'(INV_QUEUE_DEPTH));
      assert (outstanding == queued + SeqW'(walking_q) + waiting + SeqW'(cpl_held_q));
      assert (taken_q == closed_q + SeqW'(walking_q));
      assert (SeqW'(u_dut.fill_q) == queued);
      assert (u_dut.tail_q == u_dut.head_q + QueueW'(queued));
      assert (u_dut.walk_valid_q == walking_q);
      assert (!u_dut.walk_discard_q);
      assert (!walking_q || u_dut.walk_tag_q == TAG_W'(taken_q - 1'b1));
      assert (!walking_q || u_dut.walk_func_q == FUNC_W'(taken_q - 1'b1));
      assert (SeqW'(u_dut.closed_fill_q) == waiting);
      assert (u_dut.closed_tail_q == u_dut.closed_head_q + EPOCH_W'(waiting));

      for (int entry = 0; entry < INV_QUEUE_DEPTH; entry++) begin
        logic [QueueW-1:0] offset;
        offset = QueueW'(entry) - u_dut.head_q;
        if (SeqW'(offset) < queued) begin
          assert (!u_dut.queue_q[entry].discard);
          assert (u_dut.queue_q[entry].tag == TAG_W'(taken_q + SeqW'(offset)));
          assert (u_dut.queue_q[entry].func == FUNC_W'(taken_q + SeqW'(offset)));
        end
      end

      for (int entry = 0; entry < NUM_EPOCHS; entry++) begin
        logic [EPOCH_W-1:0] offset;
        offset = EPOCH_W'(entry) - u_dut.closed_head_q;
        closed_seq[entry] = completed_q + SeqW'(offset);
        if (SeqW'(offset) < waiting) begin
          assert (!u_dut.closed_discard_q[entry]);
          assert (u_dut.closed_id_q[entry] == label_q - EPOCH_W'(waiting) + offset);
          assert (u_dut.closed_tag_q[entry] == TAG_W'(closed_seq[entry]));
          assert (u_dut.closed_func_q[entry] == FUNC_W'(closed_seq[entry]));
        end
      end

      for (int label = 0; label < NUM_EPOCHS; label++) begin
        logic [EPOCH_W-1:0] age;
        logic [  StepW-1:0] pending;
        age = label_q - EPOCH_W'(label);
        pending = '0;
        for (int index = 0; index < NUM_XLAT_RELEASE; index++) begin
          pending += StepW'(u_dut.release_q[index].valid &&
                            u_dut.release_q[index].epoch == EPOCH_W'(label));
        end
        assert (u_dut.count_q[label] == uses_q[label] + EPOCH_COUNT_W'(pending));
        assert (uses_q[label] <= MaxUses);
        assert (u_dut.closed_epoch_q[label] == (age != '0 && SeqW'(age) <= waiting));
        // Epochs that are neither current nor closed hold nothing
        if (SeqW'(age) > waiting) begin
          assert (u_dut.count_q[label] == '0);
          assert (!epoch_in_flight[label]);
        end
      end
    end
  end

  // Reached states
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // A completion whose own epoch had an ok result, which was released first
      cover (cpl_take && used_q[label_q-EPOCH_W'(waiting)]);
      // Three closed epochs wait and a fourth walk is held back
      cover (head_valid && !epoch_room && waiting == SeqW'(NUM_EPOCHS - 1));
    end
  end

  // A completion after link down discarded a closed invalidation
  if (WithLinkDown) begin : gen_link_cover
    logic discarded_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        discarded_q <= 1'b0;
      end else if (link_down_i && closed_ready) begin
        discarded_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!init_q && rst_ni) begin
        cover (cpl_take && discarded_q && used_q[label_q-EPOCH_W'(waiting)]);
      end
    end
  end

  fdl_atc_inval u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .inv_valid_i      (send_i),
      .inv_i            (inv_i),
      .inv_ready_o      (inv_ready),
      .cross_o          (crossed),
      .cross_func_o     (crossed_func),
      .head_valid_o     (head_valid),
      .head_o           (head),
      .epoch_room_o     (epoch_room),
      .head_take_i      (take),
      .walk_done_i      (done),
      .epoch_o          (epoch),
      .count_i          (count),
      .count_epoch_i    (count_epoch),
      .release_i        (release_i),
      .epoch_in_flight_i(epoch_in_flight),
      .cpl_valid_o      (cpl_valid),
      .cpl_desc_o       (cpl_desc),
      .cpl_take_i       (cpl_take),
      .cpl_held_i       (cpl_held_q),
      .func_in_reset_i  ('0),
      .link_down_i      (link_down_i),
      .busy_o           (busy),
      .err_o            (err)
  );

endmodule
