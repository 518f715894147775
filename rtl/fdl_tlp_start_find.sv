// TLP start finder of the unpacker
//
// The flit header gives the first TLP start, and every later start in the
// flit is the previous one's next-start pointer from the decode stage. We
// follow the pointers over two pipeline stages, five lookups in the first
// and three in the second, and list up to eight starts with their decode in
// link order. Nothing chains from one flit to the next.

`include "fdl_assert.svh"

module fdl_tlp_start_find
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           link_down_i,
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  flit_meta_t     meta_i,
    input  straddle_meta_t prev_meta_i,
    input  flit_dws_t      dws_i,
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output flit_starts_t   out_o
);

  localparam int unsigned FirstStages = 5;
  localparam logic [5:0] FlitEnd = 6'(FLIT_DW);

  typedef logic [5:0] pos_t;

  // Position lookups are kept inside the flit, because a position past its
  // end only occurs for a start that is not live
  function automatic pos_t clamp(pos_t where);
    return (where < FlitEnd) ? where : '0;
  endfunction

  // First stage: starts 0 to 4
  pos_t [FirstStages-1:0] first_pos;
  logic [FirstStages-1:0] first_live;

  assign first_pos[0]  = meta_i.first_start;
  assign first_live[0] = (meta_i.first_start < FlitEnd) && !meta_i.nop[clamp(meta_i.first_start)];

  for (genvar i = 1; i < FirstStages; i++) begin : gen_first
    assign first_pos[i]  = 6'(meta_i.next[clamp(first_pos[i-1])]);
    assign first_live[i] = first_live[i-1] && meta_i.follow[clamp(first_pos[i-1])];
  end

  logic a_valid_q;
  logic a_advance;
  flit_meta_t a_meta_q;
  straddle_meta_t a_prev_meta_q;
  flit_dws_t a_dws_q;
  pos_t [FirstStages-1:0] a_pos_q;
  logic [FirstStages-1:0] a_live_q;
  logic list_ready;

  assign in_ready_o = !a_valid_q || list_ready;
  assign a_advance  = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (link_down_i) begin
      a_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      a_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_advance) begin
      a_meta_q      <= meta_i;
      a_prev_meta_q <= prev_meta_i;
      a_dws_q       <= dws_i;
      a_pos_q       <= first_pos;
      a_live_q      <= first_live;
    end
  end

  // The second stage follows pointers only
  logic unused_stage_fields;
  assign unused_stage_fields = ^{a_meta_q.first_start, a_meta_q.nop};

  // Second stage: starts 5 to 7, then the list
  pos_t [MAX_STARTS-1:0] pos;
  logic [MAX_STARTS-1:0] live;
  flit_starts_t list;

  assign pos[FirstStages-1:0]  = a_pos_q;
  assign live[FirstStages-1:0] = a_live_q;

  for (genvar i = FirstStages; i < MAX_STARTS; i++) begin : gen_second
    assign pos[i]  = 6'(a_meta_q.next[clamp(pos[i-1])]);
    assign live[i] = live[i-1] && a_meta_q.follow[clamp(pos[i-1])];
  end

  always_comb begin
    list = '0;
    list.prev_meta = a_prev_meta_q;
    list.dws = a_dws_q;
    list.count = START_COUNT_W'($countones(live));
    for (int i = 0; i < int'(MAX_STARTS); i++) begin
      list.starts[i].hdr_pos = clamp(pos[i]);
      list.starts[i].straddle = (pos[i] >= 6'(FULL_DECODE_DW));
      list.starts[i].last = 8'(a_meta_q.next[clamp(pos[i])] - 1'b1);
      list.starts[i].meta = a_meta_q.meta[clamp(pos[i])];
    end
  end

  logic [1:0] unused_list_count;

  fdl_fifo #(
      .WIDTH($bits(flit_starts_t)),
      .DEPTH(2)
  ) u_list_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (link_down_i),
      .in_valid_i (a_valid_q),
      .in_ready_o (list_ready),
      .in_data_i  (list),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (unused_list_count)
  );

  // The packing rule allows at most eight starts in a flit
  `FDL_ASSERT(AtMostEightStarts,
              a_valid_q |-> !(live[MAX_STARTS-1] && a_meta_q.follow[clamp(pos[MAX_STARTS-1])]))
  `FDL_ASSERT(LiveIsPrefix, a_valid_q |-> ((live + 1'b1) & live) == '0)
  `FDL_ASSERT_KNOWN(StageValidKnown, a_valid_q)

endmodule
