// Error events of the translation cache, merged into one a cycle

`include "fdl_assert.svh"

module fdl_atc_errors #(
    parameter int unsigned SOURCES = 3
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  fdl_pkg::err_event_t event_i[SOURCES],
    output fdl_pkg::err_event_t err_o
);

  import fdl_pkg::*;

  // Each source keeps two events and the lowest source goes first. A source that finds its
  // queue full loses the event, which takes a third event from one source while two wait.
  logic [SOURCES-1:0] waiting;
  logic [SOURCES-1:0] pop;
  err_event_t head[SOURCES];
  logic [SOURCES-1:0] unused_ready;
  logic [1:0] unused_count[SOURCES];
  err_event_t err_q;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_source
    fdl_fifo #(
        .WIDTH($bits(err_event_t)),
        .DEPTH(2)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (event_i[source].valid),
        .in_ready_o (unused_ready[source]),
        .in_data_i  (event_i[source]),
        .out_valid_o(waiting[source]),
        .out_ready_i(pop[source]),
        .out_data_o (head[source]),
        .count_o    (unused_count[source])
    );
  end

  always_comb begin
    pop = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (waiting[source]) pop = SOURCES'(1) << source;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (pop[source]) err_q <= head[source];
      end
    end
  end

  assign err_o = err_q;

  `FDL_ASSERT(OnePop, $onehot0(pop))
  `FDL_ASSERT(EventValid, err_q.valid == $past(pop != '0))

endmodule
