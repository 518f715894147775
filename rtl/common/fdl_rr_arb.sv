// Round-robin arbiter over N requesters
//
// The pointer is kept as a mask of the requesters at or after it. Two parallel-prefix ORs,
// one over the masked and one over all requests, find the first requester from the pointer
// and from index 0, so the depth grows with log2(N). The mask moves past the granted
// requester when advance_i is high. With GROUP set, the requesters are searched in groups
// of GROUP: the first group with a request is found from the groups' ORs while each group
// finds its own first request, and the grant is the AND of the two.

`include "fdl_assert.svh"

module fdl_rr_arb #(
    parameter int unsigned N = 4,
    // Requesters per group of a two-level search, or 0 for one search over all N
    parameter int unsigned GROUP = 0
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
  localparam bit Grouped = GROUP != 0 && GROUP < N;
  localparam int unsigned GroupSize = Grouped ? GROUP : N;
  localparam int unsigned Groups = N / GroupSize;

  logic [N-1:0] mask_d, mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] after_gnt;

  if (N < 2) begin : gen_size_check
    $error("fdl_rr_arb: N must be at least 2");
  end

  if (Grouped && N % GROUP != 0) begin : gen_group_check
    $error("fdl_rr_arb: GROUP must divide N");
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

  // Likewise over the groups and within one group
  function automatic logic [Groups-1:0] group_prefix_or(logic [Groups-1:0] bits);
    logic [Groups-1:0] result;
    result = bits;
    for (int level = 0; level < $clog2(Groups); level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  function automatic logic [GroupSize-1:0] local_prefix_or(logic [GroupSize-1:0] bits);
    logic [GroupSize-1:0] result;
    result = bits;
    for (int level = 0; level < $clog2(GroupSize); level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  // Lowest set bit as {found, index}, through a balanced tree
  function automatic logic [IdxWidth:0] first_index(logic [N-1:0] bits);
    logic [(1<<IdxWidth)-1:0] any;
    logic [IdxWidth-1:0] index[1<<IdxWidth];
    any = '0;
    any[N-1:0] = bits;
    for (int node = 0; node < (1 << IdxWidth); node++) begin
      index[node] = '0;
    end
    for (int level = 0; level < IdxWidth; level++) begin
      for (int node = 0; node < ((1 << IdxWidth) >> (level + 1)); node++) begin
        index[node] = any[2*node] ? index[2*node] : (index[2*node+1] | (IdxWidth'(1) << level));
        any[node]   = any[2*node] || any[2*node+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  // Grant
  assign masked_req = req_i & mask_q;

  if (!Grouped) begin : gen_flat
    logic [N-1:0] masked_prefix;
    logic [N-1:0] full_prefix;
    logic [N-1:0] chosen_prefix;

    assign masked_prefix = prefix_or(masked_req);
    assign full_prefix = prefix_or(req_i);
    assign chosen_prefix = masked_prefix[N-1] ? masked_prefix : full_prefix;

    assign gnt_o = chosen_prefix & ~(chosen_prefix << 1);
    assign gnt_valid_o = full_prefix[N-1];
    assign after_gnt = chosen_prefix << 1;

    always_comb begin
      gnt_idx_o = '0;
      for (int unsigned index = 0; index < N; index++) begin
        gnt_idx_o |= {IdxWidth{gnt_o[index]}} & IdxWidth'(index);
      end
    end
  end else begin : gen_grouped
    logic [Groups-1:0] masked_any;
    logic [Groups-1:0] full_any;
    logic [Groups-1:0] group_prefix;
    logic [Groups-1:0] group_gnt;
    logic [Groups-1:0] group_after;
    logic masked_found;
    logic [IdxWidth-1:0] masked_index;
    logic [IdxWidth-1:0] full_index;

    // The index comes from lowest-set trees beside the grant, not through an encoder
    assign {masked_found, masked_index} = first_index(masked_req);
    assign {gnt_valid_o, full_index} = first_index(req_i);
    assign gnt_idx_o = masked_found ? masked_index : full_index;

    for (genvar group = 0; group < Groups; group++) begin : gen_group_any
      assign masked_any[group] = |masked_req[group*GroupSize+:GroupSize];
      assign full_any[group]   = |req_i[group*GroupSize+:GroupSize];
    end

    assign group_prefix = masked_found ? group_prefix_or(masked_any) : group_prefix_or(full_any);
    assign group_gnt = group_prefix & ~(group_prefix << 1);
    assign group_after = group_prefix << 1;

    // A group with a request after the pointer can only be granted from those requests,
    // and the others only while there is none, so each group picks its own search
    for (genvar group = 0; group < Groups; group++) begin : gen_group
      logic [GroupSize-1:0] masked_prefix;
      logic [GroupSize-1:0] full_prefix;
      logic [GroupSize-1:0] local_prefix;

      assign masked_prefix = local_prefix_or(masked_req[group*GroupSize+:GroupSize]);
      assign full_prefix = local_prefix_or(req_i[group*GroupSize+:GroupSize]);
      assign local_prefix = masked_any[group] ? masked_prefix : full_prefix;
      assign gnt_o[group*GroupSize+:GroupSize] =
          {GroupSize{group_gnt[group]}} & local_prefix & ~(local_prefix << 1);
      assign after_gnt[group*GroupSize+:GroupSize] = {GroupSize{group_after[group]}} |
          ({GroupSize{group_gnt[group]}} & (local_prefix << 1));
    end
  end

  // Pointer
  assign mask_d = (advance_i && gnt_valid_o) ? after_gnt : mask_q;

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
