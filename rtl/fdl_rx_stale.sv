// Receive buffer reset marks: which queued TLPs were queued before a reset of
// their function began. Records are numbered per function as they are written,
// and each function keeps a boundary that follows its next number while it is
// in reset, so a TLP behind the boundary stays stale after the reset has ended.
// A function never holds more than 384 TLPs, so ten-bit numbers order any two
// of them, and the boundary is kept at most 512 numbers behind. A request that
// comes back from the held lists takes a new number, as a new record would.

`include "fdl_assert.svh"

module fdl_rx_stale #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_FUNCTIONS-1:0] func_in_reset_i,

    // Records written, lane 0 first, and the numbers they get
    input  logic [1:0]                           write_valid_i,
    input  logic [1:0]                           write_known_i,
    input  logic [1:0][     fdl_pkg::FUNC_W-1:0] write_func_i,
    output logic [1:0][fdl_rx_pkg::RX_SEQ_W-1:0] write_seq_o,

    // Held request numbered again as it comes back
    input  logic                            renumber_i,
    input  logic [     fdl_pkg::FUNC_W-1:0] renumber_func_i,
    output logic [fdl_rx_pkg::RX_SEQ_W-1:0] renumber_seq_o,

    // The TLP at the head of each side, and whether it is behind its boundary
    input  logic [1:0]                           query_known_i,
    input  logic [1:0][     fdl_pkg::FUNC_W-1:0] query_func_i,
    input  logic [1:0][fdl_rx_pkg::RX_SEQ_W-1:0] query_seq_i,
    output logic [1:0]                           stale_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam logic [RX_SEQ_W-1:0] MaxLag = RX_SEQ_W'(1 << (RX_SEQ_W - 1));
  localparam int unsigned MaxAdds = 3;

  logic [RX_SEQ_W-1:0] next_q[NUM_FUNCTIONS];
  logic [RX_SEQ_W-1:0] fresh_q[NUM_FUNCTIONS];
  // How far the boundary is behind, next_q less fresh_q, kept apart so that
  // the boundary's update waits on no subtraction
  logic [RX_SEQ_W-1:0] lag_q[NUM_FUNCTIONS];
  logic [1:0] write;

  assign write[0] = write_valid_i[0] && write_known_i[0];
  assign write[1] = write_valid_i[1] && write_known_i[1];

  // Lane 1 follows lane 0 when both write a record of one function
  assign write_seq_o[0] = next_q[write_func_i[0]];
  assign write_seq_o[1] = next_q[write_func_i[1]]
      + RX_SEQ_W'(write[0] && write_func_i[0] == write_func_i[1]);
  assign renumber_seq_o = next_q[renumber_func_i];

  for (genvar f = 0; f < NUM_FUNCTIONS; f++) begin : gen_func
    logic [1:0] adds;
    logic [RX_SEQ_W-1:0] next_d;
    logic [MaxAdds:0] past_after;
    logic past;

    assign adds = 2'(write[0] && write_func_i[0] == FUNC_W'(f))
        + 2'(write[1] && write_func_i[1] == FUNC_W'(f))
        + 2'(renumber_i && renumber_func_i == FUNC_W'(f));
    assign next_d = next_q[f] + RX_SEQ_W'(adds);

    // The lag passes MaxLag with this cycle's numbers. The lag is at most
    // MaxLag, so it is compared with constants and the numbers select last.
    always_comb begin
      for (int unsigned k = 0; k <= MaxAdds; k++) begin
        past_after[k] = 32'(lag_q[f]) + k > 32'(MaxLag);
      end
    end
    assign past = past_after[adds];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_q[f]  <= '0;
        fresh_q[f] <= '0;
        lag_q[f]   <= '0;
      end else begin
        next_q[f] <= next_d;
        if (func_in_reset_i[f]) begin
          fresh_q[f] <= next_d;
          lag_q[f]   <= '0;
        end else if (past) begin
          fresh_q[f] <= next_d - MaxLag;
          lag_q[f]   <= MaxLag;
        end else begin
          lag_q[f] <= lag_q[f] + RX_SEQ_W'(adds);
        end
      end
    end

    `FDL_ASSERT(LagInRange, lag_q[f] <= MaxLag)
    `FDL_ASSERT(LagKept, lag_q[f] == next_q[f] - fresh_q[f])
  end

  // Behind the boundary when the distance from it, taken modulo the number
  // width, is at least half the range
  for (genvar s = 0; s < 2; s++) begin : gen_query
    logic [RX_SEQ_W-1:0] distance;
    assign distance = query_seq_i[s] - fresh_q[query_func_i[s]];
    assign stale_o[s] = query_known_i[s]
        && (func_in_reset_i[query_func_i[s]] || distance[RX_SEQ_W-1]);
  end

endmodule
