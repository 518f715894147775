// Link and credit properties of the formal proofs, bound once per direction of the link
module fdl_tb_props
  import fdl_pkg::*;
  import fdl_credit_pkg::*;
#(
    localparam int unsigned CreditSlots = 2 ** CREDIT_IDX_W
) (
    input logic clk_i,
    input logic tx_rst_ni,
    input logic rx_rst_ni,

    // Sender
    input link_state_e             tx_link_i,
    input logic                    tx_new_take_i,
    input logic        [SEQ_W-1:0] tx_new_seq_i,
    input flit_body_t              tx_body_i,
    input logic                    tx_replay_take_i,
    input logic        [SEQ_W-1:0] tx_replay_seq_i,

    // Receiver, after its hold buffer
    input link_state_e rx_link_i,
    input logic        rx_valid_i,
    input logic        rx_ready_i,
    input flit_body_t  rx_body_i,

    // Credits the sender may still use and what the receiver's buffer holds
    input logic [CREDIT_W-1:0] tx_avail_i[NUM_CREDIT_TYPES][CreditSlots],
    input logic [9:0]          rx_held_i [NUM_CREDIT_TYPES][CreditSlots]
);

  localparam int unsigned SeqSpace = SEQ_MOD;
  localparam logic [SEQ_W-1:0] HalfSpace = SEQ_W'(SEQ_MOD / 2);
  localparam int unsigned BufferSize[NUM_CREDIT_TYPES] = '{RX_HDR_CREDITS, RX_DATA_CREDITS};

  logic session;
  logic deliver;

  assign session = tx_rst_ni && rx_rst_ni && tx_link_i != LINK_DOWN && rx_link_i != LINK_DOWN;
  assign deliver = rx_valid_i && rx_ready_i;

  // A test that forges a flit on this direction sets this bit. The flit was never sent
  // and takes credits that the sender never had, so the properties of the link skip the
  // rest of that session.
  bit forged = 1'b0;

  always @(posedge clk_i) begin
    if (!session) forged <= 1'b0;
  end

  // Flits of this session by sequence number. The body follows its take by a cycle. An
  // entry is cleared half the sequence space ahead of the newest, so a number taken again
  // after the wrap is not mistaken for the earlier flit.
  flit_body_t sent_body[SeqSpace];
  logic [SeqSpace-1:0] sent_valid;
  logic store_q;
  logic [SEQ_W-1:0] store_seq_q;
  logic [SEQ_W-1:0] sent_count_q;
  logic [SEQ_W-1:0] delivered_q;

  always_ff @(posedge clk_i) begin
    if (!session) begin
      sent_valid <= '0;
      store_q <= 1'b0;
      store_seq_q <= '0;
      sent_count_q <= '0;
    end else begin
      store_q <= tx_new_take_i;
      store_seq_q <= tx_new_seq_i;
      if (tx_new_take_i) begin
        sent_count_q <= sent_count_q + 1'b1;
        sent_valid[tx_new_seq_i+HalfSpace] <= 1'b0;
      end
      if (store_q) begin
        sent_body[store_seq_q] <= tx_body_i;
        sent_valid[store_seq_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!session) begin
      delivered_q <= '0;
    end else if (deliver) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  // New flits are numbered in order, and a replay sends only a flit already sent
  NewSeqInOrder :
  assert property (@(posedge clk_i) disable iff (!session)
      tx_new_take_i |-> tx_new_seq_i == sent_count_q)
  else $error("new flit out of sequence order: %m");

  ReplayOfSentFlit :
  assert property (@(posedge clk_i) disable iff (!session)
      tx_replay_take_i |-> sent_count_q - tx_replay_seq_i - 1'b1 < HalfSpace)
  else $error("replay of a flit never sent: %m");

  // Flits leave the receiver in sequence order, each once, with the bytes they were sent
  // with
  DeliveredWasSent :
  assert property (@(posedge clk_i) disable iff (!session || forged)
      deliver |-> sent_valid[delivered_q] && sent_count_q - delivered_q - 1'b1 < HalfSpace)
  else $error("flit delivered before it was sent: %m");

  DeliveredIntact :
  assert property (@(posedge clk_i) disable iff (!session || forged)
      deliver && sent_valid[delivered_q] |-> rx_body_i == sent_body[delivered_q])
  else $error("flit delivered out of order, twice or changed: %m");

  DeliveredAcrossWrap :
  cover property (@(posedge clk_i) disable iff (!session)
      deliver && delivered_q == '0 && sent_count_q != '0);

  // Credits the sender may still use plus those the receiver holds never exceed the
  // buffer, for each credit type with the shared pool included
  logic both_up;
  int unsigned committed[NUM_CREDIT_TYPES];

  assign both_up = tx_rst_ni && rx_rst_ni && tx_link_i == LINK_UP && rx_link_i == LINK_UP;

  always_comb begin
    for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      committed[ctype] = 0;
      for (int idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
        committed[ctype] += int'(tx_avail_i[ctype][idx]) + int'(rx_held_i[ctype][idx]);
      end
    end
  end

  HeaderCreditsWithinBuffer :
  assert property (@(posedge clk_i) disable iff (!both_up || forged)
      committed[CREDIT_TYPE_HDR] <= BufferSize[CREDIT_TYPE_HDR])
  else $error("header credits over the buffer: %m");

  DataCreditsWithinBuffer :
  assert property (@(posedge clk_i) disable iff (!both_up || forged)
      committed[CREDIT_TYPE_DATA] <= BufferSize[CREDIT_TYPE_DATA])
  else $error("data credits over the buffer: %m");

endmodule

bind tb_fdl_top fdl_tb_props u_props_dev_to_host (
    .clk_i           (clk),
    .tx_rst_ni       (rst_n[DEV]),
    .rx_rst_ni       (rst_n[HOST]),
    .tx_link_i       (dev.u_top.link_state),
    .tx_new_take_i   (dev.u_top.new_take),
    .tx_new_seq_i    (dev.u_top.new_seq),
    .tx_body_i       (dev.u_top.flit_body),
    .tx_replay_take_i(dev.u_top.replay_take),
    .tx_replay_seq_i (dev.u_top.replay_seq),
    .rx_link_i       (host.u_top.link_state),
    .rx_valid_i      (host.u_top.rx_flit_valid),
    .rx_ready_i      (host.u_top.rx_flit_ready),
    .rx_body_i       (host.u_top.rx_flit),
    .tx_avail_i      (dev.u_top.u_credit_manager.u_tx.avail),
    .rx_held_i       (host.u_top.u_credit_manager.u_rx.held_q)
);

bind tb_fdl_top fdl_tb_props u_props_host_to_dev (
    .clk_i           (clk),
    .tx_rst_ni       (rst_n[HOST]),
    .rx_rst_ni       (rst_n[DEV]),
    .tx_link_i       (host.u_top.link_state),
    .tx_new_take_i   (host.u_top.new_take),
    .tx_new_seq_i    (host.u_top.new_seq),
    .tx_body_i       (host.u_top.flit_body),
    .tx_replay_take_i(host.u_top.replay_take),
    .tx_replay_seq_i (host.u_top.replay_seq),
    .rx_link_i       (dev.u_top.link_state),
    .rx_valid_i      (dev.u_top.rx_flit_valid),
    .rx_ready_i      (dev.u_top.rx_flit_ready),
    .rx_body_i       (dev.u_top.rx_flit),
    .tx_avail_i      (host.u_top.u_credit_manager.u_tx.avail),
    .rx_held_i       (dev.u_top.u_credit_manager.u_rx.held_q)
);
