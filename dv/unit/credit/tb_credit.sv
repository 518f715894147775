// Credit loop between two credit managers: partition changes, reclaim and session starts

module tb_credit;
  import fdl_pkg::*;
  import fdl_credit_pkg::*;

  localparam int MaxCycles = 120000;
  localparam int LinkLatency = 24;
  localparam int NumSides = 2;
  localparam int BufferSize[2] = '{RX_HDR_CREDITS, RX_DATA_CREDITS};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  longint cycle = 0;
  int errors = 0;
  string test_name;
  int checks = 0;
  int confirmations = 0;
  int requests = 0;
  int tlps_sent = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // Two managers back to back: side s transmits into the buffer of side 1-s
  link_state_e link_state;
  logic flit_boundary;
  logic rx_cu_valid[NumSides];
  credit_update_t rx_cu[NumSides];
  credit_update_t cu[NumSides];
  credit_free_t take[NumSides][2];
  credit_free_t free[NumSides][2];
  credit_partition_t partition[NumSides];
  logic partition_commit[NumSides];
  logic credits_ready[NumSides];
  tx_credit_ok_t tx_ok[NumSides];
  tx_debit_t debit[NumSides];
  tx_debit_pool_t debit_pool[NumSides];

  // The partition changes below are written against this starting point
  localparam credit_partition_t BasePartition = '{
      sh_hdr: 9'd96,
      sh_data: 9'd64,
      ded_hdr_p0: 9'd112,
      ded_data_p0: 9'd96,
      ded_hdr_np0: 9'd96,
      ded_data_np0: 9'd16,
      ded_hdr_p1: 9'd48,
      ded_data_p1: 9'd64,
      ded_hdr_np1: 9'd32,
      ded_data_np1: 9'd16,
      cap_hdr: 9'd48,
      cap_data: 9'd32
  };

  fdl_credit_manager #(
      .DEFAULT_PARTITION(BasePartition)
  ) u_side0 (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_state_i      (link_state),
      .flit_boundary_i   (flit_boundary),
      .rx_cu_valid_i     (rx_cu_valid[0]),
      .rx_cu_i           (rx_cu[0]),
      .cu_o              (cu[0]),
      .cu_taken_i        (flit_boundary),
      .credit_take_i     (take[0]),
      .credit_free_i     (free[0]),
      .partition_i       (partition[0]),
      .partition_commit_i(partition_commit[0]),
      .credits_ready_o   (credits_ready[0]),
      .tx_ok_o           (tx_ok[0]),
      .debit_i           (debit[0]),
      .debit_pool_o      (debit_pool[0])
  );

  fdl_credit_manager #(
      .DEFAULT_PARTITION(BasePartition)
  ) u_side1 (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_state_i      (link_state),
      .flit_boundary_i   (flit_boundary),
      .rx_cu_valid_i     (rx_cu_valid[1]),
      .rx_cu_i           (rx_cu[1]),
      .cu_o              (cu[1]),
      .cu_taken_i        (flit_boundary),
      .credit_take_i     (take[1]),
      .credit_free_i     (free[1]),
      .partition_i       (partition[1]),
      .partition_commit_i(partition_commit[1]),
      .credits_ready_o   (credits_ready[1]),
      .tx_ok_o           (tx_ok[1]),
      .debit_i           (debit[1]),
      .debit_pool_o      (debit_pool[1])
  );

  // A TLP as the testbench sees it
  typedef struct {
    bit is_np;
    bit vc;
    bit shared;
    int lines;
    longint due;
  } tlp_t;

  typedef struct {
    credit_update_t cu;
    longint due;
  } cu_msg_t;

  // Per side: TLPs debited but not yet taken by the far buffer, and the far buffer
  tlp_t pending[NumSides][$];
  tlp_t in_link[NumSides][$];
  tlp_t buffer[NumSides][$];
  cu_msg_t cu_wire[NumSides][$];
  tx_debit_t debit_hist[NumSides][3];

  // Knobs
  int traffic_pct = 70;
  bit frees_on = 1'b1;
  int free_pct = 40;
  int loss_pct = 5;
  bit idle_p1 = 1'b0;

  // Counters of one type: index 0..4 is P0, NP0, P1, NP1, shared
  function automatic int counter_of(bit is_np, bit vc, bit shared);
    return shared ? 4 : 2 * int'(vc) + int'(is_np);
  endfunction

  // Credits the transmitter of side s may still use on one counter, counting updates on
  // their way to it
  function automatic int future_room(int side, int ctype, int idx);
    logic [CREDIT_W-1:0] limit, consumed, room;
    cu_msg_t messages[$];
    limit = (side == 0) ? u_side0.u_tx.limit_q[ctype][idx] : u_side1.u_tx.limit_q[ctype][idx];
    consumed = (side == 0) ? u_side0.u_tx.consumed_q[ctype][idx] :
        u_side1.u_tx.consumed_q[ctype][idx];
    messages = cu_wire[1-side];
    foreach (messages[m]) begin
      if (messages[m].cu.cu_sel == cu_sel_e'(2 * idx + ctype)) begin
        limit = messages[m].cu.cu_value;
      end
    end
    room = limit - consumed;
    if (room[CREDIT_W-1]) begin
      fail($sformatf("side %0d counter %0d/%0d consumed past its limit", side, ctype, idx));
      return 0;
    end
    return int'(room);
  endfunction

  // Conservation: what the far buffer holds, what is on the way and what the transmitter
  // may still send never exceed the buffer
  function automatic void check_conservation();
    for (int side = 0; side < NumSides; side++) begin
      int   total[2];
      tlp_t tlps [$];
      total = '{0, 0};
      tlps  = buffer[1-side];
      foreach (tlps[n]) begin
        total[0] += 1;
        total[1] += tlps[n].lines;
      end
      if (total[0] > BufferSize[0] || total[1] > BufferSize[1]) begin
        fail($sformatf(
             "buffer of side %0d overflows: %0d headers, %0d lines", 1 - side, total[0], total[1]));
      end
      tlps = in_link[side];
      foreach (tlps[n]) begin
        total[0] += 1;
        total[1] += tlps[n].lines;
      end
      tlps = pending[side];
      foreach (tlps[n]) begin
        total[0] += 1;
        total[1] += tlps[n].lines;
      end
      if (link_state == LINK_INIT || link_state == LINK_UP) begin
        for (int ctype = 0; ctype < 2; ctype++) begin
          for (int idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
            total[ctype] += future_room(side, ctype, idx);
          end
        end
      end
      for (int ctype = 0; ctype < 2; ctype++) begin
        if (total[ctype] > BufferSize[ctype]) begin
          fail($sformatf(
               "side %0d type %0d promises %0d credits, buffer %0d",
               side,
               ctype,
               total[ctype],
               BufferSize[ctype]
               ));
        end
      end
      checks++;
    end
  endfunction

  // Traffic: pick when the eligible bit of the cycle before allows, as the scheduler
  // registers it, debit a cycle later, pool two cycles after
  tx_credit_ok_t tx_ok_last[NumSides];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < NumSides; side++) begin
        tx_debit_t next;
        next = '0;
        if (link_state == LINK_UP && $urandom_range(0, 99) < traffic_pct) begin
          next.p_vc = 1'($urandom_range(0, 1));
          if (idle_p1) next.p_vc = 1'b0;
          next.p_valid = tx_ok_last[side].p_ok[next.p_vc];
          next.p_lines = 3'($urandom_range(0, 4));
        end
        if (link_state == LINK_UP && $urandom_range(0, 99) < traffic_pct) begin
          next.np_vc = 1'($urandom_range(0, 1));
          next.np_valid = tx_ok_last[side].np_ok[next.np_vc];
          next.np_lines = 3'($urandom_range(0, 1));
        end
        if (traffic_pct == 0) next = '0;
        debit[side] <= next;

        // The debit of two cycles ago now has its pool
        if (debit_hist[side][1].p_valid) begin
          pending[side].push_back(
              '{is_np: 0, vc: debit_hist[side][1].p_vc, shared: debit_pool[side].p_shared,
              lines: int'(debit_hist[side][1].p_lines), due: cycle + LinkLatency});
        end
        if (debit_hist[side][1].np_valid) begin
          pending[side].push_back(
              '{is_np: 1, vc: debit_hist[side][1].np_vc, shared: debit_pool[side].np_shared,
              lines: int'(debit_hist[side][1].np_lines), due: cycle + LinkLatency});
        end
        while (pending[side].size() != 0) begin
          in_link[side].push_back(pending[side].pop_front());
          tlps_sent++;
        end
        debit_hist[side][1] = debit_hist[side][0];
        debit_hist[side][0] = debit[side];
        tx_ok_last[side] <= tx_ok[side];
      end
    end
  end

  // Far buffer: take arrivals, free at random unless stalled
  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < NumSides; side++) begin
        credit_free_t next_take[2], next_free[2];
        next_take = '{default: '0};
        next_free = '{default: '0};
        for (int port = 0; port < 2; port++) begin
          if (in_link[side].size() != 0 && in_link[side][0].due <= cycle) begin
            tlp_t tlp;
            tlp = in_link[side].pop_front();
            next_take[port] = '{
                valid: 1'b1,
                is_np: tlp.is_np,
                vc: tlp.vc,
                shared: tlp.shared,
                lines: 3'(tlp.lines)
            };
            buffer[1-side].push_back(tlp);
          end
        end
        for (int port = 0; port < 2; port++) begin
          if (frees_on && buffer[1-side].size() > 2 && $urandom_range(0, 99) < free_pct) begin
            int   pick;
            tlp_t tlp;
            pick = $urandom_range(0, buffer[1-side].size() - 3);
            tlp  = buffer[1-side][pick];
            buffer[1-side].delete(pick);
            next_free[port] = '{
                valid: 1'b1,
                is_np: tlp.is_np,
                vc: tlp.vc,
                shared: tlp.shared,
                lines: 3'(tlp.lines)
            };
          end else if (frees_on && traffic_pct == 0 && buffer[1-side].size() != 0) begin
            tlp_t tlp;
            tlp = buffer[1-side].pop_front();
            next_free[port] = '{
                valid: 1'b1,
                is_np: tlp.is_np,
                vc: tlp.vc,
                shared: tlp.shared,
                lines: 3'(tlp.lines)
            };
          end
        end
        take[1-side] <= next_take;
        free[1-side] <= next_free;
      end
    end
  end

  // Applied partition of each receiver, mirrored from the commit and the flit boundary
  credit_partition_t applied[NumSides], before_apply[NumSides], shadow[NumSides];
  bit apply_pending[NumSides];
  int since_apply[NumSides];
  int raises_checked = 0;

  always @(posedge clk) begin
    for (int side = 0; side < NumSides; side++) begin
      if (partition_commit[side]) begin
        shadow[side] = partition[side];
        apply_pending[side] = 1'b1;
      end else if (apply_pending[side] && (flit_boundary || link_state == LINK_DOWN)) begin
        before_apply[side] = applied[side];
        applied[side] = shadow[side];
        apply_pending[side] = 1'b0;
        since_apply[side] = 0;
      end else if (since_apply[side] < 1000) begin
        since_apply[side]++;
      end
    end
  end

  // A raised limit never lifts a counter above its allotment: held, on the way and still
  // usable by the peer together. For a while after a change either allotment is accepted,
  // since a limit raised just before it may wait for its turn in a flit header.
  // Last limit each receiver put out per counter, lost or not, until a reclaim resets it
  logic [CREDIT_W-1:0] last_sent[NumSides][NUM_CU_SEL];
  bit last_sent_valid[NumSides][NUM_CU_SEL];

  function automatic void check_raise(int receiver, credit_update_t update);
    int side, ctype, idx, committed, allot, new_room;
    logic [CREDIT_W-1:0] consumed, room, step;
    tlp_t tlps[$];
    side = 1 - receiver;
    ctype = int'(update.cu_sel) % 2;
    idx = int'(update.cu_sel) / 2;
    consumed = (side == 0) ? u_side0.u_tx.consumed_q[ctype][idx] :
        u_side1.u_tx.consumed_q[ctype][idx];
    room = update.cu_value - consumed;
    new_room = room[CREDIT_W-1] ? 0 : int'(room);
    if (last_sent_valid[receiver][update.cu_sel]) begin
      step = update.cu_value - last_sent[receiver][update.cu_sel];
    end else begin
      step = room - CREDIT_W'(future_room(side, ctype, idx));
    end
    last_sent[receiver][update.cu_sel] = update.cu_value;
    last_sent_valid[receiver][update.cu_sel] = 1'b1;
    if (step == '0 || step[CREDIT_W-1]) return;
    committed = new_room;
    tlps = buffer[receiver];
    foreach (tlps[n]) begin
      if (counter_of(tlps[n].is_np, tlps[n].vc, tlps[n].shared) == idx) begin
        committed += (ctype == 0) ? 1 : tlps[n].lines;
      end
    end
    tlps = in_link[side];
    foreach (tlps[n]) begin
      if (counter_of(tlps[n].is_np, tlps[n].vc, tlps[n].shared) == idx) begin
        committed += (ctype == 0) ? 1 : tlps[n].lines;
      end
    end
    allot = int'(partition_allot(applied[receiver], 1'(ctype), CREDIT_IDX_W'(idx)));
    if (since_apply[receiver] < 64) begin
      int earlier;
      earlier = int'(partition_allot(before_apply[receiver], 1'(ctype), CREDIT_IDX_W'(idx)));
      if (earlier > allot) allot = earlier;
    end
    if (committed > allot) begin
      fail($sformatf(
           "side %0d raised counter %0d/%0d to %0d committed, allotment %0d",
           receiver,
           ctype,
           idx,
           committed,
           allot
           ));
    end
    raises_checked++;
  endfunction

  // Flit headers: one update every other cycle, some lost on the way
  always @(posedge clk) begin
    if (rst_n) begin
      flit_boundary <= (link_state != LINK_DOWN) && cycle[0];
      for (int side = 0; side < NumSides; side++) begin
        rx_cu_valid[1-side] <= 1'b0;
        if (flit_boundary && cu[side].cu_valid) begin
          if (cu[side].cu_sel >= cu_sel_e'(12)) confirmations++;
          else if (cu[side].cu_sel >= cu_sel_e'(10)) requests++;
          else if (link_state != LINK_DOWN) check_raise(side, cu[side]);
          if ($urandom_range(0, 99) >= loss_pct) begin
            cu_wire[side].push_back('{cu: cu[side], due: cycle + LinkLatency});
          end
        end
        if (cu_wire[side].size() != 0 && cu_wire[side][0].due <= cycle) begin
          credit_update_t delivered;
          delivered = cu_wire[side].pop_front().cu;
          rx_cu_valid[1-side] <= 1'b1;
          rx_cu[1-side] <= delivered;
          if (delivered.cu_sel >= cu_sel_e'(12)) begin
            last_sent_valid[1-side][2 * int'(delivered.cu_value[11:9]) +
                                    int'(delivered.cu_sel[0])] = 1'b0;
          end
        end
        if (link_state == LINK_DOWN) last_sent_valid[side] = '{default: 1'b0};
        if (link_state == LINK_DOWN) cu_wire[side].delete();
      end
      if (link_state == LINK_DOWN) begin
        for (int side = 0; side < NumSides; side++) begin
          in_link[side].delete();
          pending[side].delete();
        end
      end
      check_conservation();
    end
  end

  // Every counter granted exactly its allotment once traffic has stopped and drained
  function automatic void check_settled(string when);
    for (int side = 0; side < NumSides; side++) begin
      for (int ctype = 0; ctype < 2; ctype++) begin
        for (int idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
          int room, allot;
          room  = future_room(side, ctype, idx);
          allot = int'(partition_allot(partition[1-side], 1'(ctype), CREDIT_IDX_W'(idx)));
          if (room != allot) begin
            fail($sformatf(
                 "%s: side %0d counter %0d/%0d has %0d credits, allotment %0d",
                 when,
                 side,
                 ctype,
                 idx,
                 room,
                 allot
                 ));
          end
        end
      end
    end
  endfunction

  task automatic commit_partition(credit_partition_t next);
    partition[0] <= next;
    partition[1] <= next;
    @(posedge clk);
    partition_commit[0] <= 1'b1;
    partition_commit[1] <= 1'b1;
    @(posedge clk);
    partition_commit[0] <= 1'b0;
    partition_commit[1] <= 1'b0;
  endtask

  task automatic settle(string when);
    traffic_pct = 0;
    frees_on = 1'b1;
    repeat (3000) @(posedge clk);
    check_settled(when);
  endtask

  task automatic link_up();
    link_state <= LINK_INIT;
    for (int wait_cycles = 0; !(credits_ready[0] && credits_ready[1]); wait_cycles++) begin
      @(posedge clk);
      if (wait_cycles > 2000) begin
        fail("credits never became ready");
        break;
      end
    end
    link_state <= LINK_UP;
    @(posedge clk);
  endtask

  credit_partition_t part_a, part_b, part_c;

  initial begin
    link_state = LINK_DOWN;
    flit_boundary = 1'b0;
    for (int side = 0; side < NumSides; side++) begin
      tx_ok_last[side] = '0;
      rx_cu_valid[side] = 1'b0;
      rx_cu[side] = '0;
      take[side] = '{default: '0};
      free[side] = '{default: '0};
      partition[side] = BasePartition;
      applied[side] = BasePartition;
      before_apply[side] = BasePartition;
      shadow[side] = BasePartition;
      apply_pending[side] = 1'b0;
      since_apply[side] = 1000;
      last_sent_valid[side] = '{default: 1'b0};
      partition_commit[side] = 1'b0;
      debit[side] = '0;
      debit_hist[side][0] = '0;
      debit_hist[side][1] = '0;
    end

    // Shrink posted VC0 data and the shared pool, grow the rest
    part_a = BasePartition;
    part_a.ded_data_p0 = 9'd40;
    part_a.sh_data = 9'd32;
    part_a.ded_data_np0 = 9'd48;
    part_a.ded_data_p1 = 9'd120;
    part_a.ded_hdr_p0 = 9'd60;
    part_a.ded_hdr_np1 = 9'd84;

    // Move posted VC1 almost entirely to non-posted VC0
    part_b = part_a;
    part_b.ded_hdr_p1 = 9'd4;
    part_b.ded_data_p1 = 9'd8;
    part_b.ded_hdr_np0 = 9'd140;
    part_b.ded_data_np0 = 9'd160;

    // Shared pool grows from the dedicated posted counters
    part_c = part_b;
    part_c.ded_data_p0 = 9'd16;
    part_c.ded_hdr_p0 = 9'd16;
    part_c.sh_data = 9'd56;
    part_c.sh_hdr = 9'd140;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    link_up();

    // Steady traffic on the default partition
    repeat (3000) @(posedge clk);
    settle("default partition");

    // Shrink and grow under traffic
    traffic_pct = 70;
    repeat (500) @(posedge clk);
    commit_partition(part_a);
    repeat (3000) @(posedge clk);
    settle("partition A");

    // Change with the buffer full and no frees
    traffic_pct = 90;
    frees_on = 1'b0;
    repeat (2000) @(posedge clk);
    commit_partition(part_b);
    repeat (2000) @(posedge clk);
    frees_on = 1'b1;
    repeat (2000) @(posedge clk);
    settle("partition B after a full buffer");

    // Idle shrinking classes: only reclaim can move their credits
    traffic_pct = 0;
    repeat (200) @(posedge clk);
    commit_partition(part_c);
    settle("partition C with idle classes");

    // Link down with a full buffer, then a new session
    traffic_pct = 90;
    frees_on = 1'b0;
    repeat (2000) @(posedge clk);
    link_state <= LINK_DOWN;
    repeat (100) @(posedge clk);
    link_up();
    repeat (1500) @(posedge clk);
    frees_on = 1'b1;
    repeat (1500) @(posedge clk);
    settle("new session");

    if (confirmations == 0) fail("no reclaim was confirmed");
    if (tlps_sent < 5000) fail($sformatf("only %0d TLPs sent", tlps_sent));
    if (raises_checked < 1000) fail($sformatf("only %0d raises checked", raises_checked));
    $display(
        "credit: %0d TLPs, %0d reclaim requests, %0d confirmations, %0d raises, %0d checks, %0d errors",
        tlps_sent, requests, confirmations, raises_checked, checks, errors);
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "credit_partition";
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
