// Parking RAM for DMA write beats, and the reader that streams picked writes
//
// Beats are written at the line the write table gives them. The reader takes one
// picked write at a time and reads one line a cycle while its output FIFO has
// room. A write that is blocked when it is taken reads nothing and sends a single
// empty beat, which the stages behind answer with SLVERR.

`include "fdl_assert.svh"

module fdl_dma_park #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned ParkW = $clog2(fdl_dma_pkg::DMA_PARK_LINES)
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

    input logic         link_up_i,
    input fdl_pkg::func_vec_t func_in_reset_i,
    input fdl_pkg::func_vec_t func_contained_i,
    input fdl_pkg::func_vec_t bus_master_i,

    output logic                   beat_valid_o,
    output fdl_dma_pkg::dma_beat_t beat_o,
    input  logic                   beat_ready_i
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  // Three beats cover the RAM latency at one a cycle and stay under the
  // 4,096-bit limit that keeps a FIFO in flops
  localparam int unsigned OutDepth = 3;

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
  logic [FUNC_W-1:0] pick_func;
  logic pick_blocked;
  logic cur_single;
  logic cur_last;
  logic issue;
  logic load;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_ready_unused;
  logic ctx_valid_q;
  logic ctx_read_q;
  dma_beat_t ctx_q;
  dma_beat_t ctx_d;
  dma_beat_t out_beat;
  logic [FUNC_W-1:0] cur_func;
  logic [PAGE_W-1:0] cur_page;

  // A write that arrived during its function's reset fails even if the reset
  // has ended by the time it is picked
  assign pick_func = pick_i.req.user[FUNC_W-1:0];
  assign pick_blocked = int'(pick_func) >= NUM_FUNCTIONS || func_in_reset_i[pick_func] ||
      func_contained_i[pick_func] || !bus_master_i[pick_func] || !link_up_i ||
      (pick_i.xlat.needed && !pick_i.xlat.ok) || pick_i.in_reset || pick_i.link_lost;

  // The reset and link marks are already part of cur_blocked_q
  logic [1:0] unused_marks;
  assign unused_marks = {cur_q.in_reset, cur_q.link_lost};

  assign cur_single = cur_q.bad_shape || cur_blocked_q;
  assign cur_last = cur_single || beat_q == cur_q.req.len[4:0];

  // The FIFO counts the beat whose line is still in the RAM
  assign issue = cur_valid_q && (32'(out_count) + 32'(ctx_valid_q) < OutDepth);
  assign load = pick_valid_i && (!cur_valid_q || (issue && cur_last));
  assign pick_ready_o = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_q         <= '0;
      cur_blocked_q <= 1'b0;
      beat_q        <= '0;
    end else if (load) begin
      cur_valid_q   <= 1'b1;
      cur_q         <= pick_i;
      cur_blocked_q <= pick_blocked;
      beat_q        <= '0;
    end else if (issue) begin
      cur_valid_q <= !cur_last;
      beat_q      <= beat_q + 1'b1;
    end
  end

  assign read_enable = issue && !cur_single;
  assign read_addr = cur_q.base + ParkW'(beat_q);

  assign cur_func = cur_q.req.user[FUNC_W-1:0];
  assign cur_page = (cur_q.xlat.needed && cur_q.xlat.ok) ? cur_q.xlat.page :
      cur_q.req.addr[AXI_ADDR_W-1:PAGE_SHIFT];

  always_comb begin
    ctx_d = '0;
    ctx_d.entry = cur_q.entry;
    ctx_d.func = cur_func;
    ctx_d.vc = cur_q.vc;
    ctx_d.ro = cur_q.req.user[9];
    ctx_d.line = {cur_page, cur_q.req.addr[11:7] + beat_q};
    ctx_d.first = beat_q == '0;
    ctx_d.last = cur_last;
    ctx_d.blocked = cur_blocked_q;
    ctx_d.bad_shape = cur_q.bad_shape;
    ctx_d.xlat = '{valid: cur_q.xlat.needed && cur_q.xlat.ok, epoch: cur_q.xlat.epoch};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      ctx_read_q  <= 1'b0;
      ctx_q       <= '0;
    end else begin
      ctx_valid_q <= issue;
      ctx_read_q  <= read_enable;
      if (issue) begin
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

  `FDL_ASSERT(OutRoom, ctx_valid_q |-> out_ready_unused)
  `FDL_ASSERT(BeatHeld, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `FDL_ASSERT(LinkLostFails, load && pick_i.link_lost |=> cur_blocked_q)
  `FDL_ASSERT(BadShapeReadsNothing, cur_valid_q && cur_q.bad_shape |-> !read_enable)
  `FDL_ASSERT(FullBurstOnly, issue && !cur_single |-> cur_q.req.len[7:5] == '0)
  `FDL_ASSERT_KNOWN(PickReadyKnown, pick_ready_o)
  `FDL_COVER(BlockedPick, load && pick_blocked)

endmodule
