// Error event logging: per-function status, first-error log and containment
//
// Every source may report one event a cycle and all of them are logged in the cycle after
// they arrive, so nothing is queued and nothing can be lost. Each event sets the bit of its
// code in its function's status (or in the global status when the function is unknown), the
// first event since the log was cleared is kept whole, and an event whose code is marked
// uncorrectable in fdl_pkg contains its function when that function's containment enable is
// set, whichever unit reported it.

`include "fdl_assert.svh"

module fdl_err_log #(
    parameter int unsigned NUM_FUNCTIONS   = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned NUM_ERR_SOURCES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input fdl_pkg::err_event_t err_i          [NUM_ERR_SOURCES],
    input fdl_pkg::func_vec_t  func_in_reset_i,
    input fdl_pkg::func_vec_t  contain_en_i,

    // Software clears
    input logic                                     clear_func_valid_i,
    input logic               [fdl_pkg::FUNC_W-1:0] clear_func_i,
    input logic                                     clear_global_valid_i,
    input logic               [               15:0] clear_bits_i,
    input fdl_pkg::func_vec_t                       clear_contained_i,
    input logic                                     clear_first_i,

    // State
    output logic                [15:0] func_status_o  [NUM_FUNCTIONS],
    output logic                [15:0] global_status_o,
    output fdl_pkg::func_vec_t         pending_o,
    output fdl_pkg::func_vec_t         contained_o,
    output logic                       first_valid_o,
    output fdl_pkg::err_event_t        first_event_o,

    // One-cycle pulses for the interrupt status
    output logic logged_o,
    output logic contained_new_o,
    output logic first_new_o
);

  import fdl_pkg::*;

  localparam int unsigned NumCodes = 16;
  localparam int unsigned SrcIdxWidth = (NUM_ERR_SOURCES > 1) ? $clog2(NUM_ERR_SOURCES) : 1;

  // Code 0 is no error, so its status bit never sets
  localparam logic [NumCodes-1:0] CodeMask = 16'hFFFE;

  err_event_t event_q[NUM_ERR_SOURCES];

  logic [NumCodes-1:0] func_set[NUM_FUNCTIONS];
  logic [NumCodes-1:0] global_set;
  func_vec_t contain_set;
  logic any_event;
  logic [SrcIdxWidth-1:0] first_source;
  logic [NUM_ERR_SOURCES-1:0] source_valid;

  logic [NumCodes-1:0] func_status_q[NUM_FUNCTIONS];
  logic [NumCodes-1:0] global_status_q;
  func_vec_t contained_d, contained_q;
  logic first_valid_d, first_valid_q;
  err_event_t first_event_q;
  logic logged_q;
  logic contained_new_q;
  logic first_new_q;

  // Input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_valid <= '0;
    end else begin
      for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
        source_valid[source] <= err_i[source].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      event_q[source] <= err_i[source];
    end
  end

  // Set vectors of all sources
  always_comb begin
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      func_set[func] = '0;
    end
    global_set = '0;
    contain_set = '0;
    any_event = 1'b0;
    first_source = '0;

    for (int source = int'(NUM_ERR_SOURCES) - 1; source >= 0; source--) begin
      if (source_valid[source]) begin
        any_event = 1'b1;
        first_source = SrcIdxWidth'(source);
        if (event_q[source].func_known && (int'(event_q[source].func) < int'(NUM_FUNCTIONS))) begin
          func_set[event_q[source].func][event_q[source].code] = 1'b1;
          if (ERR_UNCORRECTABLE[event_q[source].code]) begin
            contain_set[event_q[source].func] = 1'b1;
          end
        end else begin
          global_set[event_q[source].code] = 1'b1;
        end
      end
    end
  end

  // Status, set wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        func_status_q[func] <= '0;
      end
      global_status_q <= '0;
    end else begin
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        if (clear_func_valid_i && (int'(clear_func_i) == int'(func))) begin
          func_status_q[func] <= (func_status_q[func] & ~clear_bits_i) | (func_set[func] & CodeMask);
        end else begin
          func_status_q[func] <= func_status_q[func] | (func_set[func] & CodeMask);
        end
      end
      if (clear_global_valid_i) begin
        global_status_q <= (global_status_q & ~clear_bits_i) | (global_set & CodeMask);
      end else begin
        global_status_q <= global_status_q | (global_set & CodeMask);
      end
    end
  end

  // Containment, held clear while the function is in reset
  assign contained_d = ((contained_q & ~clear_contained_i) | (contain_set & contain_en_i))
      & ~func_in_reset_i;

  // First error
  assign first_valid_d = (first_valid_q && !clear_first_i) || any_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contained_q     <= '0;
      first_valid_q   <= 1'b0;
      logged_q        <= 1'b0;
      contained_new_q <= 1'b0;
      first_new_q     <= 1'b0;
    end else begin
      contained_q     <= contained_d;
      first_valid_q   <= first_valid_d;
      logged_q        <= any_event;
      contained_new_q <= (contained_d & ~contained_q) != '0;
      first_new_q     <= any_event && (!first_valid_q || clear_first_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_event && (!first_valid_q || clear_first_i)) begin
      first_event_q <= event_q[first_source];
      first_event_q.valid <= 1'b1;
    end
  end

  // Outputs
  always_comb begin
    pending_o = '0;
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      func_status_o[func] = func_status_q[func];
      pending_o[func] = func_status_q[func] != '0;
    end
  end

  assign global_status_o = global_status_q;
  assign contained_o = contained_q;
  assign first_valid_o = first_valid_q;
  assign first_event_o = first_event_q;
  assign logged_o = logged_q;
  assign contained_new_o = contained_new_q;
  assign first_new_o = first_new_q;

  // Invariants
`ifndef SYNTHESIS
  func_vec_t contain_mask;
  always_comb begin
    contain_mask = '0;
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      contain_mask[func] = 1'b1;
    end
  end
`endif

  `FDL_ASSERT(ContainedNotInReset, (contained_q & func_in_reset_i) == '0 || $changed
              (func_in_reset_i))
  `FDL_ASSERT(ContainedOnlyExisting, (contained_q & ~contain_mask) == '0)
  `FDL_ASSERT(FirstLogKnown, first_valid_q |-> !$isunknown(first_event_q.code))
  `FDL_ASSERT_KNOWN(StatusKnown, {global_status_q, contained_q, first_valid_q})
  `FDL_COVER(SeveralSourcesAtOnce, !$onehot0(source_valid))

endmodule
