// Round-robin arbiter over N requesters
//
// The pointer is kept as a mask of the requesters at or after it. Two parallel-prefix ORs,
// one over the masked and one over all requests, find the first requester from the pointer
// and from index 0, so the depth grows with log2(N). The mask moves past the granted
// requester when advance_i is high.

`include "fdl_assert.svh"

module fdl_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [        N-1:0] req_i,
    input  logic                 advance_i,
    output logic [        N-1:0] gnt_o,
    output logic [$clog2(N)-1:0] gnt_idx_o,
    output logic                 gnt_valid_o
);

  localparam int unsigned IdxWidth = $clog2(N);

  logic [N-1:0] mask_d, mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_prefix;
  logic [N-1:0] full_prefix;
  logic [N-1:0] chosen_prefix;

  if (N < 2) begin : gen_size_check
    $error("fdl_rr_arb: N must be at least 2");
  end

  // Bit i of the result is the OR of bits 0 to i
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int unsigned level = 0; level < IdxWidth; level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  // Grant
  assign masked_req = req_i & mask_q;
  assign masked_prefix = prefix_or(masked_req);
  assign full_prefix = prefix_or(req_i);
  assign chosen_prefix = masked_prefix[N-1] ? masked_prefix : full_prefix;

  assign gnt_o = chosen_prefix & ~(chosen_prefix << 1);
  assign gnt_valid_o = full_prefix[N-1];

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      gnt_idx_o |= {IdxWidth{gnt_o[index]}} & IdxWidth'(index);
    end
  end

  // Pointer
  assign mask_d = (advance_i && gnt_valid_o) ? chosen_prefix << 1 : mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // Grant invariants
  `FDL_ASSERT(GrantOneHot, $onehot0(gnt_o))
  `FDL_ASSERT(GrantRequested, (gnt_o & ~req_i) == '0)
  `FDL_ASSERT(GrantValid, gnt_valid_o == (req_i != '0))
  `FDL_ASSERT(GrantIndex, !gnt_valid_o || gnt_o[gnt_idx_o])
  `FDL_ASSERT_KNOWN(MaskKnown, mask_q)

  // A requester that keeps requesting is passed over at most N-1 times
`ifndef SYNTHESIS
  for (genvar requester = 0; requester < N; requester++) begin : gen_fairness
    int unsigned passed_over_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over_q <= 0;
      end else if (!req_i[requester] || (advance_i && gnt_o[requester])) begin
        passed_over_q <= 0;
      end else if (advance_i && gnt_valid_o) begin
        passed_over_q <= passed_over_q + 1;
      end
    end

    `FDL_ASSERT(NoStarvation, passed_over_q < N)
  end
`endif

endmodule
