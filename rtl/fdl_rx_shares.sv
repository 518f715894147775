// Completion shares of the receive buffer. We count per function the units of
// the completions that its dispatched non-posted requests will make, up to 96
// a function and 128 in all, and give them back as the transmit queues pop the
// completions or a request ends without one. A configuration write that starts
// a function reset is checked against a total of 136 alone, so its function's
// count may pass 96 and the total 128. The non-posted engine's take is counted
// a cycle late, so the room it sees allows for the take before it.

`include "fdl_assert.svh"

module fdl_rx_shares #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned FUNC_SHARE    = 96,
    parameter int unsigned TOTAL_SHARE   = 128,
    parameter int unsigned FLR_TOTAL     = 136
) (
    input logic clk_i,
    input logic rst_ni,

    // Units taken by the non-posted engine, and whether the take is a
    // function-reset write
    input logic                       take_i,
    input logic [fdl_pkg::FUNC_W-1:0] take_func_i,
    input logic [                1:0] take_units_i,
    input logic                       take_flr_i,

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

    // Held requests on their way back to the engine, and their arrival there
    input logic                       coming_i,
    input logic [fdl_pkg::FUNC_W-1:0] coming_func_i,
    input logic                       arrived_i,
    input logic [fdl_pkg::FUNC_W-1:0] arrived_func_i,

    // Which numbers of units, one to six, fit in each function's share, in
    // the total and in the total of function-reset writes, and the take that
    // is not counted in them yet
    output logic [  NUM_FUNCTIONS-1:0][5:0] fits_o,
    output logic [                5:0]      total_fits_o,
    output logic [                5:0]      flr_fits_o,
    output logic                            pending_o,
    output logic [fdl_pkg::FUNC_W-1:0]      pending_func_o,
    output logic [                1:0]      pending_units_o,

    // Room to let one more held request come back in the next cycle
    output logic [NUM_FUNCTIONS-1:0] release_room_o
);

  import fdl_pkg::*;

  localparam int unsigned MaxUnits = 3;
  // Function-reset writes can bring one function's count up to the total
  localparam int unsigned CountW = $clog2(FLR_TOTAL + 1);
  localparam int unsigned TotalW = $clog2(FLR_TOTAL + 1);
  localparam int unsigned ComingW = $clog2(FUNC_SHARE / MaxUnits + 1);
  // Wide enough for a count plus the units of every request on its way back
  localparam int unsigned SumW = TotalW + 2;
  localparam int unsigned NumGives = 3;
  // A request and the take before it need at most six units
  localparam int unsigned FitSteps = 2 * MaxUnits;

  logic take_q;
  logic [FUNC_W-1:0] take_func_q;
  logic [1:0] take_units_q;
  logic [NumGives-1:0] give_q;
  logic [FUNC_W-1:0] give_func_q[NumGives];
  logic [1:0] give_units_q[NumGives];

  logic [CountW-1:0] count_q[NUM_FUNCTIONS];
  logic [CountW-1:0] count_d[NUM_FUNCTIONS];
  logic [TotalW-1:0] total_q, total_d;
  logic [ComingW-1:0] coming_q[NUM_FUNCTIONS];
  logic [ComingW-1:0] coming_d[NUM_FUNCTIONS];

  logic [NUM_FUNCTIONS-1:0][FitSteps-1:0] fits_q, fits_d;
  logic [FitSteps-1:0] total_fits_q, total_fits_d;
  logic [FitSteps-1:0] flr_fits_q, flr_fits_d;
  logic [NUM_FUNCTIONS-1:0] release_room_d;
  logic arrived_q;
  logic [FUNC_W-1:0] arrived_func_q;

  // Takes and gives are registered on entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q    <= 1'b0;
      give_q    <= '0;
      arrived_q <= 1'b0;
    end else begin
      take_q    <= take_i;
      give_q    <= {drop_back_i, rd_back_i, cpl_done_i};
      arrived_q <= arrived_i;
    end
  end

  always_ff @(posedge clk_i) begin
    take_func_q    <= take_func_i;
    take_units_q   <= take_units_i;
    give_func_q[0] <= cpl_done_func_i;
    give_func_q[1] <= rd_back_func_i;
    give_func_q[2] <= drop_back_func_i;
    give_units_q[0] <= cpl_done_units_i;
    give_units_q[1] <= rd_back_units_i;
    give_units_q[2] <= drop_back_units_i;
    arrived_func_q <= arrived_func_i;
  end

  // Counts after this cycle's take and gives
  always_comb begin
    logic [TotalW+1:0] total_gives;
    total_gives = '0;
    for (int unsigned g = 0; g < NumGives; g++) begin
      if (give_q[g]) begin
        total_gives += (TotalW + 2)'(give_units_q[g]);
      end
    end
    total_d = TotalW'((TotalW + 2)'(total_q) + (TotalW + 2)'(take_q ? take_units_q : 2'd0)
        - total_gives);
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      logic [CountW+1:0] gives;
      gives = '0;
      for (int unsigned g = 0; g < NumGives; g++) begin
        if (give_q[g] && give_func_q[g] == FUNC_W'(f)) begin
          gives += (CountW + 2)'(give_units_q[g]);
        end
      end
      count_d[f] = CountW'((CountW + 2)'(count_q[f])
          + (CountW + 2)'((take_q && take_func_q == FUNC_W'(f)) ? take_units_q : 2'd0) - gives);
      coming_d[f] = coming_q[f] + ComingW'(coming_i && coming_func_i == FUNC_W'(f))
          - ComingW'(arrived_q && arrived_func_q == FUNC_W'(f));
    end
  end

  // Which numbers of units still fit after this cycle's updates, up to a
  // request on top of the take that is still on its way in next cycle
  always_comb begin
    for (int unsigned k = 0; k < FitSteps; k++) begin
      total_fits_d[k] = 32'(total_d) + k + 1 <= TOTAL_SHARE;
      flr_fits_d[k]   = 32'(total_d) + k + 1 <= FLR_TOTAL;
      for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
        fits_d[f][k] = 32'(count_d[f]) + k + 1 <= FUNC_SHARE;
      end
    end
  end

  // A held request comes back while three units for it, and for each one
  // already on its way back, fit. This only keeps requests from coming back
  // to be held again, so the room of the engine's take is left out.
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      logic [SumW-1:0] coming_units;
      coming_units = SumW'(coming_d[f]) * SumW'(MaxUnits) + SumW'(MaxUnits);
      release_room_d[f] = SumW'(count_d[f]) + coming_units <= SumW'(FUNC_SHARE)
          && SumW'(total_d) + coming_units <= SumW'(TOTAL_SHARE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '{default: '0};
      coming_q     <= '{default: '0};
      total_q      <= '0;
      fits_q       <= '1;
      total_fits_q <= '1;
      flr_fits_q   <= '1;
    end else begin
      count_q      <= count_d;
      coming_q     <= coming_d;
      total_q      <= total_d;
      fits_q       <= fits_d;
      total_fits_q <= total_fits_d;
      flr_fits_q   <= flr_fits_d;
    end
  end

  assign fits_o = fits_q;
  assign total_fits_o = total_fits_q;
  assign flr_fits_o = flr_fits_q;
  assign pending_o = take_q;
  assign pending_func_o = take_func_q;
  assign pending_units_o = take_units_q;
  assign release_room_o = release_room_d;

  // Room for a take's units on top of the take before it
  logic [2:0] take_own_step;
  logic [2:0] take_total_step;
  logic take_room;

  always_comb begin
    take_total_step = 3'(take_units_i) - 3'd1 + (take_q ? 3'(take_units_q) : 3'd0);
    take_own_step = 3'(take_units_i) - 3'd1
        + ((take_q && take_func_q == take_func_i) ? 3'(take_units_q) : 3'd0);
    take_room = take_flr_i ? flr_fits_q[take_total_step]
        : fits_q[take_func_i][take_own_step] && total_fits_q[take_total_step];
  end

  // Units that a take brings its function's count and the total to, with the
  // take before it
  logic [CountW+1:0] take_own_after;
  logic [TotalW+1:0] take_total_after;

  assign take_own_after = (CountW + 2)'(count_q[take_func_i]) + (CountW + 2)'(take_units_i)
      + ((take_q && take_func_q == take_func_i) ? (CountW + 2)'(take_units_q) : '0);
  assign take_total_after = (TotalW + 2)'(total_q) + (TotalW + 2)'(take_units_i)
      + (take_q ? (TotalW + 2)'(take_units_q) : '0);

  // Checks: within the shares, every unit given back was taken, and the total
  // is the sum of the functions' counts. Only function-reset writes pass 96 or
  // 128. The counts cannot tell which units given back were theirs, so the
  // bound on the others is checked at each of their takes: the total never
  // falls below the units of other requests, and those grow only there.
  logic [TotalW+6:0] count_sum;

  always_comb begin
    count_sum = '0;
    for (int unsigned f = 0; f < NUM_FUNCTIONS; f++) begin
      count_sum += (TotalW + 7)'(count_q[f]);
    end
  end

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_check
    logic [CountW+1:0] gives_here;
    logic [CountW+1:0] takes_here;

    always_comb begin
      gives_here = '0;
      for (int unsigned g = 0; g < NumGives; g++) begin
        if (give_q[g] && give_func_q[g] == FUNC_W'(f)) begin
          gives_here += (CountW + 2)'(give_units_q[g]);
        end
      end
      takes_here = (CountW + 2)'(count_q[f])
          + (CountW + 2)'((take_q && take_func_q == FUNC_W'(f)) ? take_units_q : 2'd0);
    end

    `FDL_ASSERT(CountWithinTotal, 32'(count_q[f]) <= FLR_TOTAL)
    `FDL_ASSERT(GivenBackWasTaken, gives_here <= takes_here)
    `FDL_ASSERT(ComingNoUnderflow,
                arrived_q && arrived_func_q == FUNC_W'(f) |-> coming_q[f] != '0
                || (coming_i && coming_func_i == FUNC_W'(f)))
  end

  `FDL_ASSERT(WithinTotal, 32'(total_q) <= FLR_TOTAL)
  `FDL_ASSERT(OthersWithinShare, take_i && !take_flr_i |-> 32'(take_own_after) <= FUNC_SHARE)
  `FDL_ASSERT(OthersWithinTotal, take_i && !take_flr_i |-> 32'(take_total_after) <= TOTAL_SHARE)
  `FDL_ASSERT(FlrWithinTotal, take_i && take_flr_i |-> 32'(take_total_after) <= FLR_TOTAL)
  `FDL_ASSERT(FlrOneUnit, take_i && take_flr_i |-> take_units_i == 2'd1)
  `FDL_ASSERT(TotalIsSum, 32'(count_sum) == 32'(total_q))
  `FDL_ASSERT(TakeOfUnits, take_i |-> take_units_i != 2'd0)
  `FDL_ASSERT(TakeWithRoom, take_i |-> take_room)
  `FDL_ASSERT_KNOWN(FitsKnown, {fits_q[0], total_fits_q, flr_fits_q})
  `FDL_COVER(FunctionAtShare, !fits_q[0][MaxUnits-1] && total_fits_q[FitSteps-1])
  `FDL_COVER(TotalAtShare, !total_fits_q[MaxUnits-1])
  `FDL_COVER(FlrPastTotal, 32'(total_q) > TOTAL_SHARE)
  `FDL_COVER(FlrTotalFull, !flr_fits_q[0])

endmodule
