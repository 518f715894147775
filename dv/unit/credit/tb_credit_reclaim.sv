// Reclaim exchange of one credit manager against a peer receiver model

module tb_credit_reclaim;
  import fdl_pkg::*;
  import fdl_credit_pkg::*;

  localparam int MaxCycles = 80000;
  localparam longint LinkLatency = 24;
  localparam int NumCounters = NUM_CREDIT_TYPES * NUM_CREDIT_IDX;
  localparam int StreamLines = 4;

  // Limits the peer gives at the start of a session, headers then data, per counter index.
  // With the first set the shared pool is empty, so posted VC0 runs on its dedicated credits
  // alone. The second leaves it too few dedicated lines for a pick, so it borrows every time.
  localparam int DedicatedAllotment[2][NUM_CREDIT_IDX] = '{
      '{64, 16, 16, 16, 0},
      '{240, 8, 16, 8, 0}
  };
  localparam int SharedAllotment[2][NUM_CREDIT_IDX] = '{'{4, 16, 16, 16, 64}, '{2, 8, 16, 8, 240}};
  // Smallest dedicated share on which posted VC0 can still send, with no shared pool
  localparam int MinimalAllotment[2][NUM_CREDIT_IDX] = '{'{3, 16, 16, 16, 0}, '{12, 8, 16, 8, 0}};
  int allotment[2][NUM_CREDIT_IDX] = DedicatedAllotment;

  typedef logic [CREDIT_W-1:0] credit_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  longint cycle = 0;
  int errors = 0;
  string test_name;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  link_state_e link_state;
  logic flit_boundary;
  logic rx_cu_valid;
  credit_update_t rx_cu;
  credit_update_t cu;
  credit_free_t no_credit[2];
  logic credits_ready;
  tx_credit_ok_t tx_ok;
  tx_debit_t debit;
  tx_debit_pool_t debit_pool;

  assign no_credit = '{default: '0};

  fdl_credit_manager u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_state_i      (link_state),
      .flit_boundary_i   (flit_boundary),
      .rx_cu_valid_i     (rx_cu_valid),
      .rx_cu_i           (rx_cu),
      .cu_o              (cu),
      .cu_taken_i        (flit_boundary),
      .credit_take_i     (no_credit),
      .credit_free_i     (no_credit),
      .partition_i       (CREDIT_PARTITION_DEFAULT),
      .partition_commit_i(1'b0),
      .credits_ready_o   (credits_ready),
      .tx_ok_o           (tx_ok),
      .debit_i           (debit),
      .debit_pool_o      (debit_pool)
  );

  typedef struct {
    credit_update_t cu;
    longint due;
  } cu_msg_t;

  typedef struct {
    int idx;
    int lines;
    longint due;
  } tlp_t;

  // Peer receiver
  cu_msg_t to_dut[$];
  cu_msg_t from_dut[$];
  tlp_t arriving[$];
  credit_t advertised[2][NUM_CREDIT_IDX];
  credit_t last_sent[2][NUM_CREDIT_IDX];
  bit held[2][NUM_CREDIT_IDX];
  int headers = 0;
  int rotation = 0;
  // Added to the way into the transmitter, which moves its updates against its own flit
  // boundaries
  int skew = 0;

  // Reclaim request of the peer
  bit request_on = 1'b0;
  bit request_sent = 1'b0;
  int request_type, request_idx, request_keep;
  bit request_id;
  bit confirmed = 1'b0;
  bit confirm_arrived = 1'b0;
  bit request_arrived = 1'b0;
  bit met_picks = 1'b0;
  int trials_met_picks = 0;
  credit_t confirmed_limit;

  // What the transmitter under test has received and consumed
  credit_t delivered[2][NUM_CREDIT_IDX];
  credit_t consumed[2][NUM_CREDIT_IDX];
  bit stream_on = 1'b0;
  tx_credit_ok_t tx_ok_last;
  tx_debit_t debit_hist[2];
  int tlps_sent = 0;

  // With stale picks on, the stream model goes on picking on the registered eligible bit
  // whatever the link state, as a scheduler may in the cycles after a link down. A TLP
  // picked outside Up is dropped by the queues and never reaches the peer.
  bit stale_picks = 1'b0;
  bit pick_live = 1'b0;
  bit live_hist[2];
  int session_tlps = 0;
  int init_debits = 0;

  function automatic void start_session();
    to_dut.delete();
    from_dut.delete();
    arriving.delete();
    for (int ctype = 0; ctype < 2; ctype++) begin
      for (int idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
        advertised[ctype][idx] = credit_t'(allotment[ctype][idx]);
        last_sent[ctype][idx] = '0;
        held[ctype][idx] = 1'b0;
        delivered[ctype][idx] = '0;
        consumed[ctype][idx] = '0;
      end
    end
    headers = 0;
    rotation = 0;
    session_tlps = 0;
    request_on = 1'b0;
    request_sent = 1'b0;
    confirmed = 1'b0;
    confirm_arrived = 1'b0;
    request_arrived = 1'b0;
    met_picks = 1'b0;
  endfunction

  function automatic bit skipped(int sel);
    int ctype, idx;
    ctype = sel % 2;
    idx   = sel / 2;
    return held[ctype][idx] || (request_on && ctype == request_type && idx == request_idx);
  endfunction

  // Same choice as a receiver: the opening turn in order, then the counter furthest ahead
  // of its last value, with every fourth header taken by the rotation
  function automatic credit_update_t peer_header();
    credit_update_t update;
    int sel, best_gap;
    update = '0;
    sel = -1;
    if (headers < NumCounters) begin
      sel = headers;
    end else if (request_on && headers[0]) begin
      update.cu_valid = 1'b1;
      update.cu_sel = cu_sel_e'(CU_RECLAIM_REQ | 4'(request_type));
      update.cu_value = {3'(request_idx), request_id, 8'(request_keep)};
      request_sent = 1'b1;
    end else begin
      best_gap = 0;
      if (headers % 4 != 0) begin
        for (int s = 0; s < NumCounters; s++) begin
          credit_t gap;
          gap = advertised[s%2][s/2] - last_sent[s%2][s/2];
          if (!skipped(s) && int'(gap) > best_gap) begin
            best_gap = int'(gap);
            sel = s;
          end
        end
      end
      for (int step = 0; sel < 0 && step < NumCounters; step++) begin
        rotation = (rotation + 1) % NumCounters;
        if (!skipped(rotation)) sel = rotation;
      end
    end
    if (sel >= 0) begin
      update.cu_valid = 1'b1;
      update.cu_sel = cu_sel_e'(sel);
      update.cu_value = advertised[sel%2][sel/2];
      last_sent[sel%2][sel/2] = advertised[sel%2][sel/2];
    end
    headers++;
    return update;
  endfunction

  // The confirmation carries the low nine bits, and the limit lies below the last value
  // the peer sent for the counter
  function automatic void take_confirmation(credit_update_t update);
    int ctype, idx;
    credit_t limit_before, given_up, left;
    ctype = int'(update.cu_sel[0]);
    idx   = int'(update.cu_value[11:9]);
    if (!request_sent) begin
      fail($sformatf("confirmation %0h sent with no request this session", update));
      return;
    end
    if (ctype != request_type || idx != request_idx || update.cu_sel[1] != request_id) begin
      fail($sformatf("confirmation %0h does not match the request", update));
      return;
    end
    if (confirmed) return;
    limit_before = last_sent[ctype][idx];
    given_up = credit_t'(9'(limit_before[8:0] - update.cu_value[8:0]));
    confirmed_limit = limit_before - given_up;
    confirmed = 1'b1;
    left = confirmed_limit - consumed[ctype][idx];
    if (left[CREDIT_W-1] || int'(left) > request_keep) begin
      fail($sformatf(
           "counter %0d/%0d confirmed at %0d with %0d consumed, keep %0d",
           ctype,
           idx,
           confirmed_limit,
           consumed[ctype][idx],
           request_keep
           ));
    end
  endfunction

  // Consumption, with the pool known two cycles after the debit
  function automatic void debit_landed(bit shared, int lines);
    int idx;
    credit_t left;
    idx = shared ? int'(CREDIT_IDX_SHARED) : 0;
    consumed[CREDIT_TYPE_HDR][idx] += 1'b1;
    consumed[CREDIT_TYPE_DATA][idx] += credit_t'(lines);
    for (int ctype = 0; ctype < 2; ctype++) begin
      left = delivered[ctype][idx] - consumed[ctype][idx];
      if (left[CREDIT_W-1]) begin
        fail($sformatf(
             "counter %0d/%0d consumed %0d past its limit %0d",
             ctype,
             idx,
             consumed[ctype][idx],
             delivered[ctype][idx]
             ));
      end
    end
    if (request_arrived && !met_picks && idx == request_idx) begin
      met_picks = 1'b1;
      trials_met_picks++;
    end
    arriving.push_back('{idx: idx, lines: lines, due: cycle + LinkLatency});
    tlps_sent++;
    session_tlps++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      flit_boundary <= (link_state != LINK_DOWN) && cycle[0];

      // Nothing leaves while the link is down
      if (link_state == LINK_DOWN && cu.cu_valid) begin
        fail($sformatf("update %0h offered while the link is down", cu));
      end

      // Transmitter headers
      if (flit_boundary && cu.cu_valid && link_state != LINK_DOWN) begin
        if (cu.cu_sel >= cu_sel_e'(CU_RECLAIM_CONF)) begin
          take_confirmation(cu);
          from_dut.push_back('{cu: cu, due: cycle + LinkLatency});
        end
      end
      if (from_dut.size() != 0 && from_dut[0].due <= cycle) begin
        credit_update_t update;
        update = from_dut.pop_front().cu;
        if (request_on && update.cu_sel[1] == request_id) begin
          request_on = 1'b0;
          held[request_type][request_idx] = 1'b1;
          advertised[request_type][request_idx] = confirmed_limit;
          confirm_arrived = 1'b1;
        end
      end

      // Peer headers
      rx_cu_valid <= 1'b0;
      if (flit_boundary && link_state != LINK_DOWN) begin
        to_dut.push_back('{cu: peer_header(), due: cycle + LinkLatency + longint'(skew)});
      end
      // The receive path passes nothing on from the first cycle of a link down
      if (to_dut.size() != 0 && to_dut[0].due <= cycle && link_state != LINK_DOWN) begin
        credit_update_t update;
        update = to_dut.pop_front().cu;
        rx_cu_valid <= 1'b1;
        rx_cu <= update;
        if (update.cu_valid && update.cu_sel[3:1] == CU_RECLAIM_REQ[3:1]) begin
          request_arrived = 1'b1;
        end
        if (update.cu_valid && update.cu_sel < cu_sel_e'(NUM_CU_SEL)) begin
          delivered[update.cu_sel[0]][update.cu_sel[3:1]] = update.cu_value;
        end
      end

      // Returns the moment a TLP arrives, except on a held or reclaimed counter
      while (arriving.size() != 0 && arriving[0].due <= cycle) begin
        tlp_t tlp;
        tlp = arriving.pop_front();
        if (!skipped(2 * tlp.idx)) advertised[0][tlp.idx] += 1'b1;
        if (!skipped(2 * tlp.idx + 1)) advertised[1][tlp.idx] += credit_t'(tlp.lines);
      end

      // Posted VC0 stream, picked on the eligible bit of the cycle before
      begin
        tx_debit_t next;
        next = '0;
        if (stream_on && (link_state == LINK_UP || stale_picks)) begin
          next.p_valid = tx_ok_last.p_ok[0];
          next.p_lines = 3'(StreamLines);
        end
        if (debit.p_valid && link_state == LINK_INIT) init_debits++;
        debit <= next;
        pick_live <= (link_state == LINK_UP);
        if (debit_hist[1].p_valid && live_hist[1] && link_state == LINK_UP) begin
          debit_landed(debit_pool.p_shared, int'(debit_hist[1].p_lines));
        end
        debit_hist[1] = debit_hist[0];
        debit_hist[0] = debit;
        live_hist[1]  = live_hist[0];
        live_hist[0]  = pick_live;
        tx_ok_last <= tx_ok;
      end

      if (link_state == LINK_DOWN) start_session();
    end
  end

  task automatic link_up();
    link_state <= LINK_INIT;
    for (int wait_cycles = 0; !credits_ready; wait_cycles++) begin
      @(posedge clk);
      if (wait_cycles > 500) begin
        fail("credits never became ready");
        break;
      end
    end
    link_state <= LINK_UP;
    @(posedge clk);
  endtask

  task automatic link_down(int cycles);
    link_state <= LINK_DOWN;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic request(int ctype, int idx, int keep, bit id);
    request_type = ctype;
    request_idx  = idx;
    request_keep = keep;
    request_id   = id;
    request_on   = 1'b1;
  endtask

  // The counter that feeds a stream of 512-byte writes on posted VC0 is reclaimed at every
  // offset, so that the request meets picks at each point of their way to the debit
  task automatic reclaim_in_flight(int idx);
    for (int trial = 0; trial < 40; trial++) begin
      skew = trial % 2;
      link_up();
      stream_on = 1'b1;
      repeat (80 + trial) @(posedge clk);
      request(CREDIT_TYPE_DATA, idx, 0, 1'(trial));
      for (int wait_cycles = 0; !confirm_arrived; wait_cycles++) begin
        @(posedge clk);
        if (wait_cycles > 400) begin
          fail($sformatf("trial %0d: no confirmation", trial));
          break;
        end
      end
      repeat (60) @(posedge clk);
      stream_on = 1'b0;
      repeat (8) @(posedge clk);
      if (confirmed) begin
        credit_t left;
        left = confirmed_limit - consumed[CREDIT_TYPE_DATA][idx];
        if (left[CREDIT_W-1]) begin
          fail($sformatf(
               "trial %0d: counter %0d consumed %0d data credits, confirmed limit %0d",
               trial,
               idx,
               consumed[CREDIT_TYPE_DATA][idx],
               confirmed_limit
               ));
        end
      end
      link_down(10);
    end
  endtask

  // With nothing in flight the link drops 16 to 70 cycles after the first request, while
  // the confirmation is pending or repeated. The next session must start without it.
  task automatic confirmation_at_link_down();
    int pending_at_down = 0;
    for (int trial = 0; trial < 55; trial++) begin
      skew = (trial / 5) % 2;
      link_up();
      repeat (40) @(posedge clk);
      request(trial % 2, (trial / 2) % NUM_CREDIT_IDX, trial % 3, 1'(trial / 10));
      repeat (16 + trial) @(posedge clk);
      if (request_on) pending_at_down++;
      link_down(12);
    end
    link_up();
    repeat (200) @(posedge clk);
    $display("%0d of 55 link downs met a pending confirmation", pending_at_down);
    if (pending_at_down < 20) begin
      fail($sformatf("only %0d link downs met a pending confirmation", pending_at_down));
    end
  endtask

  // Waits until posted VC0 is eligible, which it must be soon after Up with nothing
  // consumed in the session
  task automatic expect_posted_ok(string what);
    for (int wait_cycles = 0; !tx_ok.p_ok[0]; wait_cycles++) begin
      @(posedge clk);
      if (wait_cycles > 8) begin
        fail($sformatf("%s: posted VC0 not eligible %0d cycles after Up", what, wait_cycles));
        break;
      end
    end
  endtask

  // The new session must send on the smallest share, then the trial ends with the link down
  task automatic finish_trial(int trial, string when);
    expect_posted_ok($sformatf("trial %0d", trial));
    repeat (300) @(posedge clk);
    if (session_tlps < 6) begin
      fail($sformatf("trial %0d: only %0d TLPs sent %s", trial, session_tlps, when));
    end
    stream_on = 1'b0;
    repeat (8) @(posedge clk);
    link_down(4);
  endtask

  // A stream that picks on stale eligible bits meets link downs of one to three cycles.
  // The next session gives posted VC0 only the smallest share it can send on, so a debit
  // of the old session charged to the new one would stall it for good.
  task automatic picks_at_link_down();
    int trials_met = 0;
    stale_picks = 1'b1;
    for (int trial = 0; trial < 30; trial++) begin
      int debits_before;
      allotment = DedicatedAllotment;
      link_up();
      stream_on = 1'b1;
      repeat (60 + trial) @(posedge clk);
      allotment = MinimalAllotment;
      debits_before = init_debits;
      link_down(1 + trial % 3);
      link_up();
      if (init_debits != debits_before) trials_met++;
      finish_trial(trial, "on the smallest share");
    end
    $display("%0d of 30 link downs had a stale debit reach the manager in Init", trials_met);
    if (trials_met < 10) fail("too few stale debits met the next session");
  endtask

  // The link drops zero to eight cycles after a reclaim request reaches the manager, for
  // one to three cycles. The next session must neither confirm the old request nor lose
  // the credits of the counter.
  task automatic reclaim_at_link_down();
    for (int trial = 0; trial < 27; trial++) begin
      allotment = DedicatedAllotment;
      skew = trial % 2;
      link_up();
      stream_on = 1'b1;
      repeat (40) @(posedge clk);
      request(CREDIT_TYPE_DATA, 0, 0, 1'(trial));
      for (
          int wait_cycles = 0;
          !(rx_cu_valid && rx_cu.cu_valid && rx_cu.cu_sel[3:1] == CU_RECLAIM_REQ[3:1]);
          wait_cycles++
      ) begin
        @(posedge clk);
        if (wait_cycles > 200) begin
          fail($sformatf("trial %0d: request never reached the manager", trial));
          break;
        end
      end
      repeat (trial % 9) @(posedge clk);
      allotment = MinimalAllotment;
      link_down(1 + trial / 9);
      link_up();
      finish_trial(trial, "after the link down");
    end
  endtask

  initial begin
    link_state = LINK_DOWN;
    flit_boundary = 1'b0;
    rx_cu_valid = 1'b0;
    rx_cu = '0;
    debit = '0;
    tx_ok_last = '0;
    debit_hist = '{default: '0};
    live_hist = '{default: 1'b0};
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "credit_reclaim_in_flight";
    if (test_name == "credit_reclaim_shared_in_flight") allotment = SharedAllotment;
    start_session();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    if (test_name == "credit_conf_link_down") begin
      confirmation_at_link_down();
    end else if (test_name == "credit_debit_link_down") begin
      picks_at_link_down();
    end else if (test_name == "credit_reclaim_link_down") begin
      reclaim_at_link_down();
    end else begin
      reclaim_in_flight(
          (test_name == "credit_reclaim_shared_in_flight") ? int'(CREDIT_IDX_SHARED) : 0);
      if (tlps_sent < 2000) fail($sformatf("only %0d TLPs sent", tlps_sent));
      $display("%0d of 40 requests met picks on their way to the debit", trials_met_picks);
      if (trials_met_picks < 20) fail("too few requests met picks in flight");
    end

    $display("%s: %0d TLPs, %0d errors", test_name, tlps_sent, errors);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $fatal(1, "TEST FAILED: %s", test_name);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MaxCycles)) $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
