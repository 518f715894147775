// Credit conservation between a transmit half and a receive half joined by a lossy link
//
// Side A transmits TLPs and side B receives them into a modelled receive buffer.
// We track, from the messages alone, the limit A has been given for each counter and
// what B's buffer has taken and holds, and check that A never passes a limit and that
// the credits still usable by A plus those held never exceed the buffer.

module fdl_credit_fv
  import fdl_pkg::*;
  import fdl_credit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Link
    input logic link_start_i,
    input logic link_drop_i,
    input logic link_retrain_i,

    // Flit boundaries of each side and loss on each direction
    input logic flit_a_i,
    input logic flit_b_i,
    input logic lose_ab_i,
    input logic lose_ba_i,

    // Scheduler picks of manager A
    input logic       pick_p_i,
    input logic       pick_p_vc_i,
    input logic [2:0] pick_p_lines_i,
    input logic       pick_np_i,
    input logic       pick_np_vc_i,
    input logic [2:0] pick_np_lines_i,

    // Receive buffer of manager B
    input credit_free_t free_i[2],

    // Partition changes at the receiver
    input credit_partition_t partition_b_i,
    input logic              partition_b_commit_i
);

  localparam int unsigned NumCounters = NUM_CREDIT_IDX;
  localparam int unsigned BorrowDepth = 16;
  localparam int unsigned BufferSize[NUM_CREDIT_TYPES] = '{RX_HDR_CREDITS, RX_DATA_CREDITS};

  // Small allotments, so that dedicated credits run out within the proof depth
  localparam credit_partition_t SmallPartition = '{
      sh_hdr: 9'd8,
      sh_data: 9'd16,
      ded_hdr_p0: 9'd3,
      ded_data_p0: 9'd2,
      ded_hdr_np0: 9'd3,
      ded_data_np0: 9'd2,
      ded_hdr_p1: 9'd3,
      ded_data_p1: 9'd2,
      ded_hdr_np1: 9'd3,
      ded_data_np1: 9'd2,
      cap_hdr: 9'd6,
      cap_data: 9'd14
  };

  typedef logic [CREDIT_W-1:0] credit_t;

  // Reset for the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Link state, seen at once by both ends
  link_state_e link_q;
  logic session, rx_session, credits_ready_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= LINK_DOWN;
    end else if (link_drop_i) begin
      link_q <= LINK_DOWN;
    end else begin
      case (link_q)
        LINK_DOWN: if (link_start_i) link_q <= LINK_INIT;
        LINK_INIT: begin
          if (link_retrain_i) link_q <= LINK_RETRAIN;
          else if (credits_ready_a) link_q <= LINK_UP;
        end
        LINK_UP:   if (link_retrain_i) link_q <= LINK_RETRAIN;
        default:   ;
      endcase
    end
  end

  // The receive session lasts until link down, as in the credit manager
  assign session = (link_q == LINK_INIT) || (link_q == LINK_UP);
  assign rx_session = (link_q != LINK_DOWN);

  // Update channel, one flit of latency, either direction may lose a flit
  credit_update_t cu_a, cu_b;
  logic cu_taken_a, cu_taken_b;
  logic ab_valid_q, ba_valid_q;
  credit_update_t ab_q, ba_q;
  logic ab_deliver, ba_deliver;

  assign cu_taken_a = flit_a_i && cu_a.cu_valid;
  assign cu_taken_b = flit_b_i && cu_b.cu_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_valid_q <= 1'b0;
      ba_valid_q <= 1'b0;
      ab_q <= '0;
      ba_q <= '0;
    end else begin
      ab_valid_q <= cu_taken_a && !lose_ab_i;
      ba_valid_q <= cu_taken_b && !lose_ba_i;
      ab_q <= cu_a;
      ba_q <= cu_b;
    end
  end

  assign ab_deliver = ab_valid_q && (link_q != LINK_DOWN);
  assign ba_deliver = ba_valid_q && (link_q != LINK_DOWN);

  // The link comes up once, and credit initialization runs without loss, frees or
  // partition changes. This keeps the path to the first picks short enough for the
  // proof depth, and every input is free again once the link is up.
  always_comb begin
    assume (!link_drop_i && !link_retrain_i);
    if (link_q != LINK_UP) begin
      assume (link_start_i);
      assume (flit_a_i && flit_b_i);
      assume (!lose_ab_i && !lose_ba_i);
      assume (!free_i[0].valid && !free_i[1].valid);
      assume (!partition_b_commit_i);
    end
  end

  // Picks follow the eligibility a cycle after the manager registers it, because the
  // scheduler registers it once more, and reach the manager a cycle after the pick
  tx_credit_ok_t tx_ok_a, tx_ok_seen_q;
  tx_debit_t pick, debit_q;
  tx_debit_pool_t pool_a;

  always_comb begin
    pick = '0;
    pick.p_valid = pick_p_i;
    pick.p_vc = pick_p_vc_i;
    pick.p_lines = pick_p_lines_i;
    pick.np_valid = pick_np_i;
    pick.np_vc = pick_np_vc_i;
    pick.np_lines = pick_np_lines_i;
  end

  always_comb begin
    assume (!pick_p_i || tx_ok_seen_q.p_ok[pick_p_vc_i]);
    assume (!pick_np_i || tx_ok_seen_q.np_ok[pick_np_vc_i]);
    assume (pick_p_lines_i <= 3'(P_MAX_LINES));
    assume (pick_np_lines_i <= 3'(NP_MAX_LINES));
  end

  // A TLP reaches B's buffer as soon as its pool is known, three cycles after the pick
  tx_debit_t debit_stage2_q, debit_stage3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_ok_seen_q <= '0;
      debit_q <= '0;
      debit_stage2_q <= '0;
      debit_stage3_q <= '0;
    end else begin
      tx_ok_seen_q <= tx_ok_a;
      debit_q <= pick;
      debit_stage2_q <= session ? debit_q : '0;
      debit_stage3_q <= debit_stage2_q;
    end
  end

  credit_free_t take[2];

  always_comb begin
    take[0] = '0;
    take[1] = '0;
    if (session && debit_stage3_q.p_valid) begin
      take[0] = '{
          valid: 1'b1,
          is_np: 1'b0,
          vc: debit_stage3_q.p_vc,
          shared: pool_a.p_shared,
          lines: debit_stage3_q.p_lines
      };
    end
    if (session && debit_stage3_q.np_valid) begin
      take[1] = '{
          valid: 1'b1,
          is_np: 1'b1,
          vc: debit_stage3_q.np_vc,
          shared: pool_a.np_shared,
          lines: debit_stage3_q.np_lines
      };
    end
  end

  function automatic int unsigned counter_of(credit_free_t entry);
    return entry.shared ? int'(CREDIT_IDX_SHARED) : int'({entry.vc, entry.is_np});
  endfunction

  // Receive buffer occupancy and per-session accounting
  logic [9:0] held_q[NUM_CREDIT_TYPES][NumCounters];
  credit_t taken_q[NUM_CREDIT_TYPES][NumCounters];
  credit_t limit_q[NUM_CREDIT_TYPES][NumCounters];
  logic [9:0] take_amount[NUM_CREDIT_TYPES][NumCounters];
  logic [9:0] free_amount[NUM_CREDIT_TYPES][NumCounters];

  always_comb begin
    for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      for (int idx = 0; idx < NumCounters; idx++) begin
        take_amount[ctype][idx] = '0;
        free_amount[ctype][idx] = '0;
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (take[port].valid) begin
        take_amount[CREDIT_TYPE_HDR][counter_of(take[port])] += 10'd1;
        take_amount[CREDIT_TYPE_DATA][counter_of(take[port])] += 10'(take[port].lines);
      end
      if (free_i[port].valid) begin
        free_amount[CREDIT_TYPE_HDR][counter_of(free_i[port])] += 10'd1;
        free_amount[CREDIT_TYPE_DATA][counter_of(free_i[port])] += 10'(free_i[port].lines);
      end
    end
  end

  // The buffer frees only whole TLPs it holds
  always_comb begin
    assume (!free_i[0].valid || free_i[0].lines <= 3'(P_MAX_LINES));
    assume (!free_i[1].valid || free_i[1].lines <= 3'(P_MAX_LINES));
    assume (!free_i[0].valid || !free_i[0].is_np || free_i[0].lines <= 3'(NP_MAX_LINES));
    assume (!free_i[1].valid || !free_i[1].is_np || free_i[1].lines <= 3'(NP_MAX_LINES));
    for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      for (int idx = 0; idx < NumCounters; idx++) begin
        assume (free_amount[ctype][idx] <= held_q[ctype][idx]);
      end
    end
  end

  // Limit given to A: the latest delivered value, lowered by a reclaim confirmation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        for (int idx = 0; idx < NumCounters; idx++) begin
          held_q[ctype][idx]  <= '0;
          taken_q[ctype][idx] <= '0;
          limit_q[ctype][idx] <= '0;
        end
      end
    end else begin
      for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        for (int idx = 0; idx < NumCounters; idx++) begin
          held_q[ctype][idx] <= held_q[ctype][idx] + take_amount[ctype][idx] -
              free_amount[ctype][idx];
          taken_q[ctype][idx] <= session ? taken_q[ctype][idx] + credit_t'(take_amount[ctype][idx])
              : '0;
        end
      end
      if (!session) begin
        for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
          for (int idx = 0; idx < NumCounters; idx++) begin
            limit_q[ctype][idx] <= '0;
          end
        end
      end else begin
        if (ba_deliver && ba_q.cu_valid && ba_q.cu_sel < 4'(NUM_CU_SEL)) begin
          limit_q[ba_q.cu_sel[0]][ba_q.cu_sel[3:1]] <= ba_q.cu_value;
        end
        if (ab_deliver && ab_q.cu_valid && ab_q.cu_sel[3:2] == 2'b11 &&
            ab_q.cu_value[11:9] <= CREDIT_IDX_SHARED) begin
          limit_q[ab_q.cu_sel[0]][ab_q.cu_value[11:9]] <=
              reclaimed_limit(limit_q[ab_q.cu_sel[0]][ab_q.cu_value[11:9]], ab_q.cu_value[8:0]);
        end
      end
    end
  end

  function automatic credit_t reclaimed_limit(credit_t limit, logic [8:0] low);
    logic [8:0] given;
    given = limit[8:0] - low;
    return limit - credit_t'(given);
  endfunction

  // Properties
  credit_t usable[NUM_CREDIT_TYPES][NumCounters];
  int unsigned committed[NUM_CREDIT_TYPES];

  always_comb begin
    for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      committed[ctype] = 0;
      for (int idx = 0; idx < NumCounters; idx++) begin
        usable[ctype][idx] = limit_q[ctype][idx] - taken_q[ctype][idx];
        committed[ctype] += int'(usable[ctype][idx]) + int'(held_q[ctype][idx]);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        for (int idx = 0; idx < NumCounters; idx++) begin
          // Consumed never passes the limit
          assert (!usable[ctype][idx][CREDIT_W-1]);
        end
        // Usable plus held never exceeds the buffer
        assert (committed[ctype] <= BufferSize[ctype]);
      end
    end
  end


  // Reachability: a shared take, the shared pool too low for another of the largest
  // posted TLPs, and a raised shared limit delivered after a shared TLP was freed
  logic shared_freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_freed_q <= 1'b0;
    end else if ((free_i[0].valid && free_i[0].shared) || (free_i[1].valid && free_i[1].shared)) begin
      shared_freed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (link_q == LINK_UP && take[0].valid && take[0].shared);
      cover (link_q == LINK_UP && taken_q[CREDIT_TYPE_DATA][CREDIT_IDX_SHARED] != '0 &&
             usable[CREDIT_TYPE_DATA][CREDIT_IDX_SHARED] < credit_t'(P_MAX_LINES));
      cover (shared_freed_q && ba_deliver && ba_q.cu_valid && ba_q.cu_sel == CU_SH_DATA &&
             ba_q.cu_value != limit_q[CREDIT_TYPE_DATA][CREDIT_IDX_SHARED]);
    end
  end

  // Transmit half of A and receive half of B, joined as the credit manager joins them.
  // The other two halves see no traffic, so A sends only confirmations and B only its
  // receive side updates.
  logic conf_valid_a;
  credit_update_t conf_a;
  credit_update_t cu_rx_b;
  logic [8:0] unused_cap_hdr_b, unused_cap_data_b;

  assign cu_a = conf_valid_a ? conf_a : '0;
  assign cu_b = cu_rx_b;

  fdl_credit_tx #(
      .BORROW_DEPTH(BorrowDepth)
  ) u_a_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .session_i      (session),
      .up_i           (link_q == LINK_UP),
      .flit_boundary_i(flit_a_i),
      .rx_cu_valid_i  (ba_deliver),
      .rx_cu_i        (ba_q),
      .cap_hdr_i      (SmallPartition.cap_hdr),
      .cap_data_i     (SmallPartition.cap_data),
      .tx_ok_o        (tx_ok_a),
      .debit_i        (debit_q),
      .debit_pool_o   (pool_a),
      .conf_valid_o   (conf_valid_a),
      .conf_o         (conf_a),
      .conf_taken_i   (cu_taken_a),
      .credits_ready_o(credits_ready_a)
  );

  fdl_credit_rx #(
      .DEFAULT_PARTITION(SmallPartition)
  ) u_b_rx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .session_i         (rx_session),
      .up_i              (link_q == LINK_UP),
      .flit_boundary_i   (flit_b_i),
      .credit_take_i     (take),
      .credit_free_i     (free_i),
      .partition_i       (partition_b_i),
      .partition_commit_i(partition_b_commit_i),
      .rx_cu_valid_i     (ab_deliver),
      .rx_cu_i           (ab_q),
      .cu_o              (cu_rx_b),
      .cu_taken_i        (cu_taken_b),
      .cap_hdr_o         (unused_cap_hdr_b),
      .cap_data_o        (unused_cap_data_b)
  );

endmodule
