// Parking RAM for DMA write beats, and the reader that streams picked writes
//
// Beats are written where the block chain of their write puts them. The reader
// takes one picked write at a time, follows its chain and reads one line a cycle
// while its output FIFO has room, handing each block back after its last line. A
// write that is blocked when it is taken reads nothing and sends a single empty
// beat, which the stages behind answer with SLVERR.

`include "fdl_assert.svh"

module fdl_dma_park #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned ParkW = $clog2(fdl_dma_pkg::DMA_PARK_LINES),
    localparam int unsigned BlockW = fdl_dma_pkg::DMA_BLOCK_W
) (
    input logic clk_i,
    input logic rst_ni,

    // W beat as taken, and its registered write address one cycle later
    input logic                           w_accept_i,
    input logic [fdl_pkg::AXI_DATA_W-1:0] w_data_i,
    input logic [fdl_pkg::AXI_STRB_W-1:0] w_strb_i,
    input logic                           park_we_i,
    input logic [              ParkW-1:0] park_waddr_i,

    input  logic                         pick_valid_i,
    input  fdl_dma_pkg::dma_write_pick_t pick_i,
    output logic                         pick_ready_o,

    // Block chain of the write being read, and blocks handed back
    output logic [       BlockW-1:0] link_block_o,
    input  logic [       BlockW-1:0] link_next_i,
    output logic                     release_o,
    output logic [       BlockW-1:0] release_block_o,
    output logic [fdl_pkg::FUNC_W-1:0] release_func_o,

    input logic         link_up_i,
    input fdl_pkg::func_vec_t func_in_reset_i,
    input fdl_pkg::func_vec_t func_contained_i,
    input fdl_pkg::func_vec_t bus_master_i,

    output logic                   beat_valid_o,
    output fdl_dma_pkg::dma_beat_t beat_o,
    output logic                   beat_lost_o,
    input  logic                   beat_ready_i
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  // Three beats cover the RAM latency at one a cycle and stay under the
  // 4,096-bit limit that keeps a FIFO in flops
  localparam int unsigned OutDepth = 3;
  localparam int unsigned PageLineW = PAGE_SHIFT - $clog2(LINE_BYTES);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } line_t;

  //--------------------------------------------------------------------------
  // RAM

  line_t w_line_q;
  logic read_enable;
  logic [ParkW-1:0] read_addr;
  line_t read_line;

  always_ff @(posedge clk_i) begin
    if (w_accept_i) begin
      w_line_q <= '{data: w_data_i, strb: w_strb_i};
    end
  end

  fdl_ram_1r1w #(
      .WIDTH($bits(line_t)),
      .DEPTH(DMA_PARK_LINES)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (park_we_i),
      .waddr_i(park_waddr_i),
      .wdata_i(w_line_q),
      .re_i   (read_enable),
      .raddr_i(read_addr),
      .rdata_o(read_line)
  );

  //--------------------------------------------------------------------------
  // Reader

  logic cur_valid_q;
  dma_write_pick_t cur_q;
  logic cur_blocked_q;
  logic [4:0] beat_q;
  logic [BlockW-1:0] block_q;
  logic pick_blocked;
  logic cur_walk;
  logic cur_last;
  logic block_end;
  logic issue;
  logic emit;
  logic load;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_ready_unused;
  logic ctx_valid_q;
  logic ctx_read_q;
  dma_beat_t ctx_q;
  dma_beat_t ctx_d;
  dma_beat_t out_beat;
  logic [PAGE_W-1:0] cur_page;

  // A write that arrived during its function's reset fails even if the reset
  // has ended by the time it is picked
  assign pick_blocked = int'(pick_i.func) >= NUM_FUNCTIONS || func_in_reset_i[pick_i.func] ||
      func_contained_i[pick_i.func] || !bus_master_i[pick_i.func] || !link_up_i ||
      (pick_i.xlat.needed && !pick_i.xlat.ok) || pick_i.in_reset || pick_i.link_lost;

  // The reset and link marks are already part of cur_blocked_q, and the first
  // block is taken at load
  logic unused_pick_fields;
  assign unused_pick_fields = ^{cur_q.in_reset, cur_q.link_lost, cur_q.xlat.done, cur_q.first_block};

  // A blocked write with lines walks its chain a block a cycle to free it, and
  // sends its one empty beat with the last block
  assign cur_walk = cur_blocked_q && !cur_q.bad_shape;
  assign cur_last = cur_q.bad_shape || (cur_walk ? beat_q[4:2] == cur_q.len[4:2] : beat_q == cur_q.len);
  assign block_end = beat_q[1:0] == 2'd3 || cur_walk;

  // The FIFO counts the beat whose line is still in the RAM
  assign issue = cur_valid_q && (32'(out_count) + 32'(ctx_valid_q) < OutDepth);
  assign emit = issue && (!cur_walk || cur_last);
  assign load = pick_valid_i && (!cur_valid_q || (issue && cur_last));
  assign pick_ready_o = load;

  // A link down marks the write being read, whose first beat may not have left
  logic cur_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_lost_q <= 1'b0;
    end else if (load) begin
      cur_lost_q <= 1'b0;
    end else if (!link_up_i && cur_valid_q) begin
      cur_lost_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_q         <= '0;
      cur_blocked_q <= 1'b0;
      beat_q        <= '0;
      block_q       <= '0;
    end else if (load) begin
      cur_valid_q   <= 1'b1;
      cur_q         <= pick_i;
      cur_blocked_q <= pick_blocked;
      beat_q        <= '0;
      block_q       <= pick_i.first_block;
    end else if (issue) begin
      cur_valid_q <= !cur_last;
      beat_q      <= cur_walk ? beat_q + 5'd4 : beat_q + 1'b1;
      if (block_end) begin
        block_q <= link_next_i;
      end
    end
  end

  assign read_enable = issue && !cur_blocked_q && !cur_q.bad_shape;
  assign read_addr = {block_q, beat_q[1:0]};
  assign link_block_o = block_q;

  // A block goes back once its last line has been read
  assign release_o = issue && !cur_q.bad_shape && (block_end || cur_last);
  assign release_block_o = block_q;
  assign release_func_o = cur_q.func;

  assign cur_page = (cur_q.xlat.needed && cur_q.xlat.ok) ? cur_q.xlat.page :
      cur_q.line[DMA_LINE_ADDR_W-1:PageLineW];

  always_comb begin
    ctx_d = '0;
    ctx_d.entry = cur_q.entry;
    ctx_d.func = cur_q.func;
    ctx_d.vc = cur_q.vc;
    ctx_d.ro = cur_q.ro;
    ctx_d.line = {cur_page, cur_q.line[PageLineW-1:0] + beat_q};
    ctx_d.first = beat_q == '0 || cur_walk;
    ctx_d.last = cur_last;
    ctx_d.blocked = cur_blocked_q || ((cur_lost_q || !link_up_i) && beat_q == '0);
    ctx_d.bad_shape = cur_q.bad_shape;
    ctx_d.xlat = '{valid: cur_q.xlat.needed && cur_q.xlat.ok, epoch: cur_q.xlat.epoch};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      ctx_read_q  <= 1'b0;
      ctx_q       <= '0;
    end else begin
      ctx_valid_q <= emit;
      ctx_read_q  <= read_enable;
      if (emit) begin
        ctx_q <= ctx_d;
      end
    end
  end

  always_comb begin
    out_beat = ctx_q;
    if (ctx_read_q) begin
      out_beat.data = read_line.data;
      out_beat.strb = read_line.strb;
    end
  end

  fdl_fifo #(
      .WIDTH($bits(dma_beat_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctx_valid_q),
      .in_ready_o (out_ready_unused),
      .in_data_i  (out_beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (out_count)
  );

  // Beats in the output FIFO at a link down. The first beats among them are
  // marked as they leave, and the stages behind drop their writes.
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic beat_pop;
  logic [OutCountW-1:0] out_after;
  logic [OutCountW-1:0] lost_beats_q;

  assign beat_pop  = beat_valid_o && beat_ready_i;
  assign out_after = out_count + OutCountW'(ctx_valid_q) - OutCountW'(beat_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_beats_q <= '0;
    end else if (!link_up_i) begin
      lost_beats_q <= out_after;
    end else if (beat_pop && lost_beats_q != '0) begin
      lost_beats_q <= lost_beats_q - 1'b1;
    end
  end

  assign beat_lost_o = beat_o.first && (lost_beats_q != '0 || !link_up_i);

  `FDL_ASSERT(LostBeatsQueued, 32'(lost_beats_q) <= 32'(out_count))
  `FDL_ASSERT(OutRoom, ctx_valid_q |-> out_ready_unused)
  `FDL_ASSERT(BeatHeld, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `FDL_ASSERT(LinkLostFails, load && pick_i.link_lost |=> cur_blocked_q)
  `FDL_ASSERT(BadShapeReadsNothing, cur_valid_q && cur_q.bad_shape |-> !read_enable)
  `FDL_ASSERT(NoReadWhenBlocked, cur_valid_q && cur_blocked_q |-> !read_enable)
  `FDL_ASSERT_KNOWN(PickReadyKnown, pick_ready_o)
  `FDL_COVER(BlockedPick, load && pick_blocked)
  `FDL_COVER(BlockedWalk, issue && cur_walk && !cur_last)

endmodule
