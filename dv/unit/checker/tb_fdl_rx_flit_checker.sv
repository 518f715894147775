// Unit testbench of the receive flit checker with a peer transmitter and a lossy channel

module tb_fdl_rx_flit_checker #(
    parameter int HOLD = 128
);
  import fdl_pkg::*;

  localparam int SeqMod = 1024;
  // Edges from driving a flit to the end of the checker's decision cycle. The
  // exact check then wants the nak in the header value one cycle later, five
  // cycles after the flit was at the pins, against a budget of ten.
  localparam int DecisionDelay = 5;
  localparam int ReturnDelay = 24;
  localparam int ReplayTimeout = 400;

  // ------------------------------------------------------------------
  // Reference CRC, shared with the CRC test

  `include "crc64_serial.svh"

  // Logical flit to the PHY's group layout
  function automatic logic [FLIT_W-1:0] interleave(logic [FEC_DATA_BYTES*8-1:0] logical);
    logic [FLIT_W-1:0] wire_flit = '0;
    int base[3] = '{0, 86, 171};
    for (int b = 0; b < FEC_DATA_BYTES; b++) begin
      wire_flit[8*(base[b%3]+b/3)+:8] = logical[8*b+:8];
    end
    return wire_flit;
  endfunction

  // ------------------------------------------------------------------
  // DUT

  logic clk, rst_n;
  logic phy_valid, link_down, ack_taken;
  logic [FLIT_W-1:0] phy_flit;
  logic [2:0] phy_corrected, phy_uncorrectable;
  ack_info_t ack_info, rx_ack;
  logic rx_ack_valid, rx_cu_valid, rx_flit_good;
  credit_update_t rx_cu;
  logic flit_valid, flit_ready;
  flit_body_t flit_out;
  stat_vec_t  stat;

  fdl_rx_flit_checker #(
      .HOLD_FLITS(HOLD)
  ) dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .phy_rx_valid_i            (phy_valid),
      .phy_rx_flit_i             (phy_flit),
      .phy_rx_fec_corrected_i    (phy_corrected),
      .phy_rx_fec_uncorrectable_i(phy_uncorrectable),
      .link_down_i               (link_down),
      .ack_info_o                (ack_info),
      .ack_taken_i               (ack_taken),
      .rx_ack_valid_o            (rx_ack_valid),
      .rx_ack_o                  (rx_ack),
      .rx_cu_valid_o             (rx_cu_valid),
      .rx_cu_o                   (rx_cu),
      .rx_flit_good_o            (rx_flit_good),
      .flit_valid_o              (flit_valid),
      .flit_o                    (flit_out),
      .flit_ready_i              (flit_ready),
      .stat_o                    (stat)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ------------------------------------------------------------------
  // Settings

  int unsigned seed;
  int num_payload, send_pct, drop_pct, uncorrectable_pct, crc_pct, corrected_pct, dup_pct;
  int ready_pct, window, burst_pct, lose_left, nop_pct;
  bit exact;
  bit quiet;
  bit force_send;
  bit wrap_error;
  int wrap_error_at;
  int wrap_naks;

  // Directed case from the replay models' counterexamples, named by +case
  typedef enum int {
    STEP_NEW_BAD,
    STEP_NEW_GOOD,
    STEP_NEW_LOST,
    STEP_NOP,
    STEP_NOP_AT_CASE_SEQ,
    STEP_WAIT_SELECTIVE_REPLAY,
    STEP_WAIT_RECOVERY
  } step_e;

  localparam int CaseStartFlits = 200;

  string case_name;
  step_e case_steps[$];
  int case_step;
  int case_seq;
  int case_later_seq;
  bit case_running;
  bit case_done;
  int case_no_stamp_until;
  int case_stamp_at;
  int timer_expiries;
  ack_info_t acted_naks[$];
  int case_gbn_at_start;

  // ------------------------------------------------------------------
  // Peer transmitter

  flit_body_t sent_body[SeqMod];
  int tx_next, tx_oldest, payload_made;
  int replay_ptr;
  bit go_back, sel_pending;
  int sel_seq;
  bit last_nak_id;
  int timer;
  ack_info_t returned[$];
  bit returned_stamped[$];

  function automatic int span(int later, int earlier);
    return (later - earlier + SeqMod) % SeqMod;
  endfunction

  function automatic flit_body_t random_body();
    flit_body_t body;
    for (int i = 0; i < TLP_SPACE_W / 32; i++) body.tlp_space[32*i+:32] = $urandom();
    body.first_start = 6'($urandom_range(0, 63));
    return body;
  endfunction

  // The peer takes the header the checker sends, after the return delay
  task automatic take_returned(ack_info_t header);
    int advance = span(int'(header.ack_seq), tx_oldest);
    if (advance > 0 && advance <= span(tx_next, tx_oldest)) begin
      tx_oldest = int'(header.ack_seq);
      timer = 0;
      if (go_back && span(replay_ptr, tx_oldest) >= span(tx_next, tx_oldest)) go_back = 0;
      if (go_back && span(tx_next, replay_ptr) > span(tx_next, tx_oldest)) replay_ptr = tx_oldest;
      if (sel_pending && span(sel_seq, tx_oldest) >= span(tx_next, tx_oldest)) sel_pending = 0;
    end
    if (header.ack_type == ACK_ACK) begin
      last_nak_id = header.nak_id;
    end else if (header.nak_id != last_nak_id) begin
      last_nak_id = header.nak_id;
      acted_naks.push_back(header);
      if (header.ack_type == ACK_GBN) begin
        sel_pending = 0;
        go_back = (int'(header.ack_seq) != tx_next);
        replay_ptr = int'(header.ack_seq);
      end else if (int'(header.ack_seq) != tx_next) begin
        sel_pending = 1;
        sel_seq = int'(header.ack_seq);
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Receiver reference model, stepped once per flit at the pins

  typedef enum int {
    M_ACKING,
    M_SELECTIVE,
    M_GO_BACK
  } model_mode_e;

  model_mode_e m_mode;
  int m_expected, m_hold_next;
  bit m_nak_id, m_sent, m_raised;
  int delivered, link_base;
  int m_snaks, m_gbns, m_dups, m_holdfull;
  int uncertain;

  function automatic bit model_room(int s);
    // The release pointer runs up to three flits ahead of what has been taken
    int from_taken = span(s, (delivered - link_base) % SeqMod);
    if (from_taken < HOLD) return 1;
    if (from_taken >= HOLD + 12) return 0;
    uncertain++;
    if (exact && uncertain == 1)
      $display("checker: hold buffer near full, the exact check no longer applies");
    return 0;
  endfunction

  // A nak that no header has carried yet keeps its identifier. A header stamped
  // in the same cycle counts as having carried it.
  task automatic model_nak(model_mode_e mode, bit stored);
    if (m_sent || ack_taken) m_nak_id = !m_nak_id;
    m_raised = 1;
    m_mode   = mode;
    if (mode == M_SELECTIVE) begin
      m_hold_next = (m_expected + 1 + int'(stored)) % SeqMod;
      m_snaks++;
    end else begin
      m_gbns++;
    end
  endtask

  task automatic model_step(bit bad, flit_hdr_t hdr);
    int s = int'(hdr.seq);
    int ahead = span(s, m_expected);
    bit forward = ahead < SeqMod / 2;
    int held = span(m_hold_next, m_expected);
    bit room;
    if (bad) begin
      if (m_mode == M_ACKING) model_nak(M_SELECTIVE, 0);
      else if (m_mode == M_SELECTIVE) model_nak(M_GO_BACK, 0);
      return;
    end
    if (hdr.flit_type == FLIT_NOP) begin
      if (!forward) return;
      if (m_mode == M_ACKING && ahead == 1) model_nak(M_SELECTIVE, 0);
      else if (m_mode == M_ACKING && ahead > 1) model_nak(M_GO_BACK, 0);
      else if (m_mode == M_SELECTIVE && ahead > held) model_nak(M_GO_BACK, 0);
      return;
    end
    if (!forward) begin
      m_dups++;
      return;
    end
    room = model_room(s);
    case (m_mode)
      M_ACKING: begin
        if (ahead == 0 && room) m_expected = (m_expected + 1) % SeqMod;
        else if (ahead == 1 && room) model_nak(M_SELECTIVE, 1);
        else begin
          if (!room) m_holdfull++;
          model_nak(M_GO_BACK, 0);
        end
      end
      M_SELECTIVE: begin
        if (ahead == 0 && room) begin
          if (m_hold_next < m_expected) wrap_naks++;
          m_expected = m_hold_next;
          m_mode = M_ACKING;
        end else if (ahead != 0 && ahead < held) m_dups++;
        else if (ahead == held && room) m_hold_next = (m_hold_next + 1) % SeqMod;
        else begin
          if (!room) m_holdfull++;
          model_nak(M_GO_BACK, 0);
        end
      end
      default: begin
        if (ahead == 0) begin
          if (room) begin
            m_expected = (m_expected + 1) % SeqMod;
            m_mode = M_ACKING;
          end else begin
            m_holdfull++;
            model_nak(M_GO_BACK, 0);
          end
        end
      end
    endcase
  endtask

  function automatic ack_info_t model_ack_info();
    ack_info_t info;
    info.ack_seq  = SEQ_W'(m_expected);
    info.nak_id   = m_nak_id;
    info.ack_type = (m_mode == M_SELECTIVE) ? ACK_SNAK : (m_mode == M_GO_BACK) ? ACK_GBN : ACK_ACK;
    return info;
  endfunction

  // ------------------------------------------------------------------
  // Channel and checks

  int errors, cycles;
  bit decide_bad[$];
  flit_hdr_t decide_hdr[$];
  int decide_at[$];
  int stamp_pct;
  flit_hdr_t expect_ack_hdr[$];
  int bad_flits, crc_corrupted, corrected_groups, flits_sent, dup_sent;
  int stat_bad, stat_corrected, stat_rx, stat_dup, stat_snak, stat_gbn, stat_crc, stat_full;
  int naks_checked;
  bit compare_on;
  bit force_bad;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic send_flit(flit_hdr_t hdr, flit_body_t body);
    logic [FEC_DATA_BYTES*8-1:0] logical;
    logic [63:0] crc;
    bit bad = 0;
    logic [2:0] unc = '0;
    logic [2:0] cor = '0;
    logical = '0;
    logical[FLIT_HDR_W-1:0] = hdr;
    logical[8*TLP_SPACE_OFFSET+:TLP_SPACE_W] = body.tlp_space;
    crc = flit_crc(logical[CRC_COVER_W-1:0]);
    for (int b = 0; b < CRC_BYTES; b++) logical[8*(CRC_OFFSET+b)+:8] = crc[63-8*b-:8];

    // A flit just before each wrap is corrupted if asked, so that the flits
    // held behind its selective nak cross the wrap
    if (force_bad) begin
      force_bad = 0;
      unc[0] = 1'b1;
      bad = 1;
    end else if (wrap_error && hdr.flit_type == FLIT_PAYLOAD && hdr.seq == SEQ_W'(SeqMod - 4) &&
        payload_made - wrap_error_at > 100) begin
      wrap_error_at = payload_made;
      unc[0] = 1'b1;
      bad = 1;
    end else if ($urandom_range(999) < uncorrectable_pct) begin
      unc[$urandom_range(2)] = 1'b1;
      if ($urandom_range(1)) logical[$urandom_range(FEC_DATA_BYTES*8-1)] ^= 1'b1;
      bad = 1;
    end else if ($urandom_range(999) < crc_pct) begin
      logical[$urandom_range(FEC_DATA_BYTES*8-1)] ^= 1'b1;
      bad = 1;
      crc_corrupted++;
    end
    if ($urandom_range(999) < corrected_pct) begin
      cor = 3'($urandom_range(1, 7));
      corrected_groups += $countones(cor);
    end
    if (bad) bad_flits++;
    flits_sent++;

    phy_valid <= 1'b1;
    phy_flit <= interleave(logical);
    phy_corrected <= cor;
    phy_uncorrectable <= unc;

    decide_bad.push_back(bad);
    decide_hdr.push_back(hdr);
    decide_at.push_back(cycles + DecisionDelay);
    if (!bad) expect_ack_hdr.push_back(hdr);
  endtask

  function automatic flit_hdr_t make_hdr(int s, bit payload, flit_body_t body);
    flit_hdr_t hdr;
    hdr = flit_hdr_t'({$urandom(), 16'($urandom())});
    hdr.seq = SEQ_W'(s);
    hdr.flit_type = payload ? FLIT_PAYLOAD : FLIT_NOP;
    hdr.ack_type = ack_type_e'($urandom_range(2));
    hdr.first_start = body.first_start;
    return hdr;
  endfunction

  // One slot: the transmitter picks replay, new, NOP or a stale copy
  task automatic drive_slot();
    begin
      phy_valid <= 1'b0;
      phy_corrected <= '0;
      phy_uncorrectable <= '0;

      // Only stamped headers reach the far end, after the return delay
      returned.push_back(ack_info);
      returned_stamped.push_back(ack_taken);
      if (returned.size() > ReturnDelay) begin
        ack_info_t header = returned.pop_front();
        if (returned_stamped.pop_front()) take_returned(header);
      end
      if (cycles == case_stamp_at) ack_taken <= 1'b1;
      else if (cycles <= case_no_stamp_until) ack_taken <= 1'b0;
      else ack_taken <= ($urandom_range(99) < stamp_pct);

      if (span(tx_next, tx_oldest) != 0) timer++;
      if (timer > ReplayTimeout) begin
        timer_expiries++;
        timer = 0;
        sel_pending = 0;
        go_back = 1;
        replay_ptr = tx_oldest;
      end

      if (case_running && case_step_due()) begin
        run_case_step();
      end else if (!quiet && (force_send || $urandom_range(99) < send_pct)) begin
        flit_hdr_t hdr;
        int s;
        force_send = 0;
        if ($urandom_range(999) < dup_pct && payload_made - link_base > 8) begin
          s = (tx_oldest + SeqMod - 1 - $urandom_range(3)) % SeqMod;
          if (span(tx_next, s) <= 300) begin
            dup_sent++;
            hdr = make_hdr(s, 1, sent_body[s]);
            send_flit(hdr, sent_body[s]);
          end
        end else if (lose_left > 0 || $urandom_range(999) < drop_pct) begin
          if (lose_left > 0) lose_left--;
          else if ($urandom_range(99) < burst_pct) lose_left = $urandom_range(1, 4);
          // Lost on the wire, the transmitter still moves on
          if (sel_pending) sel_pending = 0;
          else if (go_back) begin
            replay_ptr = (replay_ptr + 1) % SeqMod;
            if (replay_ptr == tx_next) go_back = 0;
          end else if (payload_made < num_payload && span(tx_next, tx_oldest) < window) begin
            sent_body[tx_next] = random_body();
            tx_next = (tx_next + 1) % SeqMod;
            payload_made++;
          end
        end else if (sel_pending) begin
          s = sel_seq;
          sel_pending = 0;
          hdr = make_hdr(s, 1, sent_body[s]);
          send_flit(hdr, sent_body[s]);
        end else if (go_back) begin
          s = replay_ptr;
          replay_ptr = (replay_ptr + 1) % SeqMod;
          if (replay_ptr == tx_next) go_back = 0;
          hdr = make_hdr(s, 1, sent_body[s]);
          send_flit(hdr, sent_body[s]);
        end else if (payload_made < num_payload && span(
                tx_next, tx_oldest
            ) < window && $urandom_range(
                99
            ) >= nop_pct) begin
          s = tx_next;
          sent_body[s] = random_body();
          tx_next = (tx_next + 1) % SeqMod;
          payload_made++;
          hdr = make_hdr(s, 1, sent_body[s]);
          send_flit(hdr, sent_body[s]);
        end else begin
          flit_body_t nop_body = '0;
          hdr = make_hdr(tx_next, 0, nop_body);
          send_flit(hdr, nop_body);
        end
      end
      flit_ready <= ($urandom_range(99) < ready_pct);
      if (case_name != "" && !case_done && !case_running && payload_made >= CaseStartFlits &&
          !go_back && !sel_pending && m_mode == M_ACKING && span(tx_next, tx_oldest) < window - 8)
        begin
        case_running = 1;
        case_step = 0;
        case_seq = tx_next;
        case_gbn_at_start = stat_gbn;
      end
    end
  endtask

  // One slot of the directed case. Every step but the waits sends in its own
  // cycle, so that the flits of a case arrive back to back.
  task automatic run_case_step();
    flit_hdr_t hdr;
    flit_body_t nop_body;
    nop_body = '0;

    // Stamps count from the cycle of the case's first flit
    if (case_step == 0) begin
      if (case_name == "cex1_two_bad_no_stamp") begin
        // Neither decision, nor any cycle between them, may stamp a header
        case_no_stamp_until = cycles + DecisionDelay + 3;
      end else if (case_name == "cex5_bad_at_stamp") begin
        // The header that carries the first flit's selective nak is stamped in
        // the cycle of the second flit's decision, and none before it
        case_no_stamp_until = cycles + DecisionDelay - 1;
        case_stamp_at = cycles + DecisionDelay;
      end
    end

    unique case (case_steps[case_step])
      STEP_NEW_BAD, STEP_NEW_GOOD: begin
        if (case_steps[case_step] == STEP_NEW_BAD) begin
          force_bad = 1;
          if (case_later_seq < 0 && case_step > 1) case_later_seq = tx_next;
        end
        sent_body[tx_next] = random_body();
        hdr = make_hdr(tx_next, 1, sent_body[tx_next]);
        tx_next = (tx_next + 1) % SeqMod;
        payload_made++;
        send_flit(hdr, sent_body[hdr.seq]);
        case_step++;
      end
      STEP_NEW_LOST: begin
        sent_body[tx_next] = random_body();
        tx_next = (tx_next + 1) % SeqMod;
        payload_made++;
        case_step++;
      end
      STEP_NOP: begin
        hdr = make_hdr(tx_next, 0, nop_body);
        send_flit(hdr, nop_body);
        case_step++;
      end
      STEP_NOP_AT_CASE_SEQ: begin
        hdr = make_hdr(case_seq, 0, nop_body);
        send_flit(hdr, nop_body);
        case_step++;
      end
      default: ;
    endcase
    if (case_step == case_steps.size()) begin
      case_running = 0;
      case_done = 1;
    end
  endtask

  // A wait step lets the transmitter run as usual until its condition holds,
  // and then the next step goes in the same slot
  function automatic bit case_step_due();
    bit over;
    unique case (case_steps[case_step])
      STEP_WAIT_SELECTIVE_REPLAY: over = sel_pending;
      STEP_WAIT_RECOVERY:
      over = acted_naks.size() >= 2 && !go_back && !sel_pending && m_mode == M_ACKING;
      default: return 1;
    endcase
    if (over) case_step++;
    return over;
  endfunction

  // Steps of each case, numbered as in the replay protocol's list of
  // counterexamples
  task automatic plan_case();
    case_later_seq = -1;
    case_stamp_at = -1;
    case_no_stamp_until = -1;
    unique case (case_name)
      "": ;
      "cex1_two_bad_no_stamp": case_steps = '{STEP_NEW_BAD, STEP_NEW_BAD};
      "cex4_lost_tail_one": case_steps = '{STEP_NEW_LOST, STEP_NOP, STEP_NOP, STEP_NOP};
      "cex4_lost_tail_two": case_steps = '{STEP_NEW_LOST, STEP_NEW_LOST, STEP_NOP, STEP_NOP};
      "cex5_bad_at_stamp":
      case_steps = '{STEP_NEW_BAD, STEP_NEW_BAD, STEP_WAIT_RECOVERY, STEP_NEW_GOOD, STEP_NEW_BAD};
      "cex6_bad_then_lost": case_steps = '{STEP_NEW_BAD, STEP_NEW_LOST, STEP_NOP, STEP_NOP};
      "cex7_nop_at_selective_replay":
      case_steps = '{
          STEP_NEW_BAD,
          STEP_NEW_GOOD,
          STEP_NEW_GOOD,
          STEP_NEW_GOOD,
          STEP_WAIT_SELECTIVE_REPLAY,
          STEP_NOP_AT_CASE_SEQ
      };
      default: fail($sformatf("unknown case %s", case_name));
    endcase
  endtask

  function automatic bit nak_is(ack_info_t nak, ack_type_e kind, int seq);
    return nak.ack_type == kind && int'(nak.ack_seq) == seq;
  endfunction

  // What the transmitter acted on, against each counterexample's outcome
  task automatic check_case();
    int n;
    n = case_seq;
    foreach (acted_naks[i]) begin
      $display("checker: case %s, nak %0d acted on: type %0d seq %0d id %0d", case_name, i,
               acted_naks[i].ack_type, acted_naks[i].ack_seq, acted_naks[i].nak_id);
    end
    if (!case_done) begin
      fail($sformatf("case %s never ran to its end: started %0d, step %0d, %0d naks acted on",
                     case_name, case_running, case_step, acted_naks.size()));
      return;
    end
    if (timer_expiries != 0) fail($sformatf("%0d replay timer expiries", timer_expiries));
    unique case (case_name)
      "cex1_two_bad_no_stamp": begin
        if (acted_naks.size() != 1 || !nak_is(acted_naks[0], ACK_GBN, n))
          fail("expected one go-back-N nak for the first bad flit and nothing else");
      end
      "cex4_lost_tail_one": begin
        if (acted_naks.size() != 1 || !nak_is(acted_naks[0], ACK_SNAK, n))
          fail("expected one selective nak for the lost flit");
      end
      "cex4_lost_tail_two": begin
        if (acted_naks.size() != 1 || !nak_is(acted_naks[0], ACK_GBN, n))
          fail("expected one go-back-N nak for the first lost flit");
      end
      "cex5_bad_at_stamp": begin
        // The second bad flit can draw a further nak before the go-back-N one
        // lands. Each nak must still toggle the identifier once.
        if (acted_naks.size() < 3 || !nak_is(acted_naks[0], ACK_SNAK, n) ||
            !nak_is(acted_naks[1], ACK_GBN, n) ||
            !nak_is(acted_naks[acted_naks.size()-1], ACK_SNAK, case_later_seq))
          fail("expected a selective nak, a go-back-N nak for it and a later selective nak");
        for (int i = 1; i < acted_naks.size(); i++) begin
          if (acted_naks[i].nak_id == acted_naks[i-1].nak_id)
            fail("nak identifier not toggled between naks");
        end
      end
      "cex6_bad_then_lost": begin
        // Later naks for the lost flit may follow, once the selective replay
        // of the bad one has gone out
        int first_gbn[$];
        first_gbn = acted_naks.find_first_index(nak) with (nak.ack_type == ACK_GBN);
        if (first_gbn.size() == 0 || !nak_is(acted_naks[first_gbn[0]], ACK_GBN, n) ||
            first_gbn[0] > 1 || (first_gbn[0] == 1 && !nak_is(acted_naks[0], ACK_SNAK, n)))
          fail("expected the selective nak to become a go-back-N nak for the bad flit");
      end
      default: begin
        if (acted_naks.size() != 1 || !nak_is(acted_naks[0], ACK_SNAK, n))
          fail("expected one selective nak for the bad flit");
        if (stat_gbn != case_gbn_at_start) fail("the NOP at the replayed sequence raised go-back-N");
      end
    endcase
  endtask

  // Delivery, acks, credit updates and the model's ack and nak
  task automatic monitor_cycle();
    begin
      cycles++;

      if (flit_valid && flit_ready) begin
        int s = (delivered - link_base) % SeqMod;
        if (flit_out != sent_body[s])
          fail($sformatf("flit %0d delivered with wrong contents", delivered));
        if (delivered >= payload_made) fail("flit delivered that was never sent");
        delivered++;
      end

      if (rx_ack_valid) begin
        flit_hdr_t hdr;
        if (expect_ack_hdr.size() == 0) begin
          fail("received ack without a good flit");
        end else begin
          hdr = expect_ack_hdr.pop_front();
          if (rx_ack.ack_type != hdr.ack_type || rx_ack.ack_seq != hdr.ack_seq ||
              rx_ack.nak_id != hdr.nak_id) begin
            fail("received ack differs from the flit header");
          end
          if (rx_cu_valid != hdr.cu_valid) fail("credit update valid differs");
          if (rx_cu_valid && (rx_cu.cu_sel != hdr.cu_sel || rx_cu.cu_value != hdr.cu_value)) begin
            fail("credit update differs");
          end
          if (!rx_flit_good) fail("good flit not flagged");
        end
      end else if (rx_cu_valid || rx_flit_good) begin
        fail("credit update or good pulse without ack");
      end

      // The header value shows every decision of the cycles before
      if (exact && compare_on) begin
        ack_info_t want = model_ack_info();
        if (ack_info != want) begin
          fail($sformatf(
               "ack_info %0d/%0d/%0d, model %0d/%0d/%0d",
               ack_info.ack_type,
               ack_info.ack_seq,
               ack_info.nak_id,
               want.ack_type,
               want.ack_seq,
               want.nak_id
               ));
        end
      end

      // Decision of the cycle that ends, with the stamp of the same cycle
      m_raised = 0;
      if (decide_at.size() != 0 && decide_at[0] == cycles) begin
        void'(decide_at.pop_front());
        model_step(decide_bad.pop_front(), decide_hdr.pop_front());
        naks_checked += int'(m_raised);
      end
      if (m_raised) m_sent = 0;
      else if (ack_taken) m_sent = 1;

      stat_rx += stat[STAT_FLIT_RX];
      stat_bad += stat[STAT_FLIT_BAD];
      stat_corrected += stat[STAT_FEC_CORRECTED];
      stat_dup += stat[STAT_DUPLICATE];
      stat_snak += stat[STAT_SNAK_TX];
      stat_gbn += stat[STAT_GBN_TX];
      stat_crc += stat[STAT_CRC_ERROR];
      stat_full += stat[STAT_HOLD_FULL];
    end
  endtask

  // Checks see the values of the cycle that ends, then the next slot is driven
  // Link down or reset in mid-traffic: the transmitter goes quiet until the
  // pipeline has drained, both ends restart at sequence zero, and a flit is
  // sent in the first cycle after the reset ends.
  localparam int QuietCycles = 12;
  localparam int ResetCycles = 4;

  int disruptions, disrupt_gap, disrupt_phase, disrupt_count, disrupt_timer;
  bit disrupt_by_reset;

  task automatic restart_link();
    tx_next = 0;
    tx_oldest = 0;
    go_back = 0;
    sel_pending = 0;
    last_nak_id = 0;
    timer = 0;
    lose_left = 0;
    returned.delete();
    returned_stamped.delete();
    payload_made = delivered;
    link_base = delivered;
    m_mode = M_ACKING;
    m_expected = 0;
    m_hold_next = 0;
    m_nak_id = 0;
    m_sent = 1;
    decide_bad.delete();
    decide_hdr.delete();
    decide_at.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n) monitor_cycle();

    unique case (disrupt_phase)
      0: begin
        if (disrupt_count < disruptions && !quiet) begin
          disrupt_timer++;
          if (disrupt_timer >= disrupt_gap) begin
            disrupt_phase = 1;
            disrupt_timer = 0;
          end
        end
        if (rst_n) drive_slot();
      end
      1: begin
        // Quiet until every flit has left the pipeline
        phy_valid <= 1'b0;
        disrupt_timer++;
        if (disrupt_timer == QuietCycles) begin
          if (expect_ack_hdr.size() != 0) fail("pipeline not drained before the link went down");
          disrupt_by_reset = (disrupt_count % 2) == 1;
          if (disrupt_by_reset) rst_n <= 1'b0;
          else link_down <= 1'b1;
          compare_on = 0;
          disrupt_phase = 2;
          disrupt_timer = 0;
        end
      end
      default: begin
        disrupt_timer++;
        if (disrupt_timer == ResetCycles) begin
          rst_n <= 1'b1;
          link_down <= 1'b0;
          restart_link();
          compare_on = 1;
          disrupt_count++;
          disrupt_phase = 0;
          disrupt_timer = 0;
          force_send = 1;
          drive_slot();
        end
      end
    endcase
  end

  // ------------------------------------------------------------------
  // Sequence

  initial begin
    int max_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flits=%d", num_payload)) num_payload = 3000;
    if (!$value$plusargs("send=%d", send_pct)) send_pct = 52;
    if (!$value$plusargs("drop=%d", drop_pct)) drop_pct = 10;
    if (!$value$plusargs("unc=%d", uncorrectable_pct)) uncorrectable_pct = 10;
    if (!$value$plusargs("crc=%d", crc_pct)) crc_pct = 10;
    if (!$value$plusargs("corrected=%d", corrected_pct)) corrected_pct = 100;
    if (!$value$plusargs("dup=%d", dup_pct)) dup_pct = 10;
    if (!$value$plusargs("burst=%d", burst_pct)) burst_pct = 30;
    if (!$value$plusargs("nop=%d", nop_pct)) nop_pct = 15;
    if (!$value$plusargs("stamp=%d", stamp_pct)) stamp_pct = 52;
    wrap_error = $test$plusargs("wrap_error");
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    case_running = 0;
    case_done = 0;
    timer_expiries = 0;
    force_bad = 0;
    plan_case();
    wrap_error_at = -1000;
    wrap_naks = 0;
    lose_left = 0;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 90;
    if (!$value$plusargs("window=%d", window)) window = 48;
    exact = !$test$plusargs("loose");
    void'($urandom(seed));

    errors = 0;
    cycles = 0;
    foreach (sent_body[i]) sent_body[i] = '0;
    tx_next = 0;
    tx_oldest = 0;
    payload_made = 0;
    go_back = 0;
    sel_pending = 0;
    last_nak_id = 0;
    timer = 0;
    m_mode = M_ACKING;
    m_expected = 0;
    m_hold_next = 0;
    m_nak_id = 0;
    m_sent = 1;
    compare_on = 1;
    ack_taken = 1'b0;
    delivered = 0;
    link_base = 0;
    if (!$value$plusargs("disrupt=%d", disruptions)) disruptions = 0;
    disrupt_gap = 2 * num_payload / (disruptions + 1);
    disrupt_phase = 0;
    disrupt_count = 0;
    disrupt_timer = 0;
    force_send = 0;
    naks_checked = 0;
    phy_valid = 1'b0;
    phy_flit = '0;
    phy_corrected = '0;
    phy_uncorrectable = '0;
    link_down = 1'b0;
    flit_ready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    max_cycles = 60 * num_payload + 5000;
    quiet = 0;
    while (cycles < max_cycles && delivered < num_payload) @(posedge clk);
    quiet = 1;
    repeat (200) @(posedge clk);

    if (cycles >= max_cycles)
      fail($sformatf("watchdog: %0d of %0d flits delivered", delivered, num_payload));
    if (delivered != num_payload)
      fail($sformatf("%0d flits delivered, %0d sent", delivered, num_payload));
    if (expect_ack_hdr.size() != 0) fail("good flits whose ack never came out");
    if (exact && uncertain != 0) fail("hold buffer came near full in an exact run");
    if (stat_rx != flits_sent) fail($sformatf("flit count %0d, sent %0d", stat_rx, flits_sent));
    if (stat_bad != bad_flits)
      fail($sformatf("bad flit count %0d, expected %0d", stat_bad, bad_flits));
    if (stat_corrected != corrected_groups) begin
      fail($sformatf("corrected count %0d, expected %0d", stat_corrected, corrected_groups));
    end
    if (stat_crc < crc_corrupted) fail("CRC errors undercounted");
    if (exact && (stat_snak != m_snaks || stat_gbn != m_gbns || stat_dup != m_dups)) begin
      fail($sformatf(
           "nak or duplicate counts %0d/%0d/%0d, model %0d/%0d/%0d",
           stat_snak,
           stat_gbn,
           stat_dup,
           m_snaks,
           m_gbns,
           m_dups
           ));
    end
    if (case_name != "") check_case();
    else if (!wrap_error && (stat_snak == 0 || stat_gbn == 0)) fail("run did not reach both nak kinds");
    if (wrap_error && wrap_naks == 0) fail("no selective nak recovered across the sequence wrap");
    if (disrupt_count != disruptions)
      fail($sformatf("%0d of %0d disruptions done", disrupt_count, disruptions));
    if ($test$plusargs("expect_full") && stat_full == 0) fail("hold buffer never filled");

    $display(
        "checker: %0d flits sent, %0d delivered, %0d bad, %0d duplicates sent, %0d cycles, %0d disruptions",
        flits_sent, delivered, bad_flits, dup_sent, cycles, disrupt_count);
    $display(
        "checker: %0d selective naks, %0d go-back naks, %0d hold full, %0d naks checked at 5 cycles",
        stat_snak, stat_gbn, stat_full, naks_checked);
    if (errors != 0) $fatal(1, "TEST FAILED: checker, %0d errors", errors);
    begin
      string test_name;
      if (!$value$plusargs("test_name=%s", test_name)) test_name = "checker";
      $display("TEST PASSED: %s", test_name);
    end
    $finish;
  end

endmodule

// Small hold buffer, so that it fills under backpressure
module tb_fdl_rx_flit_checker_small;
  tb_fdl_rx_flit_checker #(.HOLD(8)) u_tb ();
endmodule
