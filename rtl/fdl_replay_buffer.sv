// Replay buffer: sent payload flits by sequence number, and the replay state
//
// Every new payload flit is written into a one-port RAM at its sequence number
// as the framer builds it, and stays there until a cumulative ack passes it.
// Acks and naks from the peer drive a selective replay of one flit or a
// go-back-N from a given sequence. While a replay is due, the RAM reads the
// flit due next in every cycle without a store, so the framer can take
// replayed flits in consecutive cycles and finds the taken one at the RAM
// output in the cycle after. A replay timer
// without ack progress starts a go-back-N from the oldest flit, and four
// expiries in a row request a retrain.

`include "fdl_assert.svh"

module fdl_replay_buffer
  import fdl_pkg::SEQ_W, fdl_pkg::flit_body_t, fdl_pkg::ack_info_t, fdl_pkg::stat_vec_t;
  import fdl_pkg::link_state_e, fdl_pkg::LINK_DOWN, fdl_pkg::LINK_UP;
  import fdl_pkg::ACK_ACK, fdl_pkg::ACK_GBN, fdl_pkg::STAT_REPLAY_TIMER;
#(
    parameter int unsigned REPLAY_DEPTH   = fdl_pkg::REPLAY_DEPTH,
    parameter int unsigned REPLAY_TIMEOUT = 1024
) (
    input logic        clk_i,
    input logic        rst_ni,
    input link_state_e link_state_i,

    // New flits from the framer
    output logic                   new_allowed_o,
    output logic       [SEQ_W-1:0] new_seq_o,
    input  logic                   new_take_i,
    input  flit_body_t             store_body_i,

    // Replayed flits to the framer
    output logic                   replay_due_o,
    output logic                   replay_ready_o,
    output logic       [SEQ_W-1:0] replay_seq_o,
    output flit_body_t             replay_body_o,
    input  logic                   replay_take_i,
    output logic       [SEQ_W-1:0] nop_seq_o,

    // Acks from the peer
    input logic      rx_ack_valid_i,
    input ack_info_t rx_ack_i,

    output logic      retrain_req_o,
    output stat_vec_t stat_o
);

  localparam int unsigned AddrW = $clog2(REPLAY_DEPTH);
  localparam int unsigned EntryW = $bits(flit_body_t);
  localparam int unsigned RetrainExpiries = 4;
  localparam int unsigned TimerW = $clog2(REPLAY_TIMEOUT + 1);

  typedef logic [SEQ_W-1:0] seq_t;

  seq_t next_q, next_d;
  seq_t oldest_q, oldest_d;
  logic go_back_q, go_back_d;
  seq_t replay_ptr_q, replay_ptr_d;
  logic sel_pending_q, sel_pending_d;
  seq_t sel_seq_q, sel_seq_d;
  logic last_was_nak_q, last_was_nak_d;
  ack_info_t last_nak_q, last_nak_d;
  logic [2:0] expiries_q, expiries_d;
  logic [TimerW-1:0] timer_q, timer_d;

  // Write of a new flit, the cycle after its take
  logic store_q;
  logic [AddrW-1:0] store_addr_q;

  logic link_down;
  logic ram_req, ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [EntryW-1:0] ram_rdata;
  seq_t due_seq;
  logic due;
  logic replay_read;
  logic ack_progress;
  logic ack_in_window;
  logic timer_expired;

  assign link_down = (link_state_i == LINK_DOWN);

  // Modular sequence distance, later minus earlier
  function automatic seq_t span(seq_t later, seq_t earlier);
    return later - earlier;
  endfunction

  function automatic seq_t seq_inc(seq_t seq);
    return seq + 1'b1;
  endfunction

  // Replay due and what a NOP announces
  assign due = sel_pending_q || go_back_q;
  assign due_seq = sel_pending_q ? sel_seq_q : replay_ptr_q;

  assign new_allowed_o = (span(next_q, oldest_q) < seq_t'(REPLAY_DEPTH));
  assign new_seq_o = next_q;
  assign replay_due_o = due;
  assign replay_seq_o = due_seq;
  assign replay_ready_o = due && !store_q;
  assign replay_body_o = flit_body_t'(ram_rdata);
  assign nop_seq_o = sel_pending_q ? sel_seq_q : (go_back_q ? replay_ptr_q : next_q);

  // The RAM port goes to the store first, and a replay waits for it
  assign replay_read = due && !store_q && !link_down;
  assign ram_req = store_q || replay_read;
  assign ram_we = store_q;
  assign ram_addr = store_q ? store_addr_q : due_seq[AddrW-1:0];

  fdl_ram_1p #(
      .WIDTH(EntryW),
      .DEPTH(REPLAY_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(store_body_i),
      .rdata_o(ram_rdata)
  );

  assign ack_in_window = span(rx_ack_i.ack_seq, oldest_q) <= span(next_q, oldest_q);
  assign timer_expired = (timer_q == TimerW'(REPLAY_TIMEOUT));

  always_comb begin
    seq_t advance;
    seq_t old_oldest;

    advance = span(rx_ack_i.ack_seq, oldest_q);
    old_oldest = oldest_q;
    next_d = next_q;
    oldest_d = oldest_q;
    go_back_d = go_back_q;
    replay_ptr_d = replay_ptr_q;
    sel_pending_d = sel_pending_q;
    sel_seq_d = sel_seq_q;
    last_was_nak_d = last_was_nak_q;
    last_nak_d = last_nak_q;
    expiries_d = expiries_q;
    ack_progress = 1'b0;

    // Flits sent this cycle
    if (new_take_i) begin
      next_d = seq_inc(next_q);
    end
    if (replay_take_i) begin
      if (sel_pending_q) begin
        sel_pending_d = 1'b0;
      end else begin
        replay_ptr_d = seq_inc(replay_ptr_q);
        if (seq_inc(replay_ptr_q) == next_q) begin
          go_back_d = 1'b0;
        end
      end
    end

    // Timer expiry goes back to the oldest flit
    if (timer_expired) begin
      sel_pending_d = 1'b0;
      go_back_d = (oldest_q != next_q);
      replay_ptr_d = oldest_q;
      if (expiries_q != 3'(RetrainExpiries)) begin
        expiries_d = expiries_q + 1'b1;
      end
    end

    // Cumulative ack: ack_seq is the next sequence the peer expects
    if (rx_ack_valid_i && ack_in_window) begin
      if (advance != '0) begin
        ack_progress = 1'b1;
        oldest_d = rx_ack_i.ack_seq;
        expiries_d = '0;
        if (go_back_d && span(replay_ptr_d, old_oldest) < advance) begin
          go_back_d = (oldest_d != next_d);
          replay_ptr_d = oldest_d;
        end
        if (sel_pending_d && span(sel_seq_d, old_oldest) < advance) begin
          sel_pending_d = 1'b0;
        end
      end

      // A nak repeats unchanged in every header, so we act on it once. It is
      // new after an ack, or when its type, sequence or identifier changes.
      last_was_nak_d = (rx_ack_i.ack_type != ACK_ACK);
      last_nak_d = rx_ack_i;
      if (rx_ack_i.ack_type != ACK_ACK && (!last_was_nak_q || rx_ack_i != last_nak_q)) begin
        if (rx_ack_i.ack_type == ACK_GBN) begin
          sel_pending_d = 1'b0;
          go_back_d = (rx_ack_i.ack_seq != next_d);
          replay_ptr_d = rx_ack_i.ack_seq;
        end else if (rx_ack_i.ack_seq != next_d) begin
          sel_pending_d = 1'b1;
          sel_seq_d = rx_ack_i.ack_seq;
        end
      end
    end
  end

  // Replay timer: runs while flits are unacknowledged and no replay is due
  always_comb begin
    timer_d = timer_q;
    if (ack_progress || due || timer_expired || oldest_q == next_q || link_state_i != LINK_UP) begin
      timer_d = '0;
    end else begin
      timer_d = timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      oldest_q <= '0;
      go_back_q <= 1'b0;
      replay_ptr_q <= '0;
      sel_pending_q <= 1'b0;
      sel_seq_q <= '0;
      last_was_nak_q <= 1'b0;
      last_nak_q <= '0;
      expiries_q <= '0;
      timer_q <= '0;
      store_q <= 1'b0;
      store_addr_q <= '0;
    end else if (link_down) begin
      next_q <= '0;
      oldest_q <= '0;
      go_back_q <= 1'b0;
      replay_ptr_q <= '0;
      sel_pending_q <= 1'b0;
      sel_seq_q <= '0;
      last_was_nak_q <= 1'b0;
      last_nak_q <= '0;
      expiries_q <= '0;
      timer_q <= '0;
      store_q <= 1'b0;
      store_addr_q <= '0;
    end else begin
      next_q <= next_d;
      oldest_q <= oldest_d;
      go_back_q <= go_back_d;
      replay_ptr_q <= replay_ptr_d;
      sel_pending_q <= sel_pending_d;
      sel_seq_q <= sel_seq_d;
      last_was_nak_q <= last_was_nak_d;
      last_nak_q <= last_nak_d;
      expiries_q <= expiries_d;
      timer_q <= timer_d;
      store_q <= new_take_i;
      if (new_take_i) begin
        store_addr_q <= next_q[AddrW-1:0];
      end
    end
  end

  assign retrain_req_o = (expiries_q == 3'(RetrainExpiries));

  always_comb begin
    stat_o = '0;
    stat_o[STAT_REPLAY_TIMER] = timer_expired;
  end

  // Window and handshakes
  `FDL_ASSERT(a_window_in_depth, span(next_q, oldest_q) <= seq_t'(REPLAY_DEPTH))
  `FDL_ASSERT(a_sequence_steps, new_take_i |=> next_q == $past(next_q) + 1'b1 || link_down)
  `FDL_ASSERT(a_new_needs_room, new_take_i |-> new_allowed_o && !due)
  `FDL_ASSERT(a_replay_needs_data, replay_take_i |-> replay_ready_o)
  `FDL_ASSERT(a_one_take, !(new_take_i && replay_take_i))
  `FDL_ASSERT(a_replay_ptr_in_window, go_back_q |-> span(replay_ptr_q, oldest_q) < span(next_q,
                                                                                        oldest_q))
  `FDL_ASSERT(a_sel_in_window, sel_pending_q |-> span(sel_seq_q, oldest_q) < span(next_q, oldest_q))
  `FDL_ASSERT(a_nothing_due_when_acked, oldest_q == next_q |-> !due)
  `FDL_ASSERT_KNOWN(a_ack_known, rx_ack_valid_i)
  `FDL_COVER(c_ack_outside_window, rx_ack_valid_i && !ack_in_window)
  `FDL_COVER(c_selective, replay_take_i && sel_pending_q)
  `FDL_COVER(c_go_back, replay_take_i && !sel_pending_q)
  `FDL_COVER(c_window_full, !new_allowed_o)
  `FDL_COVER(c_timer_expired, timer_expired)
  `FDL_COVER(c_back_to_back, replay_take_i && $past(replay_take_i) && !sel_pending_q)

endmodule
