// Transmit link (packer, framer, replay buffer, link state) against a peer model
//
// The peer model deinterleaves every flit, checks its CRC with a bit-serial
// reference, runs its own receive side of the replay protocol and returns
// acks and naks after a fixed delay. Flits are corrupted at random and in
// bursts, so selective replay, go-back-N and the replay timer all run.

module tb_fdl_tx_link #(
    parameter int unsigned ReplayDepth = 256,
    parameter string TestName = "tx_link"
);
  import fdl_pkg::*;

  localparam int unsigned NumP = 2000;
  localparam int unsigned NumNp = 1500;
  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned ReplayTimeout = 400;
  localparam int unsigned ReturnDelay = 40;
  localparam int unsigned HoldDepth = 128;
  localparam int unsigned NakBudget = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic phy_link_up = 1'b0;
  logic sw_link_down = 1'b0;
  logic credits_ready = 1'b0;
  logic rx_flit_good = 1'b0;
  link_state_e link_state;
  logic phy_retrain;

  logic [1:0] p_valid = '0;
  tx_chunk_t p_chunk[2];
  logic p_ready;
  logic np_valid = 1'b0;
  tx_np_tlp_t np_tlp;
  logic np_ready;
  xlat_tag_t xlat_release[3];
  logic [1:0] tlp_count;

  logic slot;
  logic phy_tx_valid;
  logic [FLIT_W-1:0] phy_tx_flit;

  ack_info_t ack_info;
  logic rx_ack_valid = 1'b0;
  ack_info_t rx_ack;
  credit_update_t cu;
  logic cu_taken;
  logic flit_boundary;
  logic retrain_req;
  stat_vec_t framer_stat, replay_stat;

  logic flit_full, flit_partial, flit_take;
  flit_body_t flit_body;
  logic new_allowed, new_take, replay_due, replay_ready, replay_take;
  logic [SEQ_W-1:0] new_seq, replay_seq, nop_seq;
  flit_body_t replay_body;

  fdl_link_ctrl u_link_ctrl (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .phy_link_up_i   (phy_link_up),
      .sw_link_down_i  (sw_link_down),
      .sw_retrain_i    (1'b0),
      .retrain_req_i   (retrain_req),
      .rx_retrain_req_i(1'b0),
      .credits_ready_i (credits_ready),
      .rx_flit_good_i  (rx_flit_good),
      .link_state_o    (link_state),
      .phy_retrain_o   (phy_retrain)
  );

  fdl_flit_packer u_packer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_state_i  (link_state),
      .p_valid_i     (p_valid),
      .p_chunk_i     (p_chunk),
      .p_ready_o     (p_ready),
      .np_valid_i    (np_valid),
      .np_tlp_i      (np_tlp),
      .np_ready_o    (np_ready),
      .flit_full_o   (flit_full),
      .flit_partial_o(flit_partial),
      .flit_take_i   (flit_take),
      .flit_body_o   (flit_body),
      .xlat_release_o(xlat_release),
      .tlp_count_o   (tlp_count)
  );

  fdl_flit_framer u_framer (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_state_i   (link_state),
      .phy_tx_ready_i (slot),
      .phy_tx_valid_o (phy_tx_valid),
      .phy_tx_flit_o  (phy_tx_flit),
      .flit_full_i    (flit_full),
      .flit_partial_i (flit_partial),
      .flit_take_o    (flit_take),
      .flit_body_i    (flit_body),
      .new_allowed_i  (new_allowed),
      .new_seq_i      (new_seq),
      .new_take_o     (new_take),
      .replay_due_i   (replay_due),
      .replay_ready_i (replay_ready),
      .replay_seq_i   (replay_seq),
      .replay_body_i  (replay_body),
      .replay_take_o  (replay_take),
      .nop_seq_i      (nop_seq),
      .ack_info_i     (ack_info),
      .ack_taken_o    (),
      .cu_i           (cu),
      .cu_taken_o     (cu_taken),
      .flit_boundary_o(flit_boundary),
      .stat_o         (framer_stat)
  );

  fdl_replay_buffer #(
      .REPLAY_DEPTH  (ReplayDepth),
      .REPLAY_TIMEOUT(ReplayTimeout)
  ) u_replay (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_state_i  (link_state),
      .new_allowed_o (new_allowed),
      .new_seq_o     (new_seq),
      .new_take_i    (new_take),
      .store_body_i  (flit_body),
      .replay_due_o  (replay_due),
      .replay_ready_o(replay_ready),
      .replay_seq_o  (replay_seq),
      .replay_body_o (replay_body),
      .replay_take_i (replay_take),
      .nop_seq_o     (nop_seq),
      .rx_ack_valid_i(rx_ack_valid),
      .rx_ack_i      (rx_ack),
      .retrain_req_o (retrain_req),
      .stat_o        (replay_stat)
  );

  always #1 clk = ~clk;

  `include "tlp_stream.svh"

  int unsigned offer_percent = 70;
  int unsigned error_percent = 0;
  logic drop_everything = 1'b0;
  logic ack_blackout = 1'b0;
  logic nak_loss = 1'b0;
  logic checking = 1'b1;

  // Slots, 25 in every 48 cycles
  assign slot = ((cycles * 25) / 48) != (((cycles + 1) * 25) / 48);

  // Lanes: an offer stays until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid  <= '0;
      np_valid <= 1'b0;
    end else begin
      logic [1:0] p_next;
      if (p_valid[0] && p_ready) begin
        note_chunk_accepted(chunk_q.pop_front());
        if (p_valid[1]) note_chunk_accepted(chunk_q.pop_front());
        p_next = '0;
      end else begin
        p_next = p_valid;
      end
      if (p_next == '0 && chunk_q.size() != 0 && $urandom_range(99) < offer_percent) begin
        p_next[0] = 1'b1;
        p_next[1] = (chunk_q.size() > 1) && ($urandom_range(3) != 0);
      end
      p_valid <= p_next;
      p_chunk[0] <= (chunk_q.size() > 0) ? chunk_q[0] : 'x;
      p_chunk[1] <= (chunk_q.size() > 1) ? chunk_q[1] : 'x;

      if (np_valid && np_ready) note_np_accepted(np_q.pop_front());
      if (!(np_valid && !np_ready)) begin
        np_valid <= (np_q.size() > 0) && ($urandom_range(99) < offer_percent);
        np_tlp   <= (np_q.size() > 0) ? np_q[0] : 'x;
      end
    end
  end

  // Credit updates: a counter that steps whenever one is taken
  logic [CREDIT_W-1:0] cu_count = '0;
  assign cu = '{cu_valid: 1'b1, cu_sel: CU_P_HDR_VC0, cu_value: cu_count};
  always @(posedge clk) if (cu_taken) cu_count <= cu_count + 1'b1;

  // Local checker's ack info: a fixed pattern, checked in every header
  assign ack_info = '{ack_type: ACK_ACK, ack_seq: SEQ_W'(cycles[15:4]), nak_id: cycles[3]};

  // Bit-serial CRC reference
  function automatic logic [CRC_W-1:0] serial_crc(input logic [CRC_COVER_W-1:0] data);
    logic [CRC_W-1:0] state;
    logic feedback;
    state = CRC_INIT;
    for (int b = 0; b < CRC_COVER_BYTES; b++) begin
      for (int k = 7; k >= 0; k--) begin
        feedback = state[CRC_W-1] ^ data[8*b+k];
        state = state << 1;
        if (feedback) state ^= CRC_POLY;
      end
    end
    return state ^ CRC_XOROUT;
  endfunction

  // Peer receive side of the replay protocol
  typedef enum {
    PEER_ACKING,
    PEER_SELECTIVE,
    PEER_GO_BACK
  } peer_mode_e;

  peer_mode_e peer_mode = PEER_ACKING;
  logic [SEQ_W-1:0] peer_expected = '0;
  logic [SEQ_W-1:0] peer_hold_next = '0;
  logic peer_nak_id = 1'b0;
  logic peer_nak_sent = 1'b1;
  int unsigned replaced_naks = 0;
  flit_body_t peer_hold[int];

  int unsigned sent_flits = 0;
  int unsigned sent_nops = 0;
  int unsigned sent_replays = 0;
  int unsigned bad_flits = 0;
  int unsigned selective_naks = 0;
  int unsigned go_back_naks = 0;
  int unsigned delivered = 0;
  int unsigned duplicates = 0;
  int unsigned init_flits = 0;
  int unsigned budget_checks = 0;
  int unsigned worst_budget = 0;
  int unsigned timer_expiries = 0;
  int unsigned window_full_cycles = 0;
  int unsigned nak_events = 0;
  int unsigned ack_overtook = 0;
  int unsigned idle_replays;
  int unsigned idle_expiries;
  logic retrain_seen = 1'b0;
  int unsigned rewinds = 0;
  logic [SEQ_W-1:0] newest_sent = '1;
  logic [SEQ_W-1:0] last_payload = '1;

  function automatic logic [SEQ_W-1:0] seq_span(logic [SEQ_W-1:0] later, logic [SEQ_W-1:0] earlier);
    return later - earlier;
  endfunction

  // A nak that no header has carried yet is replaced under its identifier
  task automatic peer_nak(input peer_mode_e mode);
    if (peer_nak_sent) begin
      peer_nak_id   = !peer_nak_id;
      peer_nak_sent = 1'b0;
    end else begin
      replaced_naks++;
    end
    peer_mode = mode;
    if (mode == PEER_GO_BACK) begin
      peer_hold.delete();
      go_back_naks++;
    end else begin
      peer_hold_next = peer_expected + 1'b1;
      selective_naks++;
    end
  endtask

  function automatic ack_type_e peer_ack_type();
    case (peer_mode)
      PEER_ACKING: return ACK_ACK;
      PEER_SELECTIVE: return ACK_SNAK;
      default: return ACK_GBN;
    endcase
  endfunction

  task automatic peer_deliver(input flit_body_t body);
    delivered++;
    if (checking) unpack_flit(body, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic peer_payload(input logic [SEQ_W-1:0] seq, input flit_body_t body);
    logic [SEQ_W-1:0] ahead;
    logic [SEQ_W-1:0] held;
    ahead = seq_span(seq, peer_expected);
    if (ahead >= SEQ_W'(SEQ_MOD / 2)) begin
      duplicates++;
      return;
    end
    unique case (peer_mode)
      PEER_ACKING: begin
        if (ahead == 0) begin
          peer_deliver(body);
          peer_expected++;
        end else if (ahead == 1) begin
          peer_nak(PEER_SELECTIVE);
          peer_hold[int'(seq)] = body;
          peer_hold_next = seq + 1'b1;
        end else begin
          peer_nak(PEER_GO_BACK);
        end
      end
      PEER_SELECTIVE: begin
        held = seq_span(peer_hold_next, peer_expected);
        if (ahead == 0) begin
          peer_deliver(body);
          peer_expected++;
          while (peer_expected != peer_hold_next) begin
            peer_deliver(peer_hold[int'(peer_expected)]);
            peer_hold.delete(int'(peer_expected));
            peer_expected++;
          end
          peer_mode = PEER_ACKING;
        end else if (ahead < held) begin
          duplicates++;
        end else if (ahead == held && int'(held) < HoldDepth) begin
          peer_hold[int'(seq)] = body;
          peer_hold_next = seq + 1'b1;
        end else begin
          peer_nak(PEER_GO_BACK);
        end
      end
      default: begin
        if (ahead == 0) begin
          peer_deliver(body);
          peer_expected++;
          peer_mode = PEER_ACKING;
        end
      end
    endcase
  endtask

  task automatic peer_nop(input logic [SEQ_W-1:0] seq);
    logic [SEQ_W-1:0] ahead;
    ahead = seq_span(seq, peer_expected);
    if (ahead >= SEQ_W'(SEQ_MOD / 2)) return;
    if (peer_mode == PEER_ACKING) begin
      if (ahead == 1) peer_nak(PEER_SELECTIVE);
      else if (ahead > 1) peer_nak(PEER_GO_BACK);
    end else if (peer_mode == PEER_SELECTIVE) begin
      if (ahead > seq_span(peer_hold_next, peer_expected)) peer_nak(PEER_GO_BACK);
    end
  endtask

  task automatic peer_bad();
    bad_flits++;
    if (peer_mode == PEER_ACKING) peer_nak(PEER_SELECTIVE);
    else if (peer_mode == PEER_SELECTIVE) peer_nak(PEER_GO_BACK);
  endtask

  // Return path state
  ack_info_t return_line[ReturnDelay];
  logic return_valid[ReturnDelay];
  logic nak_pending = 1'b0;
  logic [SEQ_W-1:0] nak_seq;
  int unsigned nak_cycle;
  logic last_was_nak = 1'b0;
  ack_info_t last_header;
  logic header_now;

  // Replayed flits of one run go out in consecutive slots: a NOP between the
  // replays of sequence s and s + 1 is an error
  typedef enum {
    WIRE_NOP,
    WIRE_NEW,
    WIRE_REPLAY
  } wire_kind_e;
  wire_kind_e wire_last = WIRE_NOP;
  wire_kind_e wire_before_last = WIRE_NOP;
  logic [SEQ_W-1:0] replay_last_seq = '0;
  int unsigned replay_last_cycle = 0;
  int unsigned replay_runs = 0;
  int unsigned replay_pairs = 0;
  int unsigned replay_gaps = 0;

  task automatic note_wire(input wire_kind_e kind, input logic [SEQ_W-1:0] seq);
    if (kind == WIRE_REPLAY) begin
      if (wire_last == WIRE_REPLAY && seq == replay_last_seq + 1'b1) begin
        replay_runs++;
        if (cycles == replay_last_cycle + 1) replay_pairs++;
      end
      if (wire_last == WIRE_NOP && wire_before_last == WIRE_REPLAY &&
          seq == replay_last_seq + 1'b1) begin
        $error("NOP flit between replayed flits %0d and %0d", replay_last_seq, seq);
        replay_gaps++;
        errors++;
      end
      replay_last_seq = seq;
      replay_last_cycle = cycles;
    end
    wire_before_last = wire_last;
    wire_last = kind;
  endtask

  // Flits on the wire
  int unsigned burst_count = 0;
  always @(posedge clk) begin
    if (rst_n && phy_tx_valid) begin
      logic [FEC_DATA_BYTES*8-1:0] logical;
      flit_hdr_t hdr;
      flit_body_t body;
      logic [CRC_W-1:0] crc;
      logic corrupt;

      // Deinterleave and check the parity bytes are left zero
      for (int b = 0; b < FEC_DATA_BYTES; b++) begin
        int unsigned base;
        base = (b % 3 == 0) ? 0 : ((b % 3 == 1) ? 86 : 171);
        logical[8*b+:8] = phy_tx_flit[8*(base+b/3)+:8];
      end
      if (phy_tx_flit[8*84+:16] != '0 || phy_tx_flit[8*169+:16] != '0 ||
          phy_tx_flit[8*254+:16] != '0) begin
        $error("parity bytes not zero");
        errors++;
      end
      for (int b = 0; b < CRC_BYTES; b++) crc[CRC_W-8-8*b+:8] = logical[8*(CRC_OFFSET+b)+:8];
      if (crc !== serial_crc(logical[CRC_COVER_W-1:0])) begin
        $error("flit CRC %h, expected %h", crc, serial_crc(logical[CRC_COVER_W-1:0]));
        errors++;
      end

      hdr = flit_hdr_t'(logical[FLIT_HDR_W-1:0]);
      body.tlp_space = logical[FLIT_HDR_W+:TLP_SPACE_W];
      body.first_start = hdr.first_start;
      sent_flits++;

      // Header fields the framer copies
      if (seq_span(SEQ_W'(cycles >> 4), hdr.ack_seq) > 1) begin
        $error("ack_seq %0d is stale", hdr.ack_seq);
        errors++;
      end
      if (!hdr.cu_valid || hdr.cu_sel != CU_P_HDR_VC0) begin
        $error("credit update missing");
        errors++;
      end

      if (link_state == LINK_INIT && hdr.flit_type != FLIT_NOP) begin
        $error("payload flit during link init");
        errors++;
      end
      if (link_state == LINK_INIT) init_flits++;
      if (hdr.flit_type == FLIT_NOP) begin
        sent_nops++;
        if (body.tlp_space != '0 || hdr.first_start != FIRST_START_NONE) begin
          $error("NOP flit carries data");
          errors++;
        end
      end
      if (framer_stat[STAT_REPLAY_TX]) sent_replays++;

      // A nak or a timer expiry rewinds the transmitter once
      if (hdr.flit_type == FLIT_NOP) note_wire(WIRE_NOP, hdr.seq);
      if (hdr.flit_type == FLIT_PAYLOAD) begin
        logic [SEQ_W-1:0] lead;
        lead = seq_span(hdr.seq, newest_sent);
        note_wire((lead == 1) ? WIRE_NEW : WIRE_REPLAY, hdr.seq);
        if (lead == 0 || lead >= SEQ_W'(SEQ_MOD / 2)) begin
          if (seq_span(last_payload, hdr.seq) < SEQ_W'(SEQ_MOD / 2)) rewinds++;
          else if (hdr.seq != last_payload + 1'b1) ack_overtook++;
        end else if (lead != 1) begin
          $error("payload flit %0d skips ahead of %0d", hdr.seq, newest_sent);
          errors++;
        end else begin
          newest_sent = hdr.seq;
        end
        last_payload = hdr.seq;
      end

      // Replacement budget after a nak
      if (nak_pending && hdr.flit_type == FLIT_PAYLOAD && hdr.seq == nak_seq) begin
        int unsigned took;
        took = cycles - nak_cycle;
        budget_checks++;
        if (took > worst_budget) worst_budget = took;
        if (took > NakBudget) begin
          $error("replacement for %0d sent %0d cycles after the nak", nak_seq, took);
          errors++;
        end
        nak_pending = 1'b0;
      end

      // Channel faults: single errors and short bursts
      corrupt = drop_everything;
      if (burst_count != 0) begin
        corrupt = 1'b1;
        burst_count--;
      end else if ($urandom_range(999) < error_percent) begin
        corrupt = 1'b1;
        if ($urandom_range(4) == 0) burst_count = $urandom_range(1, 3);
      end

      if (corrupt) begin
        peer_bad();
      end else if (hdr.flit_type == FLIT_NOP) begin
        peer_nop(hdr.seq);
      end else begin
        peer_payload(hdr.seq, body);
      end
    end
  end

  // Return path: the peer's header arrives ReturnDelay cycles later, once
  // per slot

  always @(posedge clk) begin
    if (!rst_n || link_state == LINK_DOWN) begin
      rx_ack_valid <= 1'b0;
      foreach (return_valid[i]) return_valid[i] = 1'b0;
      last_was_nak = 1'b0;
      nak_pending  = 1'b0;
    end else begin
      for (int i = ReturnDelay - 1; i > 0; i--) begin
        return_line[i]  = return_line[i-1];
        return_valid[i] = return_valid[i-1];
      end
      return_line[0] = '{ack_type: peer_ack_type(), ack_seq: peer_expected, nak_id: peer_nak_id};
      // The peer's own slots do not line up with ours, so it may see two
      // flits between two of its headers
      header_now = slot && ($urandom_range(1) != 0);
      if (header_now) peer_nak_sent = 1'b1;
      return_valid[0] = header_now && !drop_everything && !ack_blackout &&
          !(nak_loss && return_line[0].ack_type != ACK_ACK);
      rx_ack_valid <= return_valid[ReturnDelay-1];
      rx_ack <= return_line[ReturnDelay-1];
      if (return_valid[ReturnDelay-1]) begin
        ack_info_t header;
        header = return_line[ReturnDelay-1];
        if (header.ack_type != ACK_ACK && (!last_was_nak || header != last_header)) begin
          nak_pending = 1'b1;
          nak_seq = header.ack_seq;
          nak_cycle = cycles + 1;
          nak_events++;
        end
        last_was_nak = (header.ack_type != ACK_ACK);
        last_header  = header;
      end
    end
  end

  always @(posedge clk) if (rst_n && link_state == LINK_UP && !new_allowed) window_full_cycles++;

  always @(posedge clk) if (replay_stat[STAT_REPLAY_TIMER]) timer_expiries++;

  always @(posedge clk) if (rst_n && phy_retrain && !drop_everything) retrain_seen <= 1'b1;

  // Nothing reaches the PHY while the link is down or in reset
  always @(posedge clk) begin
    if ((!rst_n || link_state == LINK_DOWN) && phy_tx_valid) begin
      $error("flit sent while the link is down");
      errors++;
    end
  end

  // Translation tags and TLP starts from the packer
  int unsigned tlp_count_sum = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      check_releases(xlat_release);
      tlp_count_sum += int'(tlp_count);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  initial begin
    int unsigned seed;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = TestName;
    void'($urandom(seed));

    for (int n = 0; n < NumP; n++) make_posted();
    for (int n = 0; n < NumNp; n++) make_non_posted();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);

    // Link up: NOP flits in init, then traffic
    phy_link_up <= 1'b1;
    repeat (60) @(posedge clk);
    if ($test$plusargs("credits_first")) begin
      // Credit limits alone must not end init
      credits_ready <= 1'b1;
      repeat (30) @(posedge clk);
      if (link_state != LINK_INIT) begin
        $error("link left init on credits alone");
        errors++;
      end
      rx_flit_good <= 1'b1;
    end else if ($test$plusargs("peer_first")) begin
      // The peer's good flit is remembered until the credit limits are in
      rx_flit_good <= 1'b1;
      @(posedge clk);
      rx_flit_good <= 1'b0;
      repeat (30) @(posedge clk);
      if (link_state != LINK_INIT) begin
        $error("link left init before the credit limits were in");
        errors++;
      end
      credits_ready <= 1'b1;
    end else begin
      rx_flit_good  <= 1'b1;
      credits_ready <= 1'b1;
    end
    @(posedge clk);
    rx_flit_good <= 1'b0;
    wait (link_state == LINK_UP);
    if (init_flits == 0) begin
      $error("no NOP flits during link init");
      errors++;
    end

    // Clean link, then random errors and bursts
    repeat (1000) @(posedge clk);
    if (nak_events != 0 || sent_replays != 0) begin
      $error("clean link gave %0d naks and %0d replays", nak_events, sent_replays);
      errors++;
    end
    error_percent = 40;

    // Lost acks: the timer goes back to flits the peer already holds, and
    // the acks that follow overtake the replay
    repeat (800) @(posedge clk);
    error_percent = 0;
    ack_blackout  = 1'b1;
    repeat (ReplayTimeout + 150) @(posedge clk);
    ack_blackout = 1'b0;
    repeat (100) @(posedge clk);

    // Lost nak headers: the timer recovers, and the next nak may carry the
    // identifier the transmitter saw last
    error_percent = 40;
    nak_loss = 1'b1;
    repeat (2 * ReplayTimeout) @(posedge clk);
    nak_loss = 1'b0;

    wait (chunk_q.size() == 0 && np_q.size() == 0);
    error_percent = 0;
    repeat (1000) @(posedge clk);

    // Everything is acknowledged by now, so an idle link replays nothing
    idle_replays  = sent_replays;
    idle_expiries = timer_expiries;
    repeat (1500) @(posedge clk);
    if (sent_replays != idle_replays || timer_expiries != idle_expiries || retrain_seen) begin
      $error("idle link replayed %0d flits, %0d timer expiries, retrain %b",
             sent_replays - idle_replays, timer_expiries - idle_expiries, retrain_seen);
      errors++;
    end

    if (expected_p.size() != 0 || expected_np.size() != 0) begin
      $error("%0d posted and %0d NP TLPs never delivered", expected_p.size(), expected_np.size());
      errors++;
    end
    if (selective_naks == 0 || go_back_naks == 0 || sent_replays == 0) begin
      $error("replay not exercised: %0d selective, %0d go-back naks, %0d replays", selective_naks,
             go_back_naks, sent_replays);
      errors++;
    end
    if (replaced_naks == 0) begin
      $error("no nak was replaced under its identifier");
      errors++;
    end
    if (ack_overtook == 0) begin
      $error("no ack overtook a go-back replay");
      errors++;
    end
    if (rewinds > nak_events + timer_expiries) begin
      $error("%0d rewinds for %0d naks and %0d timer expiries", rewinds, nak_events,
             timer_expiries);
      errors++;
    end
    if (ReplayDepth < 64 && window_full_cycles == 0) begin
      $error("the replay window never filled");
      errors++;
    end
    if (budget_checks == 0) begin
      $error("no replacement budget measured");
      errors++;
    end

    // Dead channel: the timer goes back four times, then the link retrains
    checking = 1'b0;
    drop_everything = 1'b1;
    for (int n = 0; n < 20; n++) make_posted();
    wait (phy_retrain);
    if (timer_expiries < 4) begin
      $error("retrain after %0d timer expiries", timer_expiries);
      errors++;
    end
    repeat (10) @(posedge clk);
    phy_link_up <= 1'b0;
    repeat (2) @(posedge clk);
    if (link_state != LINK_DOWN) begin
      $error("link not down after the PHY dropped");
      errors++;
    end
    repeat (50) @(posedge clk);

    // Tags of everything the packer accepted are out, link down included
    check_all_released();
    if (tlp_count_sum != tlps_placed) begin
      $error("TLP start count %0d, %0d TLPs placed", tlp_count_sum, tlps_placed);
      errors++;
    end
    if (replay_pairs == 0) begin
      $error("no two replayed flits went out in slots one cycle apart");
      errors++;
    end

    $display("flits %0d (NOP %0d, replayed %0d), bad %0d, naks %0d selective %0d go-back",
             sent_flits, sent_nops, sent_replays, bad_flits, selective_naks, go_back_naks);
    $display("TLPs %0d posted %0d NP delivered, three-flit %0d, duplicates dropped %0d", got_p,
             got_np, three_flit_tlps, duplicates);
    $display("replacement budget: %0d naks, worst %0d cycles; timer expiries %0d", budget_checks,
             worst_budget, timer_expiries);
    $display("replay depth %0d, window full in %0d cycles, %0d rewinds for %0d naks", ReplayDepth,
             window_full_cycles, rewinds, nak_events);
    $display("acks that overtook a go-back replay %0d", ack_overtook);
    $display("naks replaced under their identifier %0d", replaced_naks);
    $display("replayed flits in consecutive slots %0d, one cycle apart %0d; NOPs between them %0d",
             replay_runs, replay_pairs, replay_gaps);
    $display("translation tags released: %0d NP, %0d posted", tags_released[0], tags_released[1]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
