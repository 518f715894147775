// Unit test of fdl_ram_1r1w against an array model, in flops or, with FDL_MACROS, in macros

module tb_fdl_ram_1r1w;

  localparam int unsigned NumConfigs = 4;
  localparam int unsigned Widths[NumConfigs] = '{300, 100, 64, 16};
  localparam int unsigned Depths[NumConfigs] = '{600, 64, 128, 64};
  localparam int unsigned Cycles = 20000;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned MinChecks = 3000;
  localparam int unsigned MinCollisions = 200;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors[NumConfigs];
  int unsigned checks[NumConfigs];
  int unsigned collisions[NumConfigs];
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

    logic we;
    logic [AddrWidth-1:0] waddr;
    logic [Width-1:0] wdata;
    logic re;
    logic [AddrWidth-1:0] raddr;
    logic [Width-1:0] rdata;
    logic [Width-1:0] model[Depth];
    bit written[Depth];
    logic [Width-1:0] expected;
    bit expected_known = 1'b0;
    int unsigned write_percent = 50;
    int unsigned read_percent = 50;

    fdl_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) dut (
        .clk_i(clk),
        .we_i(we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i(re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

`ifdef FDL_MACROS
    // Tiling into 128x64 register files
    if (Width * Depth > 4096) begin : gen_tiling_check
      initial begin
        if (dut.gen_macros.Rows != (Depth + 127) / 128 || dut.gen_macros.Cols != (Width + 63) / 64)
        begin
          $error("%0dx%0d: tiled as %0dx%0d", Depth, Width, dut.gen_macros.Rows,
                 dut.gen_macros.Cols);
          errors[config_index]++;
        end
      end
    end
`endif

    // Stimulus, changed away from the sampling edge. A quarter of the reads go to the word
    // being written.
    always @(negedge clk) begin
      if (cycle % PhaseCycles == 0) begin
        write_percent = (cycle < PhaseCycles) ? 95 : 20 + 35 * ($urandom % 3);
        read_percent  = 20 + 35 * ($urandom % 3);
      end
      we = ($urandom % 100) < write_percent;
      re = ($urandom % 100) < read_percent;
      waddr = AddrWidth'($urandom % Depth);
      raddr = ($urandom % 4 == 0) ? waddr : AddrWidth'($urandom % Depth);
      for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
        wdata = (wdata << 32) | Width'($urandom);
      end
    end

    // Model and checks. Read data is defined only in the cycle after the read.
    always @(posedge clk) begin
      if (expected_known) begin
        checks[config_index]++;
        if (rdata !== expected) begin
          $error("%0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
          errors[config_index]++;
        end
      end
      expected_known = 1'b0;
      if (re) begin
        expected = model[raddr];
        expected_known = written[raddr];
        if (we && waddr == raddr && written[raddr]) begin
          collisions[config_index]++;
        end
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
  end

  // Summary
  initial begin
    int unsigned total_errors;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_fdl_ram_1r1w";
    end
    wait (cycle == Cycles);
    total_errors = 0;
    for (int index = 0; index < NumConfigs; index++) begin
      $display("%0dx%0d: %0d checks, %0d reads of the word being written", Depths[index],
               Widths[index], checks[index], collisions[index]);
      if (checks[index] < MinChecks || collisions[index] < MinCollisions) begin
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
