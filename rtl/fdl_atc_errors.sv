// Error events of the translation cache, one register per source

`include "fdl_assert.svh"

module fdl_atc_errors #(
    parameter int unsigned SOURCES = 3
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  fdl_pkg::err_event_t event_i[SOURCES],
    output fdl_pkg::err_event_t err_o  [SOURCES]
);

  import fdl_pkg::*;

  // Each source has its own input of the error log, which takes an event from every input
  // in every cycle. A merge onto one input would need a queue that a burst can overrun.
  err_event_t err_q[SOURCES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int source = 0; source < SOURCES; source++) begin
        err_q[source] <= '0;
      end
    end else begin
      err_q <= event_i;
    end
  end

  assign err_o = err_q;

  logic [SOURCES-1:0] in_valid;
  logic [SOURCES-1:0] out_valid;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_check
    assign in_valid[source]  = event_i[source].valid;
    assign out_valid[source] = err_q[source].valid;
  end

  `FDL_ASSERT(EventPassed, out_valid == $past(in_valid))

endmodule
