// RAM wrapper with one write and one read port
//
// A write and a read can both happen every cycle. Read data appears the cycle after re_i
// and is defined only in that cycle. A read of the address written in the same cycle returns
// the old word. With FDL_MACROS defined, an array of more than 4096 bits is built from the
// platform's fakeregfile_128x64 register file; smaller arrays and every other build use flops.

`include "fdl_assert.svh"

module fdl_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam longint unsigned MacroThresholdBits = 4096;
  localparam int unsigned TileWords = 128;
  localparam int unsigned TileBits = 64;

  if (DEPTH < 2) begin : gen_depth_check
    $error("fdl_ram_1r1w: DEPTH must be at least 2");
  end

`ifdef FDL_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && (longint'(WIDTH) * DEPTH > MacroThresholdBits);

  if (UseMacros) begin : gen_macros
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned Rows = (DEPTH + TileWords - 1) / TileWords;
    localparam int unsigned Cols = (WIDTH + TileBits - 1) / TileBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*TileBits-1:0] write_data;
    logic [Cols*TileBits-1:0] tile_data[2**RowWidth];
    logic [Cols*TileBits-1:0] read_data;
    logic [TileAddrWidth-1:0] write_tile_addr;
    logic [TileAddrWidth-1:0] read_tile_addr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic unused_read_bits;

    assign write_data = (Cols * TileBits)'(wdata_i);

    if (Rows > 1) begin : gen_rows
      assign write_tile_addr = waddr_i[TileAddrWidth-1:0];
      assign read_tile_addr = raddr_i[TileAddrWidth-1:0];
      assign write_row = RowWidth'(waddr_i[AddrWidth-1:TileAddrWidth]);
      assign read_row = RowWidth'(raddr_i[AddrWidth-1:TileAddrWidth]);
    end else begin : gen_single_row
      assign write_tile_addr = TileAddrWidth'(waddr_i);
      assign read_tile_addr = TileAddrWidth'(raddr_i);
      assign write_row = '0;
      assign read_row = '0;
    end

    // The write mask is tied high because the wrapper writes whole words
    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_row == RowWidth'(row_index));
      assign read_enable  = re_i && (read_row == RowWidth'(row_index));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        fakeregfile_128x64 u_macro (
            .wclk(clk_i),
            .wen_in(write_enable),
            .waddr_in(write_tile_addr),
            .wdata_in(write_data[col*TileBits+:TileBits]),
            .wmask_in({TileBits{1'b1}}),
            .rclk(clk_i),
            .ren_in(read_enable),
            .raddr_in(read_tile_addr),
            .rdata_out(tile_data[row_index][col*TileBits+:TileBits])
        );
      end
    end

    // Unused entries of the row mux read as zero
    for (genvar row_index = Rows; row_index < 2 ** RowWidth; row_index++) begin : gen_unused_row
      assign tile_data[row_index] = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign read_data = tile_data[read_row_q];
    assign rdata_o = read_data[WIDTH-1:0];
    assign unused_read_bits = ^read_data;

  end else begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // The wrapper has no reset. Its checks start at the second clock edge, by which time a
  // reset of the logic driving it has taken effect even if rst_ni was low from time zero.
`ifndef SYNTHESIS
  logic checks_armed;

  initial begin
    checks_armed = 1'b0;
    repeat (2) @(posedge clk_i);
    checks_armed = 1'b1;
  end
`endif

  `FDL_ASSERT_CLK(WriteAddrInRange, we_i |-> int'(waddr_i) < DEPTH, clk_i, checks_armed)
  `FDL_ASSERT_CLK(ReadAddrInRange, re_i |-> int'(raddr_i) < DEPTH, clk_i, checks_armed)

endmodule
