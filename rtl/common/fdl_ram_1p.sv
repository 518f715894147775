// One-port RAM wrapper
//
// Every cycle takes one read or one write. Read data appears the cycle after the read
// request and is held until the next read. With FDL_MACROS defined, an array of more than
// 4096 bits is built from the platform's one-port SRAM macros, tiled by columns of data
// bits and rows of words; smaller arrays and every other build use flops.

`include "fdl_assert.svh"

module fdl_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam longint unsigned MacroThresholdBits = 4096;

  // Macro shapes, as words and bits
  localparam int unsigned Kind256x256 = 0;
  localparam int unsigned Kind128x64 = 1;
  localparam int unsigned Kind2048x39 = 2;
  localparam int unsigned NumKinds = Kind2048x39 + 1;

  function automatic int unsigned kind_words(int unsigned kind);
    case (kind)
      Kind256x256: return 256;
      Kind128x64: return 128;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned kind_bits(int unsigned kind);
    case (kind)
      Kind256x256: return 256;
      Kind128x64: return 64;
      default: return 39;
    endcase
  endfunction

  // Footprint with a 2 um halo on every side, in units of 0.01 um2
  function automatic longint unsigned kind_area(int unsigned kind);
    case (kind)
      Kind256x256: return 327800;
      Kind128x64: return 53043;
      default: return 415070;
    endcase
  endfunction

  function automatic int unsigned kind_rows(int unsigned kind);
    return (DEPTH + kind_words(kind) - 1) / kind_words(kind);
  endfunction

  function automatic int unsigned kind_cols(int unsigned kind);
    return (WIDTH + kind_bits(kind) - 1) / kind_bits(kind);
  endfunction

  // Pick the shape with the least placed area, then the one with the fewest macros
  function automatic int unsigned best_kind();
    int unsigned best;
    longint unsigned best_area;
    int unsigned best_count;
    best = 0;
    best_count = kind_rows(0) * kind_cols(0);
    best_area = best_count * kind_area(0);
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      longint unsigned area;
      int unsigned count;
      count = kind_rows(kind) * kind_cols(kind);
      area  = count * kind_area(kind);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best = kind;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (DEPTH < 2) begin : gen_depth_check
    $error("fdl_ram_1p: DEPTH must be at least 2");
  end

`ifdef FDL_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && (longint'(WIDTH) * DEPTH > MacroThresholdBits);

  if (UseMacros) begin : gen_macros
    localparam int unsigned Kind = best_kind();
    localparam int unsigned TileWords = kind_words(Kind);
    localparam int unsigned TileBits = kind_bits(Kind);
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned Rows = kind_rows(Kind);
    localparam int unsigned Cols = kind_cols(Kind);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*TileBits-1:0] write_data;
    logic [Cols*TileBits-1:0] tile_data[2**RowWidth];
    logic [Cols*TileBits-1:0] read_data;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic read_pending_q;
    logic [WIDTH-1:0] rdata_hold_q;
    logic unused_read_bits;

    assign write_data = (Cols * TileBits)'(wdata_i);

    if (Rows > 1) begin : gen_rows
      assign tile_addr = addr_i[TileAddrWidth-1:0];
      assign row = RowWidth'(addr_i[AddrWidth-1:TileAddrWidth]);
    end else begin : gen_single_row
      assign tile_addr = TileAddrWidth'(addr_i);
      assign row = '0;
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic tile_enable;

      assign tile_enable = req_i && (row == RowWidth'(row_index));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        if (Kind == Kind256x256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk(clk_i),
              .ce_in(tile_enable),
              .we_in(we_i),
              .addr_in(tile_addr),
              .wd_in(write_data[col*TileBits+:TileBits]),
              .rd_out(tile_data[row_index][col*TileBits+:TileBits])
          );
        end else if (Kind == Kind128x64) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk(clk_i),
              .ce_in(tile_enable),
              .we_in(we_i),
              .addr_in(tile_addr),
              .wd_in(write_data[col*TileBits+:TileBits]),
              .rd_out(tile_data[row_index][col*TileBits+:TileBits])
          );
        end else begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk_i),
              .ce_in(tile_enable),
              .we_in(we_i),
              .addr_in(tile_addr),
              .wd_in(write_data[col*TileBits+:TileBits]),
              .rd_out(tile_data[row_index][col*TileBits+:TileBits])
          );
        end
      end
    end

    // Unused entries of the row mux read as zero
    for (genvar row_index = Rows; row_index < 2 ** RowWidth; row_index++) begin : gen_unused_row
      assign tile_data[row_index] = '0;
    end

    // The macro output changes on a write and is undefined after an idle cycle, so the
    // word read last is kept in rdata_hold_q. read_pending_q needs no reset because
    // rdata_o is undefined until the first read anyway.
    always_ff @(posedge clk_i) begin
      read_pending_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
      if (read_pending_q) begin
        rdata_hold_q <= read_data[WIDTH-1:0];
      end
    end

    assign read_data = tile_data[read_row_q];
    assign rdata_o = read_pending_q ? read_data[WIDTH-1:0] : rdata_hold_q;
    assign unused_read_bits = ^read_data;

  end else begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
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

  `FDL_ASSERT_CLK(AddrInRange, req_i |-> int'(addr_i) < DEPTH, clk_i, checks_armed)
  `FDL_ASSERT_CLK(WriteEnableKnown, req_i |-> !$isunknown(we_i), clk_i, checks_armed)

endmodule
