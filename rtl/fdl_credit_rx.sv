// Receive side of the credit manager: advertised limits, returns, partition and reclaim
//
// For every counter we track what the receive buffer holds and what the peer may still
// send, and their sum is what we have committed. Freed credits go straight back while a
// counter is within its allotment, and a counter below its allotment grows only from space
// that no counter has committed, so a partition change or a new session never promises
// more than the buffer. A counter that stays above its allotment with credits the peer has
// not used is reclaimed through the exchange described in fdl_credit_pkg. Each flit header
// carries the counter whose advertisement is furthest ahead of what the peer was last told,
// and every eighth header refreshes the counters in turn, so an update lost with a bad flit
// is repeated even while other counters keep changing. A counter takes part in neither
// choice before its first grow of a session, so its first update already carries its
// allotment less what the old TLPs hold.

`include "fdl_assert.svh"

module fdl_credit_rx
  import fdl_pkg::*;
  import fdl_credit_pkg::*;
#(
    parameter credit_partition_t DEFAULT_PARTITION = CREDIT_PARTITION_DEFAULT,
    parameter int unsigned NUM_CREDIT_PORTS = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    session_i,
    input  logic                    up_i,
    input  logic                    flit_boundary_i,
    input  credit_free_t            credit_take_i     [NUM_CREDIT_PORTS],
    input  credit_free_t            credit_free_i     [NUM_CREDIT_PORTS],
    input  credit_partition_t       partition_i,
    input  logic                    partition_commit_i,
    input  logic                    rx_cu_valid_i,
    input  credit_update_t          rx_cu_i,
    output credit_update_t          cu_o,
    input  logic                    cu_taken_i,
    output logic              [8:0] cap_hdr_o,
    output logic              [8:0] cap_data_o
);

  localparam int unsigned AmountW = 10;
  localparam int unsigned SlotW = 4;
  localparam int unsigned LagW = 6;
  localparam int unsigned RefreshEvery = 8;
  localparam int unsigned RefreshCountW = $clog2(RefreshEvery);
  // A pending reclaim request competes as a counter this far behind
  localparam int unsigned ReclaimLag = 8;
  localparam int unsigned TreeSlots = 16;
  localparam int unsigned BufferSize[NUM_CREDIT_TYPES] = '{RX_HDR_CREDITS, RX_DATA_CREDITS};

  // Arrays cover every counter index code, so no read can land outside them
  localparam int unsigned CreditSlots = 2 ** CREDIT_IDX_W;

  typedef logic [AmountW-1:0] amount_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // A visit of the grow pass, which may grow the counter by nothing
  typedef struct packed {
    logic                    valid;
    logic [CREDIT_IDX_W-1:0] idx;
    amount_t                 amount;
  } grow_t;

  credit_partition_t shadow_q, applied_q;
  logic apply_pending_q;

  amount_t commit_d[NUM_CREDIT_TYPES][CreditSlots], commit_q[NUM_CREDIT_TYPES][CreditSlots];
  amount_t held_d[NUM_CREDIT_TYPES][CreditSlots], held_q[NUM_CREDIT_TYPES][CreditSlots];
  amount_t unused_d[NUM_CREDIT_TYPES][CreditSlots], unused_q[NUM_CREDIT_TYPES][CreditSlots];
  credit_t adv_d[NUM_CREDIT_TYPES][CreditSlots], adv_q[NUM_CREDIT_TYPES][CreditSlots];
  amount_t alloc[NUM_CREDIT_TYPES][CreditSlots];
  amount_t taken_d[NUM_CREDIT_TYPES][CreditSlots], taken[NUM_CREDIT_TYPES][CreditSlots];
  amount_t freed_d[NUM_CREDIT_TYPES][CreditSlots], freed[NUM_CREDIT_TYPES][CreditSlots];
  amount_t give_back[NUM_CREDIT_TYPES][CreditSlots];

  // Growth from uncommitted space, chosen and applied on alternate cycles
  logic grow_phase_q;
  logic [CREDIT_IDX_W-1:0] grow_ptr_q;
  grow_t grow_d[NUM_CREDIT_TYPES], grow_q[NUM_CREDIT_TYPES];
  amount_t uncommitted[NUM_CREDIT_TYPES];
  logic [CreditSlots-1:0] grown_d, grown_q;

  // Reclaim of unused credits
  logic rc_active_d, rc_active_q;
  logic rc_type_d, rc_type_q;
  logic [CREDIT_IDX_W-1:0] rc_idx_d, rc_idx_q;
  logic rc_id_d, rc_id_q;
  logic [RECLAIM_KEEP_W-1:0] rc_keep_d, rc_keep_q;
  logic [SlotW-1:0] rc_scan_q;
  logic conf_match;
  logic [RECLAIM_LIMIT_W-1:0] released_low;
  amount_t released;

  // Update choice
  logic [SlotW-1:0] sel_q, sel_d;
  logic sel_valid_d, sel_valid_q;
  logic update_taken;
  logic [SlotW-1:0] refresh_ptr_q, refresh_ptr_d;
  logic [RefreshCountW-1:0] header_count_q, header_count_d;
  logic [SlotW-1:0] flush_left_q, flush_left_d;
  logic [SlotW-1:0] behind_d, behind_q;
  logic behind_valid_d, behind_valid_q;
  logic [NUM_CU_SEL-1:0] sel_onehot_q, taken_onehot_q;
  credit_t sent_q[NUM_CU_SEL];
  logic [LagW-1:0] lag_d[NUM_CU_SEL], lag_q[NUM_CU_SEL];

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (slot == SlotW'(NUM_CU_SEL - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [CREDIT_IDX_W-1:0] credit_idx(logic shared, logic vc, logic is_np);
    return shared ? CREDIT_IDX_SHARED : {1'b0, vc, is_np};
  endfunction

  for (genvar ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin : gen_alloc_type
    for (genvar idx = 0; idx < CreditSlots; idx++) begin : gen_alloc_idx
      if (idx < NUM_CREDIT_IDX) begin : gen_used
        assign alloc[ctype][idx] = amount_t'(partition_allot(
            applied_q, ctype[0], CREDIT_IDX_W'(idx)
        ));
      end else begin : gen_spare
        assign alloc[ctype][idx] = '0;
      end
    end
  end

  assign cap_hdr_o  = applied_q.cap_hdr;
  assign cap_data_o = applied_q.cap_data;

  // Takes and frees per counter, registered so that the counters see them one cycle later
  always_comb begin
    for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      for (int unsigned idx = 0; idx < CreditSlots; idx++) begin
        taken_d[ctype][idx] = '0;
        freed_d[ctype][idx] = '0;
      end
    end
    for (int unsigned port = 0; port < NUM_CREDIT_PORTS; port++) begin
      if (credit_take_i[port].valid) begin
        taken_d[CREDIT_TYPE_HDR][credit_idx(
            credit_take_i[port].shared, credit_take_i[port].vc, credit_take_i[port].is_np
        )] += 1'b1;
        taken_d[CREDIT_TYPE_DATA][credit_idx(
            credit_take_i[port].shared, credit_take_i[port].vc, credit_take_i[port].is_np
        )] += amount_t'(credit_take_i[port].lines);
      end
      if (credit_free_i[port].valid) begin
        freed_d[CREDIT_TYPE_HDR][credit_idx(
            credit_free_i[port].shared, credit_free_i[port].vc, credit_free_i[port].is_np
        )] += 1'b1;
        freed_d[CREDIT_TYPE_DATA][credit_idx(
            credit_free_i[port].shared, credit_free_i[port].vc, credit_free_i[port].is_np
        )] += amount_t'(credit_free_i[port].lines);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        for (int unsigned idx = 0; idx < CreditSlots; idx++) begin
          taken[ctype][idx] <= '0;
          freed[ctype][idx] <= '0;
        end
      end
    end else begin
      taken <= taken_d;
      freed <= freed_d;
    end
  end

  // Space nobody has committed
  always_comb begin
    for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      int unsigned total;
      total = 0;
      for (int unsigned idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
        total += int'(commit_q[ctype][idx]);
      end
      uncommitted[ctype] = (total >= BufferSize[ctype]) ? '0 : amount_t'(BufferSize[ctype] - total);
    end
  end

  // Every counter's grow is worked out and the pointer only picks one, which keeps the
  // pointer's decode off the subtractions
  always_comb begin
    for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      grow_d[ctype].idx = grow_ptr_q;
      grow_d[ctype].valid = !grow_phase_q && session_i;
      grow_d[ctype].amount = '0;
      for (int unsigned idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
        amount_t room, amount;
        logic frozen;
        frozen = rc_active_q && rc_type_q == ctype[0] && rc_idx_q == CREDIT_IDX_W'(idx);
        room = (alloc[ctype][idx] > commit_q[ctype][idx]) ?
            alloc[ctype][idx] - commit_q[ctype][idx] : '0;
        amount = (room < uncommitted[ctype]) ? room : uncommitted[ctype];
        if (grow_ptr_q == CREDIT_IDX_W'(idx) && !frozen) begin
          grow_d[ctype].amount = amount;
        end
      end
    end
  end

  // Both types are visited together, and the mark is set with the grow's own adv_q write
  always_comb begin
    grown_d = '0;
    for (int unsigned idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
      grown_d[idx] = session_i && (grown_q[idx] ||
          (grow_q[CREDIT_TYPE_HDR].valid && grow_q[CREDIT_TYPE_HDR].idx == CREDIT_IDX_W'(idx)));
    end
  end

  // Confirmation of our reclaim request
  assign conf_match = rx_cu_valid_i && rx_cu_i.cu_valid && rx_cu_i.cu_sel[3:2] == 2'b11 &&
      rc_active_q && rx_cu_i.cu_sel[1] == rc_id_q && rx_cu_i.cu_sel[0] == rc_type_q &&
      rx_cu_i.cu_value[11:9] == rc_idx_q;
  assign released_low = adv_q[rc_type_q][rc_idx_q][RECLAIM_LIMIT_W-1:0] -
      rx_cu_i.cu_value[RECLAIM_LIMIT_W-1:0];
  assign released = amount_t'(released_low);

  // Returns that go straight back. Below its allotment a counter returns every freed credit,
  // and above it only what the free takes it below. This is the smaller of the free and
  // the room left after it, and the room is one signed sum, so no subtraction waits for
  // another.
  always_comb begin
    for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      for (int unsigned idx = 0; idx < CreditSlots; idx++) begin
        logic [AmountW+1:0] room_after;
        logic frozen;
        frozen = rc_active_q && rc_type_q == ctype[0] && rc_idx_q == CREDIT_IDX_W'(idx);
        room_after = (AmountW + 2)'(alloc[ctype][idx]) + (AmountW + 2)'(freed[ctype][idx]) -
            (AmountW + 2)'(commit_q[ctype][idx]);
        if (!session_i || frozen) begin
          give_back[ctype][idx] = '0;
        end else if (alloc[ctype][idx] >= commit_q[ctype][idx]) begin
          give_back[ctype][idx] = freed[ctype][idx];
        end else if (!room_after[AmountW+1]) begin
          give_back[ctype][idx] = room_after[AmountW-1:0];
        end else begin
          give_back[ctype][idx] = '0;
        end
      end
    end
  end

  // Counters
  // A frozen counter gives nothing back, so a counter either takes a return or gives up
  // the reclaimed credits. The rest of each sum comes from registers, and the late return
  // or release is added last.
  always_comb begin
    commit_d = commit_q;
    held_d = held_q;
    unused_d = unused_q;
    adv_d = adv_q;
    for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      for (int unsigned idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
        amount_t back, grow, commit_base, unused_base;
        credit_t adv_base, adv_released;
        logic [CREDIT_W-RECLAIM_LIMIT_W-1:0] adv_high;
        logic [RECLAIM_LIMIT_W-1:0] adv_low, conf_low;
        logic reclaiming, wraps;
        reclaiming = conf_match && rc_active_q && rc_type_q == ctype[0] &&
            rc_idx_q == CREDIT_IDX_W'(idx);
        back = give_back[ctype][idx];
        grow = (grow_q[ctype].valid && grow_q[ctype].idx == CREDIT_IDX_W'(idx)) ?
            grow_q[ctype].amount : '0;
        commit_base = commit_q[ctype][idx] - freed[ctype][idx] + grow;
        unused_base = unused_q[ctype][idx] - taken[ctype][idx] + grow;
        adv_base = adv_q[ctype][idx] + credit_t'(grow);

        // A confirmed counter is the one released_low was taken from, so the release is
        // its own low bits less the confirmed ones, plus 512 where that wraps. Its low bits
        // become the confirmed limit, and the other sums take the release in two parts so
        // that only one adder follows the update.
        adv_low = adv_q[ctype][idx][RECLAIM_LIMIT_W-1:0];
        conf_low = rx_cu_i.cu_value[RECLAIM_LIMIT_W-1:0];
        wraps = adv_low < conf_low;
        adv_high = adv_q[ctype][idx][CREDIT_W-1:RECLAIM_LIMIT_W];
        if (wraps) begin
          adv_high = adv_high - 1'b1;
        end
        adv_released = {adv_high, conf_low} + credit_t'(grow);

        held_d[ctype][idx] = held_q[ctype][idx] + taken[ctype][idx] - freed[ctype][idx];
        if (reclaiming) begin
          commit_d[ctype][idx] = (commit_base - amount_t'(adv_low) + amount_t'(conf_low)) ^
              {wraps, RECLAIM_LIMIT_W'(0)};
          unused_d[ctype][idx] = (unused_base - amount_t'(adv_low) + amount_t'(conf_low)) ^
              {wraps, RECLAIM_LIMIT_W'(0)};
          adv_d[ctype][idx] = adv_released;
        end else begin
          commit_d[ctype][idx] = commit_base + back;
          unused_d[ctype][idx] = unused_base + back;
          adv_d[ctype][idx] = adv_base + credit_t'(back);
        end

        // Between sessions only the old TLPs remain committed
        if (!session_i) begin
          commit_d[ctype][idx] = held_d[ctype][idx];
          unused_d[ctype][idx] = '0;
          adv_d[ctype][idx] = '0;
        end
      end
    end
  end

  // Reclaim: one counter at a time, only while the link is up
  always_comb begin
    logic scan_type;
    logic [CREDIT_IDX_W-1:0] scan_idx;
    amount_t room;
    scan_type = rc_scan_q[0];
    scan_idx = rc_scan_q[3:1];
    room = (alloc[scan_type][scan_idx] > held_q[scan_type][scan_idx]) ?
        alloc[scan_type][scan_idx] - held_q[scan_type][scan_idx] : '0;

    rc_active_d = rc_active_q;
    rc_type_d = rc_type_q;
    rc_idx_d = rc_idx_q;
    rc_id_d = rc_id_q;
    rc_keep_d = rc_keep_q;
    if (!rc_active_q && up_i && commit_q[scan_type][scan_idx] > alloc[scan_type][scan_idx] &&
        unused_q[scan_type][scan_idx] != '0) begin
      rc_active_d = 1'b1;
      rc_type_d = scan_type;
      rc_idx_d = scan_idx;
      rc_keep_d = (room > amount_t'(2 ** RECLAIM_KEEP_W - 1)) ? '1 : RECLAIM_KEEP_W'(room);
    end
    if (conf_match) begin
      rc_active_d = 1'b0;
      rc_id_d = !rc_id_q;
    end
    if (!session_i) begin
      rc_active_d = 1'b0;
    end
  end

  // How far each advertisement is ahead of the value last sent, saturated. A reclaim
  // request has no value, so its counter gets a fixed lag while the request stands.
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_CU_SEL; slot++) begin
      credit_t ahead;
      ahead = adv_q[slot%2][slot/2] - sent_q[slot];
      lag_d[slot] = (ahead >= credit_t'(2 ** LagW)) ? '1 : LagW'(ahead);
      if (rc_active_q && SlotW'(slot) == {rc_idx_q, rc_type_q}) begin
        lag_d[slot] = LagW'(ReclaimLag);
      end
    end
  end

  // One update per flit header: the counter furthest behind, and every eighth header the
  // next counter in turn. The search is registered, so it leaves out the counter now
  // chosen and the one taken last cycle, whose lags are not yet up to date. It also leaves
  // out a counter not yet grown this session, whose lag can come from early returns alone.
  always_comb begin
    logic [ LagW-1:0] tree_lag [TreeSlots];
    logic [SlotW-1:0] tree_slot[TreeSlots];

    for (int unsigned slot = 0; slot < TreeSlots; slot++) begin
      tree_slot[slot] = SlotW'(slot);
      tree_lag[slot]  = '0;
      if (slot < NUM_CU_SEL && !sel_onehot_q[slot] && !taken_onehot_q[slot] &&
          grown_q[slot/2]) begin
        tree_lag[slot] = lag_q[slot];
      end
    end
    for (int unsigned width = TreeSlots / 2; width >= 1; width /= 2) begin
      for (int unsigned slot = 0; slot < width; slot++) begin
        if (tree_lag[2*slot+1] > tree_lag[2*slot]) begin
          tree_lag[slot]  = tree_lag[2*slot+1];
          tree_slot[slot] = tree_slot[2*slot+1];
        end else begin
          tree_lag[slot]  = tree_lag[2*slot];
          tree_slot[slot] = tree_slot[2*slot];
        end
      end
    end
    behind_d = tree_slot[0];
    behind_valid_d = session_i && (tree_lag[0] != '0);
  end

  // Headers that carried an update
  assign update_taken = cu_taken_i && sel_valid_q;

  // A whole refresh turn opens every session and follows every partition change. At the
  // start it sends each counter as soon as it is ready, in the order the grow pass raises
  // them, and after a change it keeps a limit raised under the old partition from waiting up
  // to 80 headers, where the peer would take it for a raise above the new allotment.
  always_comb begin
    logic refresh_turn, refresh_ready, behind_ready;
    logic [SlotW-1:0] refresh_next;
    header_count_d = update_taken ? header_count_q + 1'b1 : header_count_q;
    refresh_next   = next_slot(refresh_ptr_q);
    refresh_ptr_d  = refresh_ptr_q;
    refresh_ready  = grown_q[refresh_ptr_q[3:1]];
    if (update_taken && sel_q == refresh_ptr_q) begin
      refresh_ptr_d = refresh_next;
      refresh_ready = grown_q[refresh_next[3:1]];
    end
    refresh_turn = update_taken ? (header_count_q == RefreshCountW'(RefreshEvery - 2)) :
        (header_count_q == RefreshCountW'(RefreshEvery - 1));

    flush_left_d = flush_left_q;
    if (update_taken && sel_q == refresh_ptr_q && flush_left_q != '0) begin
      flush_left_d = flush_left_q - 1'b1;
    end
    if (apply_pending_q && !partition_commit_i && flit_boundary_i) begin
      flush_left_d = SlotW'(NUM_CU_SEL);
    end

    // Choice for the next header
    behind_ready = behind_valid_q && !(update_taken && behind_q == sel_q);
    if (flush_left_q != '0) begin
      sel_d = refresh_ptr_d;
      sel_valid_d = refresh_ready;
    end else if ((refresh_turn || !behind_ready) && refresh_ready) begin
      sel_d = refresh_ptr_d;
      sel_valid_d = 1'b1;
    end else begin
      sel_d = behind_q;
      sel_valid_d = behind_ready;
    end

    // Between sessions the rotation goes back to the first counter
    if (!session_i) begin
      header_count_d = '0;
      refresh_ptr_d = '0;
      flush_left_d = SlotW'(NUM_CU_SEL);
      sel_valid_d = 1'b0;
    end
  end

  always_comb begin
    cu_o.cu_valid = session_i && sel_valid_q;
    if (rc_active_q && sel_q == {rc_idx_q, rc_type_q}) begin
      cu_o.cu_sel   = cu_sel_e'(CU_RECLAIM_REQ | {3'b000, rc_type_q});
      cu_o.cu_value = {rc_idx_q, rc_id_q, rc_keep_q};
    end else begin
      cu_o.cu_sel   = cu_sel_e'(sel_q);
      cu_o.cu_value = adv_q[sel_q[0]][sel_q[3:1]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= DEFAULT_PARTITION;
      applied_q <= DEFAULT_PARTITION;
      apply_pending_q <= 1'b0;
      for (int unsigned ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
        for (int unsigned idx = 0; idx < CreditSlots; idx++) begin
          commit_q[ctype][idx] <= '0;
          held_q[ctype][idx]   <= '0;
          unused_q[ctype][idx] <= '0;
          adv_q[ctype][idx]    <= '0;
        end
        grow_q[ctype] <= '0;
      end
      grow_phase_q <= 1'b0;
      grow_ptr_q <= '0;
      rc_active_q <= 1'b0;
      rc_type_q <= 1'b0;
      rc_idx_q <= '0;
      rc_id_q <= 1'b0;
      rc_keep_q <= '0;
      rc_scan_q <= '0;
      sel_q <= '0;
      sel_valid_q <= 1'b0;
      grown_q <= '0;
      refresh_ptr_q <= '0;
      header_count_q <= '0;
      flush_left_q <= '0;
      behind_q <= '0;
      behind_valid_q <= 1'b0;
      sel_onehot_q <= NUM_CU_SEL'(1);
      taken_onehot_q <= '0;
      for (int unsigned slot = 0; slot < NUM_CU_SEL; slot++) begin
        sent_q[slot] <= '0;
        lag_q[slot]  <= '0;
      end
    end else begin
      // Partition: taken at the commit, applied at the next flit boundary
      if (partition_commit_i) begin
        shadow_q <= partition_i;
        apply_pending_q <= 1'b1;
      end else if (apply_pending_q && (flit_boundary_i || !session_i)) begin
        applied_q <= shadow_q;
        apply_pending_q <= 1'b0;
      end
      commit_q <= commit_d;
      held_q <= held_d;
      unused_q <= unused_d;
      adv_q <= adv_d;
      grow_q <= grow_d;
      // The grow pass starts every session at the first counter
      if (!session_i) begin
        grow_phase_q <= 1'b0;
        grow_ptr_q   <= '0;
      end else begin
        grow_phase_q <= !grow_phase_q;
        if (grow_phase_q) begin
          grow_ptr_q <= (grow_ptr_q == CREDIT_IDX_SHARED) ? '0 : grow_ptr_q + 1'b1;
        end
      end
      rc_active_q <= rc_active_d;
      rc_type_q <= rc_type_d;
      rc_idx_q <= rc_idx_d;
      rc_id_q <= rc_id_d;
      rc_keep_q <= rc_keep_d;
      if (!rc_active_q) begin
        rc_scan_q <= next_slot(rc_scan_q);
      end
      sel_q <= sel_d;
      sel_valid_q <= sel_valid_d;
      grown_q <= grown_d;
      refresh_ptr_q <= refresh_ptr_d;
      header_count_q <= header_count_d;
      flush_left_q <= flush_left_d;
      behind_q <= behind_d;
      behind_valid_q <= behind_valid_d;
      sel_onehot_q <= NUM_CU_SEL'(1) << sel_d;
      taken_onehot_q <= update_taken ? sel_onehot_q : '0;
      lag_q <= lag_d;
      for (int unsigned slot = 0; slot < NUM_CU_SEL; slot++) begin
        if (!session_i) begin
          sent_q[slot] <= '0;
        end else if (update_taken && sel_q == SlotW'(slot) &&
                     !(rc_active_q && sel_q == {rc_idx_q, rc_type_q})) begin
          sent_q[slot] <= adv_q[slot%2][slot/2];
        end
      end
    end
  end

  // Buffer never overcommitted, and every counter consistent
  for (genvar ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin : gen_check_type
    int unsigned committed_total;
    always_comb begin
      committed_total = 0;
      for (int unsigned idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
        committed_total += int'(commit_q[ctype][idx]);
      end
    end
    `FDL_ASSERT(WithinBuffer, committed_total <= BufferSize[ctype])
    for (genvar idx = 0; idx < NUM_CREDIT_IDX; idx++) begin : gen_check_idx
      `FDL_ASSERT(CommitSplits, commit_q[ctype][idx] == held_q[ctype][idx] + unused_q[ctype][idx])
      `FDL_ASSERT(TakeCovered, taken[ctype][idx] <= unused_q[ctype][idx])
      `FDL_ASSERT(FreeHeld, freed[ctype][idx] <= held_q[ctype][idx] + taken[ctype][idx])

      // The return is the smaller of the free and the room under the allotment after it
      amount_t after_free, room;
      assign after_free = commit_q[ctype][idx] - freed[ctype][idx];
      assign room = (alloc[ctype][idx] > after_free) ? alloc[ctype][idx] - after_free : '0;
      `FDL_ASSERT(GiveBackRule,
                  !session_i || (rc_active_q && rc_type_q == ctype[0] && rc_idx_q == idx) ||
                  give_back[ctype][idx] == ((freed[ctype][idx] < room) ? freed[ctype][idx] : room))
    end
  end

  `FDL_ASSERT(ReleaseUnused, conf_match |-> released <= unused_q[rc_type_q][rc_idx_q])
  `FDL_ASSERT(
      UpdateInRange,
      32'(sel_q) < NUM_CU_SEL && 32'(refresh_ptr_q) < NUM_CU_SEL && 32'(behind_q) < NUM_CU_SEL)
  for (genvar port = 0; port < NUM_CREDIT_PORTS; port++) begin : gen_take_check
    `FDL_ASSERT(NoTakeBetweenSessions, !session_i |-> !credit_take_i[port].valid)
  end
  `FDL_ASSERT(UpdateAfterGrow, cu_o.cu_valid |-> grown_q[sel_q[3:1]])
  `FDL_ASSERT_KNOWN(CuKnown, cu_o)
  `FDL_COVER(ReclaimDone, conf_match)
  `FDL_COVER(PartitionApplied, apply_pending_q && flit_boundary_i && session_i)

endmodule
