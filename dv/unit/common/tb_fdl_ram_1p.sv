// Unit test of fdl_ram_1p against an array model, in flops or, with FDL_MACROS, in macros

module tb_fdl_ram_1p;

  localparam int unsigned NumConfigs = 6;
  localparam int unsigned Widths[NumConfigs] = '{300, 600, 1900, 20, 64, 16};
  localparam int unsigned Depths[NumConfigs] = '{600, 512, 256, 5000, 128, 64};
  localparam int unsigned Cycles = 20000;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned MinChecks = 2000;

  // Macro shapes as words, bits and LEF size in um
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeWords[NumShapes] = '{256, 128, 2048};
  localparam int unsigned ShapeBits[NumShapes] = '{256, 64, 39};
  localparam real ShapeWidth[NumShapes] = '{33.25, 16.72, 20.33};
  localparam real ShapeHeight[NumShapes] = '{84.0, 21.6, 166.6};
  localparam real Halo = 2.0;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors[NumConfigs];
  int unsigned checks[NumConfigs];
  string test_name;

  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  for (genvar config_index = 0; config_index < NumConfigs; config_index++) begin : gen_config
    localparam int unsigned Width = Widths[config_index];
    localparam int unsigned Depth = Depths[config_index];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic req;
    logic we;
    logic [AddrWidth-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;
    logic [Width-1:0] model[Depth];
    bit written[Depth];
    logic [Width-1:0] expected;
    bit expected_known = 1'b0;
    int unsigned req_percent = 50;
    int unsigned write_percent = 50;

    fdl_ram_1p #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) dut (
        .clk_i(clk),
        .req_i(req),
        .we_i(we),
        .addr_i(addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

`ifdef FDL_MACROS
    // Tiling choice, recomputed here from the macro footprints
    if (Width * Depth > 4096) begin : gen_tiling_check
      initial begin
        int  best;
        real best_area;
        int  best_count;
        best = -1;
        best_area = 0.0;
        best_count = 0;
        for (int shape = 0; shape < NumShapes; shape++) begin
          int  count;
          real area;
          count = ((Depth + ShapeWords[shape] - 1) / ShapeWords[shape]) *
              ((Width + ShapeBits[shape] - 1) / ShapeBits[shape]);
          area = count * (ShapeWidth[shape] + 2 * Halo) * (ShapeHeight[shape] + 2 * Halo);
          if (best < 0 || area < best_area || (area == best_area && count < best_count)) begin
            best = shape;
            best_area = area;
            best_count = count;
          end
        end
        $display("%0dx%0d: %0d macros of %0dx%0d", Depth, Width, best_count, ShapeWords[best],
                 ShapeBits[best]);
        if (dut.gen_macros.TileWords != ShapeWords[best] ||
            dut.gen_macros.TileBits != ShapeBits[best] ||
            dut.gen_macros.Rows * dut.gen_macros.Cols != best_count) begin
          $error("%0dx%0d: tiled as %0dx%0d macros of %0dx%0d", Depth, Width, dut.gen_macros.Rows,
                 dut.gen_macros.Cols, dut.gen_macros.TileWords, dut.gen_macros.TileBits);
          errors[config_index]++;
        end
      end
    end
`endif

    // Stimulus, changed away from the sampling edge. Half of the addresses come from the
    // ends of the array and of the first macro row.
    always @(negedge clk) begin
      if (cycle % PhaseCycles == 0) begin
        req_percent   = 30 + 35 * ($urandom % 3);
        write_percent = (cycle < PhaseCycles) ? 90 : 10 + 40 * ($urandom % 3);
      end
      req = ($urandom % 100) < req_percent;
      we  = ($urandom % 100) < write_percent;
      case ($urandom % 8)
        0: addr = '0;
        1: addr = AddrWidth'(Depth - 1);
        2: addr = AddrWidth'(127);
        3: addr = AddrWidth'(128 % Depth);
        default: addr = AddrWidth'($urandom % Depth);
      endcase
      for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
        wdata = (wdata << 32) | Width'($urandom);
      end
    end

    // Model and checks. The output must show the last word read, whatever happened since.
    always @(posedge clk) begin
      if (expected_known) begin
        checks[config_index]++;
        if (rdata !== expected) begin
          $error("%0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
          errors[config_index]++;
        end
      end
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      if (req && !we) begin
        expected = model[addr];
        expected_known = written[addr];
      end
    end
  end

  // Summary
  initial begin
    int unsigned total_errors;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_fdl_ram_1p";
    end
    wait (cycle == Cycles);
    total_errors = 0;
    for (int index = 0; index < NumConfigs; index++) begin
      $display("%0dx%0d: %0d checks", Depths[index], Widths[index], checks[index]);
      if (checks[index] < MinChecks) begin
        $error("%0dx%0d: too few checks to judge", Depths[index], Widths[index]);
        total_errors++;
      end
      total_errors += errors[index];
    end
    if (total_errors == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s with %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule
