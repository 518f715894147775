// Parking store space: block reservations, the free list and each write's chain of blocks
//
// An AW reserves the blocks its burst needs, overall and against its function's
// limit, and the beats take real blocks from the free list as they arrive. Each
// block names the next one of its write, so the reader follows the chain from the
// write's first block and hands every block back once it has read it.

`include "fdl_assert.svh"

module fdl_dma_park_lines (
    input logic clk_i,
    input logic rst_ni,

    // Reservation of an accepted AW
    input logic                                                    reserve_i,
    input logic [                             fdl_pkg::FUNC_W-1:0] reserve_func_i,
    input logic [$clog2(fdl_dma_pkg::DMA_PARK_BURST_BLOCKS+1)-1:0] reserve_blocks_i,

    // Room for a whole burst, overall and within each function's limit
    output logic                          room_o,
    output logic [2**fdl_pkg::FUNC_W-1:0] func_room_o,

    // W beat as taken, and its registered parking write one cycle later
    input  logic                                           fill_i,
    input  logic [           fdl_dma_pkg::DMA_ENTRY_W-1:0] fill_entry_i,
    input  logic [                                    4:0] fill_beat_i,
    output logic                                           park_we_o,
    output logic [$clog2(fdl_dma_pkg::DMA_PARK_LINES)-1:0] park_waddr_o,

    // First block of a write, for the pick
    input  logic [fdl_dma_pkg::DMA_ENTRY_W-1:0] first_entry_i,
    output logic [fdl_dma_pkg::DMA_BLOCK_W-1:0] first_block_o,

    // Chain walk and release by the reader
    input  logic [fdl_dma_pkg::DMA_BLOCK_W-1:0] link_block_i,
    output logic [fdl_dma_pkg::DMA_BLOCK_W-1:0] link_next_o,
    input  logic                                release_i,
    input  logic [fdl_dma_pkg::DMA_BLOCK_W-1:0] release_block_i,
    input  logic [         fdl_pkg::FUNC_W-1:0] release_func_i
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned Blocks = DMA_PARK_BLOCKS;
  localparam int unsigned BlockW = DMA_BLOCK_W;
  localparam int unsigned CountW = $clog2(Blocks + 1);
  localparam int unsigned Funcs = 2 ** FUNC_W;
  localparam int unsigned FuncCountW = $clog2(DMA_WRITE_FUNC_BLOCKS + 1);
  localparam int unsigned ParkW = $clog2(DMA_PARK_LINES);
  localparam int unsigned LineInBlockW = $clog2(DMA_PARK_BLOCK_LINES);

  //--------------------------------------------------------------------------
  // Reservations

  logic [CountW-1:0] reserved_q, reserved_d;
  logic [FuncCountW-1:0] func_blocks_q[Funcs];
  logic [FuncCountW-1:0] func_blocks_d[Funcs];
  logic room_q;
  logic [Funcs-1:0] func_room_q;
  logic [CountW-1:0] reserved_kept, reserved_added;
  logic room_kept, room_added;
  logic [Funcs-1:0] func_room_kept, func_room_added;

  // The reservation comes late in the cycle, so each count and room bit is worked out
  // with and without it, and it only selects
  always_comb begin
    reserved_kept = reserved_q - CountW'(release_i);
    reserved_added = reserved_kept + CountW'(reserve_blocks_i);
    reserved_d = reserve_i ? reserved_added : reserved_kept;
    room_kept = reserved_kept <= CountW'(Blocks - DMA_PARK_BURST_BLOCKS);
    room_added = reserved_added <= CountW'(Blocks - DMA_PARK_BURST_BLOCKS);
    for (int f = 0; f < Funcs; f++) begin
      logic [FuncCountW-1:0] kept, added;
      kept = func_blocks_q[f] - FuncCountW'(release_i && release_func_i == FUNC_W'(f));
      added = kept + FuncCountW'(reserve_blocks_i);
      func_blocks_d[f] = reserve_i && reserve_func_i == FUNC_W'(f) ? added : kept;
      func_room_kept[f] = kept <= FuncCountW'(DMA_WRITE_FUNC_BLOCKS - DMA_PARK_BURST_BLOCKS);
      func_room_added[f] = added <= FuncCountW'(DMA_WRITE_FUNC_BLOCKS - DMA_PARK_BURST_BLOCKS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q    <= '0;
      func_blocks_q <= '{default: '0};
      room_q        <= 1'b0;
      func_room_q   <= '0;
    end else begin
      reserved_q    <= reserved_d;
      func_blocks_q <= func_blocks_d;
      room_q        <= reserve_i ? room_added : room_kept;
      for (int f = 0; f < Funcs; f++) begin
        func_room_q[f] <= reserve_i && reserve_func_i == FUNC_W'(f) ? func_room_added[f] :
            func_room_kept[f];
      end
    end
  end

  assign room_o = room_q;
  assign func_room_o = func_room_q;

  //--------------------------------------------------------------------------
  // Free list

  // After reset the counter hands out every block once, so the FIFO needs no
  // filling before the first AW
  logic [CountW-1:0] fresh_q;
  logic take;
  logic [BlockW-1:0] taken_block;
  logic free_valid;
  logic free_push_ready;
  logic [BlockW-1:0] free_head;
  logic [CountW-1:0] free_count_unused;
  logic fresh_left;

  assign fresh_left = fresh_q != CountW'(Blocks);
  assign take = fill_i && fill_beat_i[LineInBlockW-1:0] == '0;
  assign taken_block = fresh_left ? BlockW'(fresh_q) : free_head;

  fdl_fifo #(
      .WIDTH(BlockW),
      .DEPTH(Blocks)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (release_i),
      .in_ready_o (free_push_ready),
      .in_data_i  (release_block_i),
      .out_valid_o(free_valid),
      .out_ready_i(take && !fresh_left),
      .out_data_o (free_head),
      .count_o    (free_count_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (take && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  //--------------------------------------------------------------------------
  // Chains and parking writes

  logic [BlockW-1:0] fill_block_q;
  logic [BlockW-1:0] link_q[Blocks];
  logic [BlockW-1:0] first_q[DMA_WRITE_ENTRIES];
  logic [BlockW-1:0] beat_block;
  logic park_we_q;
  logic [ParkW-1:0] park_waddr_q;

  assign beat_block = take ? taken_block : fill_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_block_q <= '0;
      link_q       <= '{default: '0};
      first_q      <= '{default: '0};
      park_we_q    <= 1'b0;
      park_waddr_q <= '0;
    end else begin
      park_we_q <= fill_i;
      if (fill_i) begin
        park_waddr_q <= {beat_block, fill_beat_i[LineInBlockW-1:0]};
      end
      if (take) begin
        fill_block_q <= taken_block;
        if (fill_beat_i == '0) begin
          first_q[fill_entry_i] <= taken_block;
        end else begin
          link_q[fill_block_q] <= taken_block;
        end
      end
    end
  end

  assign park_we_o = park_we_q;
  assign park_waddr_o = park_waddr_q;
  assign first_block_o = first_q[first_entry_i];
  assign link_next_o = link_q[link_block_i];

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(TakeFromReserved, take |-> fresh_left || free_valid)
  `FDL_ASSERT(ReleaseRoom, release_i |-> free_push_ready)
  `FDL_ASSERT(ReservedInRange, reserved_q <= CountW'(Blocks))
  `FDL_ASSERT(ReleaseReserved,
              release_i |-> reserved_q != '0 && func_blocks_q[release_func_i] != '0)
  `FDL_ASSERT(FuncLimit, reserve_i |-> func_room_q[reserve_func_i] && room_q)
  `FDL_COVER(FuncAtLimit, !func_room_q[reserve_func_i])
  `FDL_COVER(FreeListUsed, take && !fresh_left)

endmodule
