// Flit delivery over a lossy link: framer, replay buffer, channel and receive checker
//
// The harness plays the packer and numbers every payload flit it hands over in the
// low byte of its TLP space. The channel may drop a flit or flag it uncorrectable, and
// the acks come back over a lossy channel of their own. We check that the flits leave
// the checker's hold buffer in the order they were taken, each exactly once. Only the
// numbered byte and the first start field are compared, because every other byte takes
// the same path and would only add solver work.

module fdl_link_fv
  import fdl_pkg::*;
#(
    // Every sequence register starts here, set by the proof script
    parameter int unsigned SEQ_START = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Packer and PHY slots
    input logic offer_i,
    input logic slot_i,

    // Forward channel faults
    input logic                  drop_i,
    input logic [FEC_GROUPS-1:0] uncorrectable_i,
    input logic [FEC_GROUPS-1:0] corrected_i,

    // Reverse channel: a header stamped, lost or delivered
    input logic ack_stamp_i,
    input logic ack_lose_i,
    input logic ack_deliver_i,

    // Unpacker backpressure
    input logic rx_ready_i
);

  localparam int unsigned ReplayDepth = 16;
  localparam int unsigned HoldFlits = 4;
  localparam int unsigned ReplayTimeout = 12;
  localparam int unsigned CountW = 8;

  typedef logic [CountW-1:0] count_t;

  // Reset for the first cycle only, link up from then on
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Packer: the body of a taken flit follows in the next cycle
  logic flit_take;
  count_t sent_q;
  count_t body_number_q;
  flit_body_t body;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      body_number_q <= '0;
    end else if (flit_take) begin
      sent_q <= sent_q + 1'b1;
      body_number_q <= sent_q;
    end
  end

  always_comb begin
    body = '0;
    body.first_start = 6'd0;
    body.tlp_space[CountW-1:0] = body_number_q;
  end

  // Transmit side
  logic new_allowed, new_take, replay_due, replay_ready, replay_take;
  logic [SEQ_W-1:0] new_seq, replay_seq, nop_seq;
  flit_body_t replay_body;
  logic tx_valid;
  logic [FLIT_W-1:0] tx_flit;
  logic rx_ack_valid;
  ack_info_t rx_ack;
  ack_info_t ack_info;
  logic ack_taken;
  logic retrain_req;
  logic unused_boundary, unused_cu_taken;
  stat_vec_t unused_framer_stat, unused_replay_stat, unused_checker_stat;

  fdl_flit_framer u_framer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_state_i  (LINK_UP),
      .phy_tx_ready_i(slot_i),
      .phy_tx_valid_o(tx_valid),
      .phy_tx_flit_o (tx_flit),
      .flit_full_i   (offer_i),
      .flit_partial_i(1'b0),
      .flit_take_o   (flit_take),
      .flit_body_i   (body),
      .new_allowed_i (new_allowed),
      .new_seq_i     (new_seq),
      .new_take_o    (new_take),
      .replay_due_i  (replay_due),
      .replay_ready_i(replay_ready),
      .replay_seq_i  (replay_seq),
      .replay_body_i (replay_body),
      .replay_take_o (replay_take),
      .nop_seq_i     (nop_seq),
      .ack_info_i    ('0),
      .ack_taken_o   (),
      .cu_i          ('0),
      .cu_taken_o    (unused_cu_taken),
      .flit_boundary_o(unused_boundary),
      .stat_o        (unused_framer_stat)
  );

  fdl_replay_buffer #(
      .REPLAY_DEPTH  (ReplayDepth),
      .REPLAY_TIMEOUT(ReplayTimeout)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_state_i  (LINK_UP),
      .new_allowed_o (new_allowed),
      .new_seq_o     (new_seq),
      .new_take_i    (new_take),
      .store_body_i  (body),
      .replay_due_o  (replay_due),
      .replay_ready_o(replay_ready),
      .replay_seq_o  (replay_seq),
      .replay_body_o (replay_body),
      .replay_take_i (replay_take),
      .nop_seq_o     (nop_seq),
      .rx_ack_valid_i(rx_ack_valid),
      .rx_ack_i      (rx_ack),
      .retrain_req_o (retrain_req),
      .stat_o        (unused_replay_stat)
  );

  // Forward channel, one cycle
  logic chan_valid_q;
  logic [FLIT_W-1:0] chan_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_valid_q <= 1'b0;
    end else begin
      chan_valid_q <= tx_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    chan_flit_q <= tx_flit;
  end

  // Receive side
  logic rx_valid;
  flit_body_t rx_body;
  logic unused_rx_ack_valid, unused_rx_cu_valid, unused_rx_good;
  ack_info_t unused_rx_ack;
  credit_update_t unused_rx_cu;

  fdl_rx_flit_checker #(
      .HOLD_FLITS(HoldFlits)
  ) u_checker (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .phy_rx_valid_i            (chan_valid_q && !drop_i),
      .phy_rx_flit_i             (chan_flit_q),
      .phy_rx_fec_corrected_i    (corrected_i),
      .phy_rx_fec_uncorrectable_i(uncorrectable_i),
      .link_down_i               (1'b0),
      .ack_info_o                (ack_info),
      .ack_taken_i               (ack_taken),
      .rx_ack_valid_o            (unused_rx_ack_valid),
      .rx_ack_o                  (unused_rx_ack),
      .rx_cu_valid_o             (unused_rx_cu_valid),
      .rx_cu_o                   (unused_rx_cu),
      .rx_flit_good_o            (unused_rx_good),
      .flit_valid_o              (rx_valid),
      .flit_o                    (rx_body),
      .flit_ready_i              (rx_ready_i),
      .stat_o                    (unused_checker_stat)
  );

  // Reverse channel: the latest stamped header waits until delivered, and a later
  // stamp or a loss replaces it, so acks arrive in order but any may be lost
  logic ack_pending_q;
  ack_info_t ack_pending_info_q;

  assign ack_taken = ack_stamp_i;
  assign rx_ack_valid = ack_pending_q && ack_deliver_i;
  assign rx_ack = ack_pending_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_pending_q <= 1'b0;
      ack_pending_info_q <= '0;
    end else if (ack_stamp_i) begin
      ack_pending_q <= !ack_lose_i;
      ack_pending_info_q <= ack_info;
    end else if (rx_ack_valid) begin
      ack_pending_q <= 1'b0;
    end
  end

  // Delivered flits, by number
  logic deliver;
  count_t delivered_q;

  assign deliver = rx_valid && rx_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= '0;
    end else if (deliver) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  // Replays and the sequence wrap, for the cover task
  logic replayed_q, selective_q, go_back_q;
  logic [SEQ_W-1:0] delivered_seq;

  assign delivered_seq = SEQ_W'(SEQ_START) + SEQ_W'(delivered_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replayed_q <= 1'b0;
      selective_q <= 1'b0;
      go_back_q <= 1'b0;
    end else begin
      if (replay_take) replayed_q <= 1'b1;
      if (replay_take && u_replay.sel_pending_q) selective_q <= 1'b1;
      if (replay_take && !u_replay.sel_pending_q) go_back_q <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (!init_q && deliver) begin
      // Only flits that were sent, in the order they were taken, each once
      assert (delivered_q != sent_q);
      assert (rx_body.tlp_space[CountW-1:0] == delivered_q);
      assert (rx_body.first_start == body.first_start);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (deliver && selective_q && delivered_q == count_t'(3));
      cover (deliver && go_back_q && delivered_q == count_t'(3));
      cover (deliver && replayed_q && delivered_seq == SEQ_W'(1));
    end
  end

endmodule
