// Completion shares of the receive buffer. We count per function the units of
// the completions that its dispatched non-posted requests will make, and give
// them back as the transmit queues pop the completions or a request ends
// without one. A held request on its way back reserves three units from the
// cycle after its list is picked, and its take at the engine swaps them for
// its own. We also count per function the requests held and not yet back at
// the engine, because the function's new requests are held behind them.

`include "fdl_assert.svh"

module fdl_rx_shares #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned FUNC_SHARE    = 96,
    parameter int unsigned BUSY_TOTAL    = 104,
    parameter int unsigned FUNC_RESERVE  = 3,
    parameter int unsigned TOTAL_SHARE   = 128,
    parameter int unsigned FLR_TOTAL     = 136
) (
    input logic clk_i,
    input logic rst_ni,

    // Non-posted engine, one request a cycle: units taken (of a request that
    // came back, in place of its reservation), a request held, and a held
    // request back at the engine
    input logic                       take_i,
    input logic                       take_back_i,
    input logic [                1:0] take_units_i,
    input logic                       take_flr_i,
    input logic                       hold_i,
    input logic                       arrived_i,
    input logic [fdl_pkg::FUNC_W-1:0] engine_func_i,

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

    // Held lists: a list picked in this cycle, a reservation for the request
    // picked in the cycle before, and one given up because a link down met it
    input logic                       pick_i,
    input logic                       reserve_i,
    input logic [fdl_pkg::FUNC_W-1:0] reserve_func_i,
    input logic                       cancel_i,
    input logic [fdl_pkg::FUNC_W-1:0] cancel_func_i,

    input  fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,
    output fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_o,

    // For the engine: which numbers of units, one to six, fit in each
    // function's share and one to three in its reserve part, which numbers,
    // one to nine, fit in the busy total, the total and the total of
    // function-reset writes, the functions with requests held, and the
    // engine's request of the cycle before, not yet counted in them
    output logic [  NUM_FUNCTIONS-1:0][5:0] fits_o,
    output logic [  NUM_FUNCTIONS-1:0][2:0] small_fits_o,
    output logic [                8:0]      busy_fits_o,
    output logic [                8:0]      total_fits_o,
    output logic [                8:0]      flr_fits_o,
    output logic [  NUM_FUNCTIONS-1:0]      held_any_o,
    output logic [  NUM_FUNCTIONS-1:0]      held_one_o,
    output logic                            pending_take_o,
    output logic                            pending_hold_o,
    output logic                            pending_arrived_o,
    output logic [fdl_pkg::FUNC_W-1:0]      pending_func_o,
    output logic [                1:0]      pending_units_o,

    // For the held lists, after this cycle's updates: functions with room for
    // three more units in the share or in the reserve part, and whether three
    // more units fit in the busy total and in the total besides this cycle's
    // take, which the counts hold only a cycle later
    output logic [NUM_FUNCTIONS-1:0] release_busy_o,
    output logic [NUM_FUNCTIONS-1:0] release_idle_o,
    output logic                     release_busy_total_o,
    output logic                     release_total_o
);

  import fdl_pkg::*;

  localparam int unsigned MaxUnits = 3;
  // Function-reset writes can bring one function's count up to the total
  localparam int unsigned CountW = $clog2(FLR_TOTAL + 1);
  localparam int unsigned TotalW = $clog2(FLR_TOTAL + 1);
  localparam int unsigned HeldW = $clog2(fdl_pkg::RX_HDR_CREDITS + 1);
  localparam int unsigned NumGives = 4;
  // A request, the take before it and a pick beside it need at most nine
  // units of the total, and twelve with a pick of the cycle before
  localparam int unsigned OwnSteps = 2 * MaxUnits;
  localparam int unsigned SmallSteps = FUNC_RESERVE;
  localparam int unsigned TotalSteps = 3 * MaxUnits;
  localparam int unsigned PlainSteps = TotalSteps + MaxUnits;

  logic take_q;
  logic take_back_q;
  logic [1:0] take_units_q;
  logic take_flr_q;
  logic hold_q;
  logic arrived_q;
  logic [FUNC_W-1:0] engine_func_q;
  logic [NumGives-1:0] give_q;
  logic [FUNC_W-1:0] give_func_q[NumGives];
  logic [1:0] give_units_q[NumGives];

  logic [CountW-1:0] count_q[NUM_FUNCTIONS];
  logic [CountW-1:0] count_d[NUM_FUNCTIONS];
  logic [TotalW-1:0] total_q, total_d;
  logic [HeldW-1:0] held_q[NUM_FUNCTIONS];
  logic [HeldW-1:0] held_d[NUM_FUNCTIONS];

  logic [NUM_FUNCTIONS-1:0][OwnSteps-1:0] fits_q, fits_d;
  logic [NUM_FUNCTIONS-1:0][SmallSteps-1:0] small_q, small_d;
  logic [TotalSteps-1:0] busy_q, busy_d;
  logic [TotalSteps-1:0] total_fits_q, total_fits_d;
  logic [TotalSteps-1:0] flr_fits_q, flr_fits_d;
  logic [NUM_FUNCTIONS-1:0] held_any_q, held_any_d;
  logic [NUM_FUNCTIONS-1:0] held_one_q, held_one_d;
  fdl_pkg::func_vec_t [NUM_VCS-1:0] posted_stall_q;

  // Engine requests and gives are registered on entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q         <= 1'b0;
      hold_q         <= 1'b0;
      arrived_q      <= 1'b0;
      give_q         <= '0;
      posted_stall_q <= '0;
    end else begin
      take_q         <= take_i;
      hold_q         <= hold_i;
      arrived_q      <= arrived_i;
      give_q         <= {cancel_i, drop_back_i, rd_back_i, cpl_done_i};
      posted_stall_q <= posted_stall_i;
    end
  end

  always_ff @(posedge clk_i) begin
    take_back_q     <= take_back_i;
    take_units_q    <= take_units_i;
    take_flr_q      <= take_flr_i;
    engine_func_q   <= engine_func_i;
    give_func_q[0]  <= cpl_done_func_i;
    give_func_q[1]  <= rd_back_func_i;
    give_func_q[2]  <= drop_back_func_i;
    give_func_q[3]  <= cancel_func_i;
    give_units_q[0] <= cpl_done_units_i;
    give_units_q[1] <= rd_back_units_i;
    give_units_q[2] <= drop_back_units_i;
    give_units_q[3] <= 2'(MaxUnits);
  end

  // Counts after this cycle's take, gives and reservation. A take of a request
  // that came back gives its reservation back.
  always_comb begin
    logic [TotalW+2:0] total_adds;
    logic [TotalW+2:0] total_subs;
    total_adds = (TotalW + 3)'(take_q ? take_units_q : 2'd0)
        + (TotalW + 3)'(reserve_i ? MaxUnits : 0);
    total_subs = (TotalW + 3)'((take_q && take_back_q) ? MaxUnits : 0);
    for (int unsigned g = 0; g < NumGives; g++) begin
      if (give_q[g]) begin
        total_subs += (TotalW + 3)'(give_units_q[g]);
      end
    end
    total_d = TotalW'((TotalW + 3)'(total_q) + total_adds - total_subs);
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      logic [CountW+2:0] adds;
      logic [CountW+2:0] subs;
      logic engine_here;
      engine_here = engine_func_q == FUNC_W'(f);
      adds = (CountW + 3)'((take_q && engine_here) ? take_units_q : 2'd0)
          + (CountW + 3)'((reserve_i && reserve_func_i == FUNC_W'(f)) ? MaxUnits : 0);
      subs = (CountW + 3)'((take_q && take_back_q && engine_here) ? MaxUnits : 0);
      for (int unsigned g = 0; g < NumGives; g++) begin
        if (give_q[g] && give_func_q[g] == FUNC_W'(f)) begin
          subs += (CountW + 3)'(give_units_q[g]);
        end
      end
      count_d[f] = CountW'((CountW + 3)'(count_q[f]) + adds - subs);
      held_d[f] = held_q[f] + HeldW'(hold_q && engine_here) - HeldW'(arrived_q && engine_here);
      held_any_d[f] = held_d[f] != '0;
      held_one_d[f] = held_d[f] == HeldW'(1);
    end
  end

  // Which numbers of units still fit after this cycle's updates. The counts
  // do not hold this cycle's pick yet, so the total's bits are worked out
  // with and without its three units, and the pick selects at the end.
  logic [PlainSteps:1] busy_plain;
  logic [PlainSteps:1] total_plain;
  logic [PlainSteps:1] flr_plain;
  logic [TotalSteps:1] busy_next;
  logic [TotalSteps:1] total_next;
  logic [TotalSteps:1] flr_next;

  always_comb begin
    for (int unsigned j = 1; j <= PlainSteps; j++) begin
      busy_plain[j]  = 32'(total_d) + j <= BUSY_TOTAL;
      total_plain[j] = 32'(total_d) + j <= TOTAL_SHARE;
      flr_plain[j]   = 32'(total_d) + j <= FLR_TOTAL;
    end
    for (int unsigned j = 1; j <= TotalSteps; j++) begin
      busy_next[j]  = pick_i ? busy_plain[j+MaxUnits] : busy_plain[j];
      total_next[j] = pick_i ? total_plain[j+MaxUnits] : total_plain[j];
      flr_next[j]   = pick_i ? flr_plain[j+MaxUnits] : flr_plain[j];
    end
    for (int unsigned k = 0; k < TotalSteps; k++) begin
      busy_d[k]       = busy_next[k+1];
      total_fits_d[k] = total_next[k+1];
      flr_fits_d[k]   = flr_next[k+1];
    end
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      for (int unsigned k = 0; k < OwnSteps; k++) begin
        fits_d[f][k] = 32'(count_d[f]) + k + 1 <= FUNC_SHARE;
      end
      for (int unsigned k = 0; k < SmallSteps; k++) begin
        small_d[f][k] = 32'(count_d[f]) + k + 1 <= FUNC_RESERVE;
      end
    end
  end

  // A held request comes back while three units fit by either rule. A list is
  // never picked in the cycle after its own pick, so its function's count
  // needs no allowance for a pick. The engine's take of this cycle selects
  // the total's bits last, so the pick in the next cycle reads one register
  // for each rule.
  logic [1:0] take_new_units;

  assign take_new_units = (take_i && !take_back_i) ? take_units_i : 2'd0;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      release_busy_o[f] = fits_d[f][MaxUnits-1];
      release_idle_o[f] = small_d[f][MaxUnits-1];
    end
    release_busy_total_o = busy_next[MaxUnits+32'(take_new_units)];
    release_total_o = total_next[MaxUnits+32'(take_new_units)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '{default: '0};
      held_q       <= '{default: '0};
      total_q      <= '0;
      fits_q       <= '1;
      small_q      <= '1;
      busy_q       <= '1;
      total_fits_q <= '1;
      flr_fits_q   <= '1;
      held_any_q   <= '0;
      held_one_q   <= '0;
    end else begin
      count_q      <= count_d;
      held_q       <= held_d;
      total_q      <= total_d;
      fits_q       <= fits_d;
      small_q      <= small_d;
      busy_q       <= busy_d;
      total_fits_q <= total_fits_d;
      flr_fits_q   <= flr_fits_d;
      held_any_q   <= held_any_d;
      held_one_q   <= held_one_d;
    end
  end

  assign fits_o = fits_q;
  assign small_fits_o = small_q;
  assign busy_fits_o = busy_q;
  assign total_fits_o = total_fits_q;
  assign flr_fits_o = flr_fits_q;
  assign held_any_o = held_any_q;
  assign held_one_o = held_one_q;
  assign posted_stall_o = posted_stall_q;
  assign pending_take_o = take_q;
  assign pending_hold_o = hold_q;
  assign pending_arrived_o = arrived_q;
  assign pending_func_o = engine_func_q;
  // A take of a request that came back adds nothing to the total
  assign pending_units_o = (take_q && !take_back_q) ? take_units_q : 2'd0;

  // ---------------------------------------------------------------------------
  // Checks

  // Room for a new request's units on top of the take before it and a pick
  // beside it, as the engine looks it up
  logic [2:0] take_own_step;
  logic [3:0] take_total_step;
  logic take_room;

  always_comb begin
    take_total_step = 4'(take_units_i) - 4'd1 + 4'(pending_units_o) + (pick_i ? 4'd3 : 4'd0);
    take_own_step = 3'(take_units_i) - 3'd1
        + ((engine_func_q == engine_func_i) ? 3'(pending_units_o) : 3'd0);
    take_room = take_flr_i ? flr_fits_q[take_total_step]
        : (fits_q[engine_func_i][take_own_step] && busy_q[take_total_step])
        || (take_own_step < 3'(SmallSteps) && small_q[engine_func_i][take_own_step[1:0]]
            && total_fits_q[take_total_step]);
  end

  // Units that a new request brings its function's count and the total to,
  // with the take before it, the reservation of the pick before it and a pick
  // beside it. The gives of the last two cycles are left out.
  logic [CountW+2:0] take_own_after;
  logic [TotalW+2:0] take_total_after;

  assign take_own_after = (CountW + 3)'(count_q[engine_func_i]) + (CountW + 3)'(take_units_i)
      + ((engine_func_q == engine_func_i) ? (CountW + 3)'(pending_units_o) : '0)
      + ((reserve_i && reserve_func_i == engine_func_i) ? (CountW + 3)'(MaxUnits) : '0);
  assign take_total_after = (TotalW + 3)'(total_q) + (TotalW + 3)'(take_units_i)
      + (TotalW + 3)'(pending_units_o) + (reserve_i ? (TotalW + 3)'(MaxUnits) : '0)
      + (pick_i ? (TotalW + 3)'(MaxUnits) : '0);

  logic new_take;
  assign new_take = take_i && !take_back_i && !take_flr_i;

  // Within the shares, every unit given back was taken, and the total is the
  // sum of the functions' counts. Only function-reset writes pass 96 or 128.
  // The counts cannot tell which units given back were theirs, so the bounds
  // on the others are checked where the counts grow by them: at the take of a
  // new request, and at a reservation, against the counts that its pick
  // looked up. A take of a request that came back only swaps its reservation.
  logic [TotalW+6:0] count_sum;

  always_comb begin
    count_sum = '0;
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      count_sum += (TotalW + 7)'(count_q[f]);
    end
  end

`ifndef SYNTHESIS
  // The engine's request of two cycles before, which the pick behind a
  // reservation did not see in the function's count, and the reservations
  // not yet swapped or given up
  logic take_before_q;
  logic take_flr_before_q;
  logic [FUNC_W-1:0] func_before_q;
  logic [HeldW-1:0] reserved_q[NUM_FUNCTIONS];
  int signed reserve_own;
  int signed reserve_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_before_q <= 1'b0;
      reserved_q    <= '{default: '0};
    end else begin
      take_before_q <= take_q;
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        reserved_q[f] <= reserved_q[f]
            + HeldW'(reserve_i && reserve_func_i == FUNC_W'(f))
            - HeldW'(give_q[3] && give_func_q[3] == FUNC_W'(f))
            - HeldW'(take_q && take_back_q && engine_func_q == FUNC_W'(f));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    take_flr_before_q <= take_flr_q;
    func_before_q     <= engine_func_q;
  end

  assign reserve_own = int'(count_q[reserve_func_i])
      - int'(take_before_q && take_flr_before_q && func_before_q == reserve_func_i);
  assign reserve_total = int'(total_q);

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_reserved
    logic [1:0] swapped;
    assign swapped = 2'(give_q[3] && give_func_q[3] == FUNC_W'(f))
        + 2'(take_q && take_back_q && engine_func_q == FUNC_W'(f));
    `FDL_ASSERT(ReservedNotNegative, 32'(reserved_q[f]) >= 32'(swapped))
  end

  `FDL_ASSERT(ReserveWithinShare,
              reserve_i |-> (reserve_own + int'(MaxUnits) <= int'(FUNC_SHARE)
                             && reserve_total + int'(MaxUnits) <= int'(BUSY_TOTAL))
              || (reserve_own + int'(MaxUnits) <= int'(FUNC_RESERVE)
                  && reserve_total + int'(MaxUnits) <= int'(TOTAL_SHARE)))
