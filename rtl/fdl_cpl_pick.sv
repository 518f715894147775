// Pick and list handoff of the completion tracker
//
// Each cycle one ready list head is picked by round robin, and its route and
// successor are read. In the next cycle the tag leaves its ARID list and its
// successor becomes the head, while the tag allocated a cycle earlier joins
// the tail of its list. A ready successor may also be picked straight away in
// that cycle, so one ARID can keep the R reader busy with one-beat chunks.

`include "fdl_assert.svh"

module fdl_cpl_pick #(
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    parameter int unsigned WORK_DEPTH = 8,
    localparam int unsigned TagIdxW = $clog2(NUM_TAGS),
    localparam int unsigned WorkCountW = $clog2(WORK_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag allocated a cycle earlier, with its route
    input logic                               alloc1_valid_i,
    input logic [                TagIdxW-1:0] alloc1_tag_i,
    input logic [      fdl_pkg::AXI_ID_W-1:0] alloc1_arid_i,
    input logic [fdl_dma_pkg::BEAT_CNT_W-1:0] alloc1_beats_m1_i,
    input logic                               alloc1_last_i,

    // Ready heads not yet picked, ready tags not yet picked, and room in the
    // reader's work queue
    input logic [  NUM_TAGS-1:0] pick_req_i,
    input logic [  NUM_TAGS-1:0] chain_ok_i,
    input logic [WorkCountW-1:0] work_count_i,

    output logic                pick_valid_o,
    output logic                pick_chain_o,
    output logic [ TagIdxW-1:0] pick_tag_o,
    output logic [NUM_TAGS-1:0] pick_mask_o,
    output logic [NUM_TAGS-1:0] head_set_mask_o,

    // The tag picked a cycle earlier, with its route
    output logic                               s1_valid_o,
    output logic [                TagIdxW-1:0] s1_tag_o,
    output logic [      fdl_pkg::AXI_ID_W-1:0] s1_arid_o,
    output logic [fdl_dma_pkg::BEAT_CNT_W-1:0] s1_beats_m1_o,
    output logic                               s1_last_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned WorkDepth = WORK_DEPTH;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   arid;
    logic [BEAT_CNT_W-1:0] beats_m1;
    logic                  last;
  } route_info_t;

  function automatic logic [NUM_TAGS-1:0] tag_bit(logic [TagIdxW-1:0] tag);
    return NUM_TAGS'(1) << tag;
  endfunction

  // Lowest set bit as {found, index}, by a tree of pairwise choices
  function automatic logic [TagIdxW:0] first_set(logic [NUM_TAGS-1:0] bits);
    logic [NUM_TAGS-1:0] found;
    logic [NUM_TAGS-1:0][TagIdxW-1:0] index;
    found = bits;
    index = '0;
    for (int unsigned level = 0; level < TagIdxW; level++) begin
      for (int unsigned node = 0; node < (NUM_TAGS >> (level + 1)); node++) begin
        if (found[2*node]) begin
          index[node] = index[2*node];
        end else begin
          index[node] = index[2*node+1];
          index[node][level] = 1'b1;
        end
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  logic alloc1_valid_q;
  logic [TagIdxW-1:0] alloc1_tag_q;
  logic [AXI_ID_W-1:0] alloc1_arid_q;
  logic [NUM_TAGS-1:0] pick_req_q;
  logic [WorkCountW-1:0] work_count;
  route_info_t route_info;
  route_info_t route_wdata;
  logic [TagIdxW-1:0] next_rdata;
  logic next_write;
  logic [TagIdxW-1:0] next_waddr;
  logic s1_valid_q;
  logic [TagIdxW-1:0] s1_tag_q;
  logic pick_valid;
  logic [TagIdxW-1:0] pick_tag;

  // Per-ARID list tails. open_q[id] is set while the tail has not been picked.
  logic [TagIdxW-1:0] tail_q[NumIds];
  logic [NumIds-1:0] open_q;

  assign alloc1_valid_q = alloc1_valid_i;
  assign alloc1_tag_q = alloc1_tag_i;
  assign alloc1_arid_q = alloc1_arid_i;
  assign pick_req_q = pick_req_i;
  assign work_count = work_count_i;
  assign route_wdata = '{arid: alloc1_arid_i, beats_m1: alloc1_beats_m1_i, last: alloc1_last_i};

  fdl_ram_1r1w #(
      .WIDTH($bits(route_info_t)),
      .DEPTH(NUM_TAGS)
  ) u_route_info (
      .clk_i  (clk_i),
      .we_i   (alloc1_valid_q),
      .waddr_i(alloc1_tag_q),
      .wdata_i(route_wdata),
      .re_i   (pick_valid),
      .raddr_i(pick_tag),
      .rdata_o(route_info)
  );

  fdl_ram_1r1w #(
      .WIDTH(TagIdxW),
      .DEPTH(NUM_TAGS)
  ) u_next (
      .clk_i  (clk_i),
      .we_i   (next_write),
      .waddr_i(next_waddr),
      .wdata_i(alloc1_tag_q),
      .re_i   (pick_valid),
      .raddr_i(pick_tag),
      .rdata_o(next_rdata)
  );

  // Pick and list handoff
  //
  // The picked tag's route and successor are read in the pick cycle, and the
  // tag leaves its list in the next, where its successor becomes the head. An
  // append that writes the successor pointer in the pick cycle is caught by the
  // bypass. One in the following cycle still finds the picked tag at the tail
  // and makes the new tag head itself.

  logic [NUM_TAGS-1:0] pick_mask;
  logic tree_ready;
  logic tree_valid;
  logic [TagIdxW-1:0] tree_tag;
  logic chain;
  logic chain_q;
  logic pick_room_d;
  logic pick_room_q;
  logic s1_bypass_valid;
  logic next_write_q;
  logic [TagIdxW-1:0] next_waddr_q;
  logic [TagIdxW-1:0] s1_bypass_tag_q;
  logic [TagIdxW-1:0] s1_next;
  logic s1_next_ok;
  logic s1_is_tail;
  logic [AXI_ID_W-1:0] s1_id;
  logic [NUM_TAGS-1:0] head_set_mask;
  logic append_open;
  logic [AXI_ID_W-1:0] append_id;

  // Room for the work queue is registered and counts every pick still on its
  // way in, so it is never optimistic. A read taken off the queue frees room a
  // cycle later than it could, which the eight entries absorb. Both sums are
  // formed ahead of the pick, which selects between them.
  logic room_if_picked;
  logic room_if_idle;

  assign room_if_picked = (work_count + WorkCountW'(s1_valid_q) + WorkCountW'(1)) <
      WorkCountW'(WorkDepth);
  assign room_if_idle = (work_count + WorkCountW'(s1_valid_q)) < WorkCountW'(WorkDepth);
  assign pick_room_d = pick_valid ? room_if_picked : room_if_idle;

  logic [TagIdxW-1:0] last_pick_q;
  logic last_pick_new_q;
  logic [NUM_TAGS-1:0] above_last_q;
  logic upper_found;
  logic [TagIdxW-1:0] upper_tag;
  logic [TagIdxW-1:0] lowest_tag;
  logic pick_any;

  // Round robin over the ready heads, by two priority trees: one over the
  // requests above the last pick and one over all. A one-hot arbiter's index
  // encoder was too slow at 512 inputs, and so is decoding the last pick into
  // a mask in the cycle that uses it. The mask is therefore decoded a cycle
  // late and trails the pick by one. A picked tag drops its request at once,
  // so it is never picked twice, and the pointer still sweeps every tag.
  assign {upper_found, upper_tag} = first_set(pick_req_q & above_last_q);
  assign {pick_any, lowest_tag} = first_set(pick_req_q);

  // The room gates the pick, not the requests, to keep it off the tree. A
  // chained pick takes the cycle from the tree, but never twice in a row while
  // the tree has a request, so every other ARID keeps its turn. The chain
  // decision comes last, so it only selects between finished results.
  assign tree_tag = upper_found ? upper_tag : lowest_tag;
  assign tree_ready = pick_any && pick_room_q;
  assign tree_valid = tree_ready && !chain;
  assign pick_valid = tree_ready || chain;
  assign pick_tag = chain ? s1_next : tree_tag;
  assign pick_mask = chain ? tag_bit(s1_next) : (tree_ready ? tag_bit(tree_tag) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q     <= '0;
      last_pick_new_q <= 1'b0;
      above_last_q    <= '1;
    end else begin
      last_pick_new_q <= pick_valid;
      if (pick_valid) begin
        last_pick_q <= pick_tag;
      end
      if (last_pick_new_q) begin
        for (int unsigned t = 0; t < NUM_TAGS; t++) begin
          above_last_q[t] <= TagIdxW'(t) > last_pick_q;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Every waiting head is picked within two sweeps of the pointer
  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : gen_pick_fairness
    int unsigned passed_over_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over_q <= 0;
      end else if (!pick_req_q[tag] || pick_mask[tag]) begin
        passed_over_q <= 0;
      end else if (tree_valid) begin
        passed_over_q <= passed_over_q + 1;
      end
    end

    `FDL_ASSERT(PickedWithinTwoSweeps, passed_over_q <= 2 * NUM_TAGS)
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q         <= 1'b0;
      pick_room_q     <= 1'b0;
      s1_valid_q      <= 1'b0;
      s1_tag_q        <= '0;
      s1_bypass_tag_q <= '0;
      next_write_q    <= 1'b0;
      next_waddr_q    <= '0;
    end else begin
      chain_q      <= chain;
      pick_room_q  <= pick_room_d;
      s1_valid_q   <= pick_valid;
      next_write_q <= next_write;
      next_waddr_q <= next_waddr;
      if (pick_valid) begin
        s1_tag_q        <= pick_tag;
        s1_bypass_tag_q <= alloc1_tag_q;
      end
    end
  end

  // The successor write of the pick cycle is compared here, a cycle late, to
  // keep the compare off the arbiter path
  assign s1_bypass_valid = next_write_q && next_waddr_q == s1_tag_q;

  assign s1_id = route_info.arid;
  assign s1_next = s1_bypass_valid ? s1_bypass_tag_q : next_rdata;

  // One bit a tag tells whether it is the tail of its list, so the list
  // handoff does not wait for the route RAM to name the ARID. A tag's bit is
  // set when it joins a list and cleared when a successor joins behind it.
  logic [NUM_TAGS-1:0] is_tail_q;

  assign s1_is_tail  = is_tail_q[s1_tag_q];

  // Chained pick of the successor of the tag picked a cycle earlier. The
  // successor's chain_ok bit is selected by the RAM word and by the bypass tag
  // side by side, and the bypass chooses after both selects, because the RAM
  // word and the bypass compare both arrive late.
  assign s1_next_ok = s1_bypass_valid ? chain_ok_i[s1_bypass_tag_q] : chain_ok_i[next_rdata];
  assign chain = s1_valid_q && !s1_is_tail && s1_next_ok && pick_room_q &&
      !(chain_q && |pick_req_q);

  // Append the tag allocated last cycle to its ARID list
  assign append_id   = alloc1_arid_q;
  assign append_open = open_q[append_id] && !(s1_valid_q && s1_is_tail && s1_id == append_id);
  assign next_write  = alloc1_valid_q && append_open;
  assign next_waddr  = tail_q[append_id];

  always_comb begin
    head_set_mask = '0;
    if (s1_valid_q && !s1_is_tail) begin
      head_set_mask |= tag_bit(s1_next);
    end
    if (alloc1_valid_q && !append_open) begin
      head_set_mask |= tag_bit(alloc1_tag_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_tail_q <= '0;
    end else begin
      if (next_write) begin
        is_tail_q[next_waddr] <= 1'b0;
      end
      if (alloc1_valid_q) begin
        is_tail_q[alloc1_tag_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '{default: '0};
      open_q <= '0;
    end else begin
      if (s1_valid_q && s1_is_tail) begin
        open_q[s1_id] <= 1'b0;
      end
      if (alloc1_valid_q) begin
        tail_q[append_id] <= alloc1_tag_q;
        open_q[append_id] <= 1'b1;
      end
    end
  end

  assign pick_valid_o = pick_valid;
  assign pick_chain_o = chain;
  assign pick_tag_o = pick_tag;
  assign pick_mask_o = pick_mask;
  assign head_set_mask_o = head_set_mask;
  assign s1_valid_o = s1_valid_q;
  assign s1_tag_o = s1_tag_q;
  assign s1_arid_o = route_info.arid;
  assign s1_beats_m1_o = route_info.beats_m1;
  assign s1_last_o = route_info.last;

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(PickedIsOpen, s1_valid_q |-> open_q[s1_id])
  `FDL_ASSERT(ChainNotRequested, chain |-> !pick_req_q[s1_next])
  `FDL_COVER(ChainedPick, chain)
  `FDL_ASSERT(TailBitMatches, s1_valid_q |-> s1_is_tail == (tail_q[s1_id] == s1_tag_q))
  `FDL_COVER(AppendMeetsPick, alloc1_valid_q && s1_valid_q && s1_is_tail && s1_id == append_id)

endmodule
