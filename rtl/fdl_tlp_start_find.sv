// TLP start finder of the unpacker
//
// The flit header gives the first TLP start, and every later start in the
// flit is the previous one's next-start pointer from the decode stage. We
// follow the pointers over three pipeline stages of two lookups each and one
// more beside the list, and list up to eight starts with their decode in
// link order. Nothing chains from one flit to the next. A flit with a ninth
// start is marked overfull, and the starts past the eighth are not listed.

`include "fdl_assert.svh"

module fdl_tlp_start_find
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  flit_meta_t     meta_i,
    input  straddle_meta_t prev_meta_i,
    input  flit_dws_t      dws_i,
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output flit_starts_t   out_o,
    output logic           busy_o
);

  localparam int unsigned NumStages = 3;
  localparam logic [5:0] FlitEnd = 6'(FLIT_DW);
  localparam int unsigned PaddedDw = 64;

  typedef logic [5:0] pos_t;

  // One flit in the pointer walk, with the starts found so far
  typedef struct packed {
    flit_meta_t            meta;
    straddle_meta_t        prev_meta;
    flit_dws_t             dws;
    pos_t [MAX_STARTS-1:0] pos;
    logic [MAX_STARTS-1:0] live;
  } walk_t;

  // Position lookups for the gather are kept inside the flit, because a
  // position past its end only occurs for a start that is not live
  function automatic pos_t clamp(pos_t where);
    return (where < FlitEnd) ? where : '0;
  endfunction

  // Starts found by each step: the first start and two more in the first
  // stage, two in each later stage, and the last one beside the gather
  function automatic int unsigned first_of(int unsigned step);
    return (step == 0) ? 1 : 2 * step + 1;
  endfunction

  // Pointer steps. The arrays are padded to 64 entries, so that a lookup is a
  // plain multiplexer without a range check on the way.
  function automatic walk_t walk_step(walk_t flit, int unsigned first, int unsigned last);
    logic [PaddedDw-1:0][5:0] next;
    logic [PaddedDw-1:0] follow;
    walk_t result;
    next   = '0;
    follow = '0;
    for (int k = 0; k < int'(FLIT_DW); k++) begin
      next[k]   = flit.meta.next[k][5:0];
      follow[k] = flit.meta.follow[k];
    end
    result = flit;
    for (int i = int'(first); i <= int'(last); i++) begin
      result.pos[i]  = next[result.pos[i-1]];
      result.live[i] = result.live[i-1] && follow[result.pos[i-1]];
    end
    return result;
  endfunction

  walk_t [  NumStages:0] walk_in;
  walk_t [NumStages-1:0] walk_q;
  logic [NumStages-1:0] walk_valid_q, walk_ready;
  logic list_ready;

  always_comb begin
    walk_in[0] = '0;
    walk_in[0].meta = meta_i;
    walk_in[0].prev_meta = prev_meta_i;
    walk_in[0].dws = dws_i;
    walk_in[0].pos[0] = meta_i.first_start;
    walk_in[0].live[0] = (meta_i.first_start < FlitEnd) && !meta_i.nop[clamp(meta_i.first_start)];
  end

  assign in_ready_o = !walk_valid_q[0] || walk_ready[0];

  for (genvar k = 0; k < NumStages; k++) begin : gen_stage
    walk_t stepped;

    assign stepped = walk_step(walk_in[k], first_of(k), first_of(k + 1) - 1);
    assign walk_in[k+1] = walk_q[k];

    if (k + 1 < NumStages) begin : gen_ready
      assign walk_ready[k] = !walk_valid_q[k+1] || walk_ready[k+1];
    end else begin : gen_last_ready
      assign walk_ready[k] = list_ready;
    end

    logic take;
    assign take = (k == 0) ? in_valid_i && in_ready_o : walk_valid_q[k-1] && walk_ready[k-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_valid_q[k] <= 1'b0;
      end else if (!walk_valid_q[k] || walk_ready[k]) begin
        walk_valid_q[k] <= take;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take) begin
        walk_q[k] <= stepped;
      end
    end
  end

  // Last start, then the list
  walk_t last_walk;
  pos_t [MAX_STARTS-1:0] pos;
  logic [MAX_STARTS-1:0] live;
  logic b_valid_q;
  flit_starts_t list;

  assign last_walk = walk_step(walk_in[NumStages], first_of(NumStages), MAX_STARTS - 1);
  assign pos = last_walk.pos;
  assign live = last_walk.live;
  assign b_valid_q = walk_valid_q[NumStages-1];

  // The walk reads only the pointers after the first step
  logic unused_walk_fields;
  assign unused_walk_fields = ^{walk_in[NumStages].meta.first_start, walk_in[NumStages].meta.nop};

  always_comb begin
    list = '0;
    list.prev_meta = last_walk.prev_meta;
    list.dws = last_walk.dws;
    list.count = START_COUNT_W'($countones(live));
    list.overfull = live[MAX_STARTS-1] && last_walk.meta.follow[clamp(pos[MAX_STARTS-1])];
    for (int i = 0; i < int'(MAX_STARTS); i++) begin
      list.starts[i].hdr_pos = clamp(pos[i]);
      list.starts[i].straddle = (pos[i] >= 6'(FULL_DECODE_DW));
      list.starts[i].last = 8'(last_walk.meta.next[clamp(pos[i])] - 1'b1);
      list.starts[i].meta = last_walk.meta.meta[clamp(pos[i])];
      list.starts[i].need = 7'(clamp(pos[i])) + 7'(list.starts[i].meta.first_last);
    end
  end

  // Two output entries used as a queue. Their write enables come from the
  // queue's own registers, and the window's late take only moves the read
  // pointer, so that it never fans out to the list flops.
  flit_starts_t entry0_q, entry1_q;
  logic write_ptr_q, read_ptr_q;
  logic [1:0] count_q;
  logic push, pop;

  assign list_ready = (count_q != 2'd2);
  assign push = b_valid_q && list_ready;
  assign pop = out_ready_i && (count_q != 2'd0);
  assign out_valid_o = (count_q != 2'd0);
  assign out_o = read_ptr_q ? entry1_q : entry0_q;
  assign busy_o = (walk_valid_q != '0) || (count_q != 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q ^ push;
      read_ptr_q  <= read_ptr_q ^ pop;
      count_q     <= count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && !write_ptr_q) begin
      entry0_q <= list;
    end
    if (push && write_ptr_q) begin
      entry1_q <= list;
    end
  end

  `FDL_COVER(OverfullFlit, push && list.overfull)
  `FDL_ASSERT(LiveIsPrefix, b_valid_q |-> ((live + 1'b1) & live) == '0)
  `FDL_ASSERT_KNOWN(StageValidKnown, walk_valid_q)
  `FDL_ASSERT(CountInRange, count_q <= 2'd2)
  `FDL_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))

endmodule