`endif

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_check
    logic [CountW+2:0] gives_here;
    logic [CountW+2:0] takes_here;

    always_comb begin
      gives_here = (take_q && take_back_q && engine_func_q == FUNC_W'(f)) ? (CountW + 3)'(MaxUnits)
          : '0;
      for (int unsigned g = 0; g < NumGives; g++) begin
        if (give_q[g] && give_func_q[g] == FUNC_W'(f)) begin
          gives_here += (CountW + 3)'(give_units_q[g]);
        end
      end
      takes_here = (CountW + 3)'(count_q[f])
          + (CountW + 3)'((take_q && engine_func_q == FUNC_W'(f)) ? take_units_q : 2'd0);
    end

    `FDL_ASSERT(CountWithinTotal, 32'(count_q[f]) <= FLR_TOTAL)
    `FDL_ASSERT(GivenBackWasTaken, gives_here <= takes_here)
    `FDL_ASSERT(HeldNotNegative,
                arrived_q && engine_func_q == FUNC_W'(f) |-> held_q[f] != '0)
  end

  `FDL_ASSERT(WithinTotal, 32'(total_q) <= FLR_TOTAL)
  `FDL_ASSERT(OthersWithinShare, new_take |-> 32'(take_own_after) <= FUNC_SHARE)
  `FDL_ASSERT(OthersWithinTotal,
              new_take |-> 32'(take_total_after) <= BUSY_TOTAL
              || (32'(take_own_after) <= FUNC_RESERVE && 32'(take_total_after) <= TOTAL_SHARE))
  `FDL_ASSERT(FlrWithinTotal, take_i && take_flr_i |-> 32'(take_total_after) <= FLR_TOTAL)
  `FDL_ASSERT(FlrOneUnit, take_i && take_flr_i |-> take_units_i == 2'd1)
  `FDL_ASSERT(FlrNotBack, take_i && take_flr_i |-> !take_back_i)
  `FDL_ASSERT(TotalIsSum, 32'(count_sum) == 32'(total_q))
  `FDL_ASSERT(TakeOfUnits, take_i |-> take_units_i != 2'd0)
  `FDL_ASSERT(TakeWithRoom, take_i && !take_back_i |-> take_room)
  `FDL_ASSERT(TakeNotHold, !(take_i && hold_i))
  `FDL_ASSERT(HeldWhileBack, take_i && take_back_i |-> arrived_i)
  `FDL_ASSERT_KNOWN(FitsKnown, {fits_q[0], small_q[0], busy_q, total_fits_q, flr_fits_q})
  `FDL_COVER(FunctionAtShare, !fits_q[0][MaxUnits-1] && busy_q[TotalSteps-1])
  `FDL_COVER(BusyTotalFull, !busy_q[0] && total_fits_q[MaxUnits-1])
  `FDL_COVER(TakeFromReserve, new_take && !busy_q[0])
  `FDL_COVER(TotalAtShare, !total_fits_q[MaxUnits-1])
  `FDL_COVER(FlrPastTotal, 32'(total_q) > TOTAL_SHARE)
  `FDL_COVER(FlrTotalFull, !flr_fits_q[0])
  `FDL_COVER(PickBesideTake, pick_i && take_i)

endmodule
