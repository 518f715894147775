// Per-function count of items held by a unit, and a busy bit per function
//
// Each increment port adds one item of its function and each decrement port
// removes one. A function is busy while its count is not zero, which is what
// the function reset sequencer waits on.

`include "fdl_assert.svh"

module fdl_busy_count #(
    parameter int unsigned NUM_FUNCTIONS = 64,
    parameter int unsigned NUM_INC = 1,
    parameter int unsigned NUM_DEC = 1,
    parameter int unsigned COUNT_W = 8,
    localparam int unsigned FuncW = (NUM_FUNCTIONS > 1) ? $clog2(NUM_FUNCTIONS) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [      NUM_INC-1:0] inc_valid_i,
    input  logic [        FuncW-1:0] inc_func_i [NUM_INC],
    input  logic [      NUM_DEC-1:0] dec_valid_i,
    input  logic [        FuncW-1:0] dec_func_i [NUM_DEC],
    output logic [NUM_FUNCTIONS-1:0] busy_o
);

  localparam int unsigned StepW = $clog2(NUM_INC + NUM_DEC + 1);

  logic [COUNT_W-1:0] count_q[NUM_FUNCTIONS];
  logic [  StepW-1:0] inc_n  [NUM_FUNCTIONS];
  logic [  StepW-1:0] dec_n  [NUM_FUNCTIONS];

  // Events per function
  always_comb begin
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      inc_n[f] = '0;
      dec_n[f] = '0;
      for (int i = 0; i < NUM_INC; i++) begin
        inc_n[f] += StepW'(inc_valid_i[i] && inc_func_i[i] == FuncW'(f));
      end
      for (int d = 0; d < NUM_DEC; d++) begin
        dec_n[f] += StepW'(dec_valid_i[d] && dec_func_i[d] == FuncW'(f));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '{default: '0};
    end else begin
      for (int f = 0; f < NUM_FUNCTIONS; f++) begin
        count_q[f] <= count_q[f] + COUNT_W'(inc_n[f]) - COUNT_W'(dec_n[f]);
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      busy_o[f] = (count_q[f] != '0);
    end
  end

  // Checks
  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : g_check
    `FDL_ASSERT(NoUnderflow,
                (COUNT_W + 1)'(count_q[f]) + (COUNT_W + 1)'(inc_n[f]) >= (COUNT_W + 1)'(dec_n[f]))
    `FDL_ASSERT(NoOverflow,
                (COUNT_W + 1)'(count_q[f]) + (COUNT_W + 1)'(inc_n[f]) -
                            (COUNT_W + 1)'(dec_n[f]) <= (COUNT_W + 1)'({COUNT_W{1'b1}}))
  end

  for (genvar i = 0; i < NUM_INC; i++) begin : g_inc_known
    `FDL_ASSERT_KNOWN(IncKnown, inc_valid_i[i])
  end

  for (genvar d = 0; d < NUM_DEC; d++) begin : g_dec_known
    `FDL_ASSERT_KNOWN(DecKnown, dec_valid_i[d])
  end

endmodule
