// Completion shares of the receive buffer. We count per function the units of
// the completions that its dispatched non-posted requests will make, and give
// them back as the transmit queues pop the completions or a request ends
// without one. A held request on its way back reserves its own units from the
// cycle after its list is picked until it leaves the engine. A request of a
// function with posted TLPs listed on its VC in the transmit queues takes the
// total up to TOTAL_SHARE - CPL_RESERVE only, so the last units serve requests
// whose completions cannot wait behind posted TLPs of their own. We also count per
// function and VC the requests held and not yet back at the engine, because
// the new requests of that function and VC are held behind them.

`include "fdl_assert.svh"

module fdl_rx_shares #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned FUNC_SHARE    = 96,
    parameter int unsigned TOTAL_SHARE   = 128,
    parameter int unsigned CPL_RESERVE   = 16,
    parameter int unsigned STALL_TOTAL   = 64,
    parameter int unsigned FLR_TOTAL     = 136
) (
    input logic clk_i,
    input logic rst_ni,

    // Non-posted engine, one request a cycle: units taken (also by a request
    // that came back), a new request that it may take, whether the take's
    // decision saw its function and VC stalled, the reservation of a request
    // that came back given up as it leaves, a request held, and a held
    // request back at the engine
    input logic                       take_i,
    input logic                       claim_i,
    input logic                       take_back_i,
    input logic [                1:0] take_units_i,
    input logic                       take_flr_i,
    input logic                       take_stalled_i,
    input logic                       release_i,
    input logic [                1:0] release_units_i,
    input logic                       hold_i,
    input logic                       arrived_i,
    input logic [fdl_pkg::FUNC_W-1:0] engine_func_i,
    input logic                       engine_vc_i,

    // Units given back: completions popped by the transmit queues, reads that
    // end in the AXI manager without a completion, requests that the dispatch
    // drops after a link down
    input logic                       cpl_done_i,
    input logic [fdl_pkg::FUNC_W-1:0] cpl_done_func_i,
    input logic [                1:0] cpl_done_units_i,
    input logic                       rd_back_i,
    input logic [fdl_pkg::FUNC_W-1:0] rd_back_func_i,
    input logic [                1:0] rd_back_units_i,
    input logic                       drop_back_i,
    input logic [fdl_pkg::FUNC_W-1:0] drop_back_func_i,
    input logic [                1:0] drop_back_units_i,

    // Held lists: a list picked in this cycle, and the reservation of the
    // request picked in the cycle before, with its function also as one bit
    // per function
    input logic                       pick_i,
    input logic                       reserve_i,
    input logic [fdl_pkg::FUNC_W-1:0] reserve_func_i,
    input logic [  NUM_FUNCTIONS-1:0] reserve_funcs_i,
    input logic [                1:0] reserve_units_i,

    input  logic                       take_listed_i,

    // Posted TLPs stalled and listed in the transmit queues, registered here
    input  fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,
    output fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_o,
    input  fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_listed_i,
    output fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_listed_o,

    // For the engine: which numbers of units, one to nine, fit in each
    // function's share, in the total and in the total of function-reset
    // writes, which numbers, one to twelve, fit in the total that stalled
    // functions may take and in the total of functions with posted TLPs
    // listed, the functions and VCs with requests held, and the engine's
    // request of the cycle before, not yet counted in them
    output logic               [NUM_FUNCTIONS-1:0][8:0] fits_o,
    output logic               [              8:0]      total_fits_o,
    output logic               [              8:0]      flr_fits_o,
    output logic               [             11:0]      stall_fits_o,
    output logic               [             11:0]      listed_fits_o,
    output fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0]   held_any_o,
    output fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0]   held_one_o,
    output logic                                        pending_take_o,
    output logic                                        pending_hold_o,
    output logic                                        pending_arrived_o,
    output logic               [fdl_pkg::FUNC_W-1:0]    pending_func_o,
    output logic                                        pending_vc_o,
    output logic               [              1:0]      pending_units_o,

    // For the held lists, after this cycle's updates: room in each
    // function's share for one to six more units, and room in the total for
    // one, two and three more units besides any take in the next cycle, for
    // the units and for the largest head of the lists of its kind that want
    // room, for each number of units of the engine's new request (none to
    // three) and without and with a pick in this cycle. The kinds are lists
    // without and with posted TLPs listed on their function and VC, checked
    // against TOTAL_SHARE and the smaller total. Also whether the largest
    // head of each kind does not fit in its total.
    input  logic [                 1:0][1:0] largest_i,
    output logic [NUM_FUNCTIONS-1:0][5:0] share_fit_o,
    output logic [3:0][1:0][1:0][2:0]     total_room_o,
    output logic [                 1:0] total_wait_o
);

  import fdl_pkg::*;

  localparam int unsigned MaxUnits = 3;
  // Function-reset writes can bring one function's count up to the total
  localparam int unsigned CountW = $clog2(FLR_TOTAL + 1);
  localparam int unsigned TotalW = $clog2(FLR_TOTAL + 1);
  localparam int unsigned HeldW = $clog2(fdl_pkg::RX_HDR_CREDITS + 1);
  localparam int unsigned NumGives = 3;
  // A request, the take before it and a reservation or a pick beside it need
  // at most nine units
  localparam int unsigned FitSteps = 3 * MaxUnits;
  // A pick needs its own three units on top of this cycle's take and pick and
  // the next cycle's take
  localparam int unsigned ReleaseSteps = 4 * MaxUnits;
  localparam int unsigned ListedTotal = TOTAL_SHARE - CPL_RESERVE;
  // A cycle gives back up to nine units, and its take, release and
  // reservation move a count by -3 to +6, kept biased by MaxUnits
  localparam int unsigned GiveMax = NumGives * MaxUnits;
  localparam int unsigned GiveW = $clog2(GiveMax + 1);
  localparam int unsigned StepW = $clog2(3 * MaxUnits + 1);
  localparam int unsigned FuncSpan = FitSteps + 3 * MaxUnits;
  localparam int unsigned TotalSpan = ReleaseSteps + 3 * MaxUnits;

  if (CPL_RESERVE >= TOTAL_SHARE) begin : gen_reserve_check
    $error("fdl_rx_shares: the completion reserve must leave part of the total");
  end

  logic take_q;
  logic take_back_q;
  logic [1:0] take_units_q;
  logic take_flr_q;
  logic release_q;
  logic [1:0] release_units_q;
  logic hold_q;
  logic arrived_q;
  logic [FUNC_W-1:0] engine_func_q;
  logic [NUM_FUNCTIONS-1:0] engine_funcs_q;
  logic engine_vc_q;
  logic [GiveW-1:0] give_q[NUM_FUNCTIONS];
  logic [GiveW-1:0] give_d[NUM_FUNCTIONS];
  logic [GiveW-1:0] give_drop_q[NUM_FUNCTIONS];
  logic [GiveW-1:0] give_drop_d[NUM_FUNCTIONS];
  logic [GiveW-1:0] give_total_q, give_total_d;
  logic [GiveMax:0] total_onehot_q, total_onehot_d;
  logic [GiveMax:0] total_drop_onehot_q, total_drop_onehot_d;
  logic drop_q;
  logic [NUM_FUNCTIONS-1:0] drop_funcs_q;
  logic [1:0] drop_units_q;

  logic [CountW-1:0] count_q[NUM_FUNCTIONS];
  logic [CountW-1:0] count_d[NUM_FUNCTIONS];
  logic [TotalW-1:0] total_q, total_d;
  logic [HeldW-1:0] held_q[NUM_VCS][NUM_FUNCTIONS];
  logic [HeldW-1:0] held_d[NUM_VCS][NUM_FUNCTIONS];

  logic [NUM_FUNCTIONS-1:0][FitSteps-1:0] fits_q, fits_d;
  logic [FitSteps-1:0] total_fits_q, total_fits_d;
  logic [FitSteps-1:0] flr_fits_q, flr_fits_d;
  logic [ReleaseSteps-1:0] stall_fits_q, stall_fits_d;
  logic [ReleaseSteps-1:0] listed_fits_q, listed_fits_d;
  func_vec_t [NUM_VCS-1:0] held_any_q, held_any_d;
  func_vec_t [NUM_VCS-1:0] held_one_q, held_one_d;
  func_vec_t [NUM_VCS-1:0] posted_stall_q;
  func_vec_t [NUM_VCS-1:0] posted_listed_q;

  // Engine requests are registered on entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q         <= 1'b0;
      release_q      <= 1'b0;
      hold_q         <= 1'b0;
      arrived_q      <= 1'b0;
      give_q         <= '{default: '0};
      give_drop_q    <= '{default: '0};
      give_total_q   <= '0;
      total_onehot_q <= (GiveMax + 1)'(1);
      total_drop_onehot_q <= (GiveMax + 1)'(1);
      drop_q         <= 1'b0;
      drop_funcs_q   <= '0;
      drop_units_q   <= '0;
      posted_stall_q <= '0;
      posted_listed_q <= '0;
    end else begin
      take_q         <= take_i;
      release_q      <= release_i;
      hold_q         <= hold_i;
      arrived_q      <= arrived_i;
      give_q         <= give_d;
      give_drop_q    <= give_drop_d;
      give_total_q   <= give_total_d;
      total_onehot_q <= total_onehot_d;
      total_drop_onehot_q <= total_drop_onehot_d;
      drop_q         <= drop_back_i;
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        drop_funcs_q[f] <= drop_back_i && drop_back_func_i == FUNC_W'(f);
      end
      drop_units_q   <= drop_back_units_i;
      posted_stall_q <= posted_stall_i;
      posted_listed_q <= posted_listed_i;
    end
  end

  always_ff @(posedge clk_i) begin
    take_back_q     <= take_back_i;
    take_units_q    <= take_units_i;
    take_flr_q      <= take_flr_i;
    release_units_q <= release_units_i;
    engine_func_q   <= engine_func_i;
    engine_vc_q     <= engine_vc_i;
  end

  // The engine's function is decoded before its register, for the steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_funcs_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        engine_funcs_q[f] <= engine_func_i == FUNC_W'(f);
      end
    end
  end

  // Gives are summed per function before their registers, so a count moves
  // by one registered number for them. The drop comes late from the
  // dispatch, so the sums are kept without it and with it as if it were
  // valid, and its own registers select. The total's sums are also kept one
  // hot, for the room in the total.
  logic [GiveW-1:0] total_drop;

  always_comb begin
    give_total_d = GiveW'(cpl_done_i ? cpl_done_units_i : 2'd0)
        + GiveW'(rd_back_i ? rd_back_units_i : 2'd0);
    total_drop = give_total_d + GiveW'(drop_back_units_i);
    total_onehot_d = (GiveMax + 1)'(1) << give_total_d;
    total_drop_onehot_d = (GiveMax + 1)'(1) << total_drop;
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      give_d[f] = GiveW'((cpl_done_i && cpl_done_func_i == FUNC_W'(f)) ? cpl_done_units_i : 2'd0)
          + GiveW'((rd_back_i && rd_back_func_i == FUNC_W'(f)) ? rd_back_units_i : 2'd0);
      give_drop_d[f] = give_d[f]
          + GiveW'((drop_back_func_i == FUNC_W'(f)) ? drop_back_units_i : 2'd0);
    end
  end

  // Counts after this cycle's take, release, gives and reservation
  always_comb begin
    logic [TotalW+2:0] total_adds;
    logic [TotalW+2:0] total_subs;
    total_adds = (TotalW + 3)'(take_q ? take_units_q : 2'd0)
        + (TotalW + 3)'(reserve_i ? reserve_units_i : 2'd0);
    total_subs = (TotalW + 3)'(release_q ? release_units_q : 2'd0) + (TotalW + 3)'(give_total_q)
        + (TotalW + 3)'(drop_q ? drop_units_q : 2'd0);
    total_d = TotalW'((TotalW + 3)'(total_q) + total_adds - total_subs);
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      logic [CountW+2:0] adds;
      logic [CountW+2:0] subs;
      logic engine_here;
      engine_here = engine_func_q == FUNC_W'(f);
      adds = (CountW + 3)'((take_q && engine_here) ? take_units_q : 2'd0)
          + (CountW + 3)'((reserve_i && reserve_func_i == FUNC_W'(f)) ? reserve_units_i : 2'd0);
      subs = (CountW + 3)'((release_q && engine_here) ? release_units_q : 2'd0)
          + (CountW + 3)'(drop_funcs_q[f] ? give_drop_q[f] : give_q[f]);
      count_d[f] = CountW'((CountW + 3)'(count_q[f]) + adds - subs);
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        logic list_here;
        list_here = engine_here && engine_vc_q == 1'(v);
        held_d[v][f] = held_q[v][f] + HeldW'(hold_q && list_here)
            - HeldW'(arrived_q && list_here);
        held_any_d[v][f] = held_d[v][f] != '0;
        held_one_d[v][f] = held_d[v][f] == HeldW'(1);
      end
    end
  end

  // Which numbers of units still fit after this cycle's updates. The adders
  // of the counts are too slow for the held lists' ready bits, so we compare
  // the registered counts less the registered gives with every number of
  // units that a cycle's step can add, and select by the step last. Bit b of
  // count_room holds whether the count less its gives, plus b - MaxUnits, is
  // within the share, and likewise for the total.
  logic [StepW-1:0] engine_step;
  logic [StepW-1:0] both_step;
  logic [StepW-1:0] reserve_step;
  logic [StepW-1:0] count_step[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0][FuncSpan:1] count_room;
  logic [TotalSpan:1] total_room;
  logic [TotalSpan:1] listed_room;
  logic [ReleaseSteps:1] total_plain;
  logic [ReleaseSteps:1] listed_plain;

  assign engine_step = StepW'(MaxUnits) + StepW'(take_q ? take_units_q : 2'd0)
      - StepW'(release_q ? release_units_q : 2'd0);
  assign reserve_step = StepW'(MaxUnits) + StepW'(reserve_i ? reserve_units_i : 2'd0);
  assign both_step = engine_step + StepW'(reserve_i ? reserve_units_i : 2'd0);

  // The total's compares with every bound that its gives and steps can
  // reach are registered, and the one-hot gives select among them. Bit n of
  // total_below_q holds whether the total is at most
  // TOTAL_SHARE + MaxUnits - TotalSpan + n.
  localparam int unsigned BelowSpan = TotalSpan + GiveMax;

  logic [BelowSpan-1:0] total_below_q, total_below_d;
  logic [BelowSpan-1:0] listed_below_q, listed_below_d;

  always_comb begin
    for (int unsigned n = 0; n < BelowSpan; n++) begin
      total_below_d[n]  = 32'(total_d) <= TOTAL_SHARE + MaxUnits - TotalSpan + n;
      listed_below_d[n] = 32'(total_d) <= ListedTotal + MaxUnits - TotalSpan + n;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_below_q  <= '1;
      listed_below_q <= '1;
    end else begin
      total_below_q  <= total_below_d;
      listed_below_q <= listed_below_d;
    end
  end

  always_comb begin
    logic [GiveMax:0] total_gives;
    total_gives = drop_q ? total_drop_onehot_q : total_onehot_q;
    for (int unsigned b = 1; b <= TotalSpan; b++) begin
      total_room[b]  = 1'b0;
      listed_room[b] = 1'b0;
      for (int unsigned g = 0; g <= GiveMax; g++) begin
        total_room[b] |= total_gives[g] && total_below_q[g+TotalSpan-b];
        listed_room[b] |= total_gives[g] && listed_below_q[g+TotalSpan-b];
      end
    end
    // A count is compared with and without the drop, which selects after
    // the compares
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      logic [CountW-1:0] given;
      logic [CountW-1:0] given_drop;
      given = count_q[f] + CountW'(GiveMax) - CountW'(give_q[f]);
      given_drop = count_q[f] + CountW'(GiveMax) - CountW'(give_drop_q[f]);
      for (int unsigned b = 1; b <= FuncSpan; b++) begin
        count_room[f][b] = drop_funcs_q[f] ? 32'(given_drop) <= FUNC_SHARE + GiveMax + MaxUnits - b
            : 32'(given) <= FUNC_SHARE + GiveMax + MaxUnits - b;
      end
      unique case ({engine_funcs_q[f], reserve_funcs_i[f]})
        2'b11: count_step[f] = both_step;
        2'b10: count_step[f] = engine_step;
        2'b01: count_step[f] = reserve_step;
        default: count_step[f] = StepW'(MaxUnits);
      endcase
    end

    for (int unsigned j = 1; j <= ReleaseSteps; j++) begin
      total_plain[j] = total_room[j+32'(both_step)];
      listed_plain[j] = listed_room[j+32'(both_step)];
      stall_fits_d[j-1] = 32'(total_d) + j <= STALL_TOTAL;
      listed_fits_d[j-1] = listed_plain[j];
    end
    for (int unsigned k = 0; k < FitSteps; k++) begin
      total_fits_d[k] = total_plain[k+1];
      flr_fits_d[k]   = 32'(total_d) + k + 1 <= FLR_TOTAL;
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        fits_d[f][k] = count_room[f][k+1+32'(count_step[f])];
      end
    end
  end

  // A held request comes back while its own units fit. The counts hold this
  // cycle's take and the reservation of this cycle's pick only from the next
  // cycle, so both are added here. The engine's take is too late for this
  // path, so the units of the new request at its head are added whether it
  // is taken or not. A function's lists are never picked in the cycle after a
  // pick of either, and the engine allows for a pick of its own function in
  // the cycle of its take, so the share needs nothing more. The total allows
  // for a take of three units in the cycle of the pick, and for three units
  // of this cycle's pick, because the engine's check of the total does not
  // look at the pick and the pick's own units are not known here. A list
  // with posted TLPs listed on its function and VC is checked against the
  // smaller total with the same allowances. The room is formed for every
  // number of units of the engine's new request and for both values of the
  // pick, and the lists select among them, since both arrive late in the
  // cycle.
  logic [1:0] take_new_units;
  logic [MaxUnits:0][1:0][1:0][2:0] total_ok;
  logic [MaxUnits:0][1:0][1:0] largest_ok;
  logic [MaxUnits:0][1:0] wait_for;

  assign take_new_units = claim_i ? take_units_i : 2'd0;

  always_comb begin
    for (int unsigned t = 0; t <= MaxUnits; t++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned k = 0; k < MaxUnits; k++) begin
          total_ok[t][p][0][k] = total_plain[(p+1)*MaxUnits+t+k+1];
          total_ok[t][p][1][k] = listed_plain[(p+1)*MaxUnits+t+k+1];
        end
        for (int unsigned c = 0; c < 2; c++) begin
          unique case (largest_i[c])
            2'd1: largest_ok[t][p][c] = total_ok[t][p][c][0];
            2'd2: largest_ok[t][p][c] = total_ok[t][p][c][1];
            2'd3: largest_ok[t][p][c] = total_ok[t][p][c][2];
            default: largest_ok[t][p][c] = 1'b1;
          endcase
          for (int unsigned k = 0; k < MaxUnits; k++) begin
            total_room_o[t][p][c][k] = total_ok[t][p][c][k] && largest_ok[t][p][c];
          end
        end
      end
      wait_for[t] = pick_i ? ~largest_ok[t][1] : ~largest_ok[t][0];
    end
    total_wait_o = wait_for[take_new_units];
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      share_fit_o[f] = fits_d[f][2*MaxUnits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '{default: '0};
      held_q       <= '{default: '{default: '0}};
      total_q      <= '0;
      fits_q       <= '1;
      total_fits_q <= '1;
      flr_fits_q   <= '1;
      stall_fits_q <= '1;
      listed_fits_q <= '1;
      held_any_q   <= '0;
      held_one_q   <= '0;
    end else begin
      count_q      <= count_d;
      held_q       <= held_d;
      total_q      <= total_d;
      fits_q       <= fits_d;
      total_fits_q <= total_fits_d;
      flr_fits_q   <= flr_fits_d;
      stall_fits_q <= stall_fits_d;
      listed_fits_q <= listed_fits_d;
      held_any_q   <= held_any_d;
      held_one_q   <= held_one_d;
    end
  end

  assign fits_o = fits_q;
  assign total_fits_o = total_fits_q;
  assign flr_fits_o = flr_fits_q;
  assign stall_fits_o = stall_fits_q;
  assign listed_fits_o = listed_fits_q;
  assign held_any_o = held_any_q;
  assign held_one_o = held_one_q;
  assign posted_stall_o = posted_stall_q;
  assign posted_listed_o = posted_listed_q;
  assign pending_take_o = take_q;
  assign pending_hold_o = hold_q;
  assign pending_arrived_o = arrived_q;
  assign pending_func_o = engine_func_q;
  assign pending_vc_o = engine_vc_q;
  // A take of a request that came back adds no more than its reservation
  assign pending_units_o = (take_q && !take_back_q) ? take_units_q : 2'd0;

  // ---------------------------------------------------------------------------
  // Checks

  // Within the shares, every unit given back was taken, and the total is the
  // sum of the functions' counts. Only function-reset writes pass 96 or 128.
  // The counts cannot tell which units given back were theirs, so each
  // function keeps a bound on its units of such writes: the writes taken, but
  // never more than its count. The bounds of 96 and 128 are checked on the
  // counts less these bounds, every cycle, reservations included.
  logic [TotalW+6:0] count_sum;

  always_comb begin
    count_sum = '0;
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      count_sum += (TotalW + 7)'(count_q[f]);
    end
  end

`ifndef SYNTHESIS
  int unsigned flr_bound_q[NUM_FUNCTIONS];
  int unsigned flr_bound_sum;
  int unsigned reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flr_bound_q <= '{default: 0};
      reserved_q  <= 0;
    end else begin
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        int unsigned bound;
        bound = flr_bound_q[f]
            + int'(take_q && take_flr_q && engine_func_q == FUNC_W'(f));
        flr_bound_q[f] <= (bound > int'(count_d[f])) ? int'(count_d[f]) : bound;
      end
      reserved_q <= reserved_q + (reserve_i ? 32'(reserve_units_i) : 0)
          - (release_q ? 32'(release_units_q) : 0);
    end
  end

  always_comb begin
    flr_bound_sum = 0;
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      flr_bound_sum += flr_bound_q[f];
    end
  end

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_bound
    `FDL_ASSERT(OthersWithinShare, int'(count_q[f]) - int'(flr_bound_q[f]) <= int'(FUNC_SHARE))
  end

  `FDL_ASSERT(OthersWithinTotal, int'(total_q) - int'(flr_bound_sum) <= int'(TOTAL_SHARE))
  `FDL_ASSERT(ReservedWithinTotal, reserved_q <= 32'(total_q))
  `FDL_ASSERT(ReleaseWasReserved, release_q |-> reserved_q >= 32'(release_units_q))

  // The room selected by the reservation's units is that of the counts with it
  logic [NUM_FUNCTIONS-1:0][FitSteps-1:0] fits_with;
  logic [ReleaseSteps:1] total_with;
  logic [ReleaseSteps:1] listed_with;

  always_comb begin
    for (int unsigned j = 1; j <= ReleaseSteps; j++) begin
      total_with[j]  = 32'(total_d) + j <= TOTAL_SHARE;
      listed_with[j] = 32'(total_d) + j <= ListedTotal;
    end
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      for (int unsigned k = 0; k < FitSteps; k++) begin
        fits_with[f][k] = 32'(count_d[f]) + k + 1 <= FUNC_SHARE;
      end
    end
  end

  `FDL_ASSERT(EngineFuncsDecoded,
              take_q || release_q |-> engine_funcs_q == NUM_FUNCTIONS'(1) << engine_func_q)
  `FDL_ASSERT(DropFuncsDecoded, $onehot0(drop_funcs_q) && (drop_funcs_q != '0) == drop_q)
  `FDL_ASSERT(ReserveFuncsDecoded,
              reserve_i |-> reserve_funcs_i == NUM_FUNCTIONS'(1) << reserve_func_i)
  `FDL_ASSERT(RoomWithReservation,
              fits_d == fits_with && total_plain == total_with && listed_plain == listed_with)
`endif

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_check
    logic [CountW+2:0] gives_here;
    logic [CountW+2:0] takes_here;

    always_comb begin
      gives_here = (release_q && engine_func_q == FUNC_W'(f)) ? (CountW + 3)'(release_units_q) : '0;
      gives_here += (CountW + 3)'(drop_funcs_q[f] ? give_drop_q[f] : give_q[f]);
      takes_here = (CountW + 3)'(count_q[f])
          + (CountW + 3)'((take_q && engine_func_q == FUNC_W'(f)) ? take_units_q : 2'd0);
    end

    `FDL_ASSERT(CountWithinTotal, 32'(count_q[f]) <= FLR_TOTAL)
    `FDL_ASSERT(GivenBackWasTaken, gives_here <= takes_here)
    for (genvar v = 0; v < NUM_VCS; v++) begin : gen_vc
      `FDL_ASSERT(HeldNotNegative,
                  arrived_q && engine_func_q == FUNC_W'(f) && engine_vc_q == 1'(v)
                  |-> held_q[v][f] != '0)
    end
  end

  // A new request of a stalled function and VC is taken only while the total
  // stays within STALL_TOTAL with it
  logic take_stalled_q;

  always_ff @(posedge clk_i) begin
    take_stalled_q <= take_stalled_i;
  end

  `FDL_ASSERT(StalledTakeWithinHalf,
              take_q && !take_back_q && take_stalled_q
              |-> 32'(total_q) + 32'(take_units_q) <= STALL_TOTAL)
  // A new request whose decision saw posted TLPs listed on its function and
  // VC never takes the total past the smaller total, with a reservation of
  // this cycle counted too, since the two are not ordered
  logic take_listed_q;
  logic take_new;
  logic [TotalW+2:0] total_new;

  always_ff @(posedge clk_i) begin
    take_listed_q <= take_listed_i;
  end

  assign take_new = take_q && !take_back_q;
  assign total_new = (TotalW + 3)'(total_q) + (TotalW + 3)'(take_new ? take_units_q : 2'd0)
      + (TotalW + 3)'(reserve_i ? reserve_units_i : 2'd0);

  `FDL_ASSERT(ListedWithinTotal,
              take_new && !take_flr_q && take_listed_q |-> 32'(total_new) <= ListedTotal)
  `FDL_ASSERT(WithinTotal, 32'(total_q) <= FLR_TOTAL)
  `FDL_ASSERT(TotalIsSum, 32'(count_sum) == 32'(total_q))
  `FDL_ASSERT(FlrOneUnit, take_i && take_flr_i |-> take_units_i == 2'd1)
  `FDL_ASSERT(FlrNotBack, take_i && take_flr_i |-> !take_back_i)
  `FDL_ASSERT(TakeOfUnits, take_i |-> take_units_i != 2'd0)
  `FDL_ASSERT(TakeNotHold, !(take_i && hold_i))
  `FDL_ASSERT(NewTakeClaimed, take_i && !take_back_i |-> claim_i)
  `FDL_ASSERT(BackTakeReleases, take_i && take_back_i |-> release_i)
  `FDL_ASSERT(ReleaseOnArrival, release_i |-> arrived_i)
  `FDL_ASSERT(ReserveOfUnits, reserve_i |-> reserve_units_i != 2'd0)
  `FDL_ASSERT(ReleaseOfUnits, release_i |-> release_units_i != 2'd0)
  `FDL_ASSERT_KNOWN(FitsKnown, {fits_q[0], total_fits_q, flr_fits_q})
  `FDL_COVER(FunctionAtShare, !fits_q[0][MaxUnits-1] && total_fits_q[2*MaxUnits-1])
  `FDL_COVER(TotalAtShare, !total_fits_q[MaxUnits-1])
  `FDL_COVER(FlrPastTotal, 32'(total_q) > TOTAL_SHARE)
  `FDL_COVER(FlrTotalFull, !flr_fits_q[0])
  `FDL_COVER(ListedAtTotal, take_new && take_listed_q && 32'(total_new) == ListedTotal)
  `FDL_COVER(UnlistedPastListedTotal,
             take_new && !take_listed_q && 32'(total_q) + 32'(take_units_q) > ListedTotal)
  `FDL_COVER(StalledAtHalf, take_q && take_stalled_q && !stall_fits_q[MaxUnits-1])
  `FDL_COVER(PickBesideTake, pick_i && take_i)
  `FDL_COVER(ReleaseWithoutTake, release_i && !take_i)

endmodule
