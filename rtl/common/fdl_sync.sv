// Flop synchronizer into the clk_i domain

`include "fdl_assert.svh"

module fdl_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic [WIDTH-1:0] stage_q[STAGES];

  if (STAGES < 2) begin : gen_stages_check
    $error("fdl_sync: STAGES must be at least 2");
  end

  // Every bit is synchronized on its own. A multi-bit d_i must be Gray coded or held
  // stable until it has crossed, else q_o can show a mix of old and new bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

  `FDL_ASSERT_KNOWN(OutputKnown, q_o)

endmodule
