// Unit test of fdl_sync against a delay-line model

module tb_fdl_sync;

  localparam int unsigned Cycles = 5000;
  localparam int unsigned ResetCycle = Cycles / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name;

  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // Reset at the start and once in mid-traffic
  initial begin
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (cycle == ResetCycle);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // One synchronizer per shape, each checked against its own delay line
  task automatic check(input string name, input logic [31:0] actual, input logic [31:0] expected);
    checks++;
    if (actual !== expected) begin
      $error("%s: q %h, expected %h", name, actual, expected);
      errors++;
    end
  endtask

  logic [0:0] narrow_d;
  logic [0:0] narrow_q;
  logic [0:0] narrow_history[2];
  logic [7:0] wide_d;
  logic [7:0] wide_q;
  logic [7:0] wide_history  [3];
  logic [4:0] deep_d;
  logic [4:0] deep_q;
  logic [4:0] deep_history  [5];

  fdl_sync u_narrow (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d_i(narrow_d),
      .q_o(narrow_q)
  );

  fdl_sync #(
      .WIDTH(8),
      .STAGES(3),
      .RESET_VALUE(8'ha5)
  ) u_wide (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d_i(wide_d),
      .q_o(wide_q)
  );

  fdl_sync #(
      .WIDTH(5),
      .STAGES(5),
      .RESET_VALUE(5'h1b)
  ) u_deep (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d_i(deep_d),
      .q_o(deep_q)
  );

  always @(negedge clk) begin
    narrow_d = 1'($urandom);
    wide_d   = 8'($urandom);
    deep_d   = 5'($urandom);
  end

  // The output is checked in reset only once a reset edge or a reset clock edge has passed,
  // because rst_n already starts low at time zero.
  logic reset_applied = 1'b0;

  always @(negedge rst_n) begin
    reset_applied = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_applied) begin
        check("narrow", 32'(narrow_q), 32'(1'b0));
        check("wide", 32'(wide_q), 32'(8'ha5));
        check("deep", 32'(deep_q), 32'(5'h1b));
      end
      reset_applied  = 1'b1;
      narrow_history = '{default: 1'b0};
      wide_history   = '{default: 8'ha5};
      deep_history   = '{default: 5'h1b};
    end else begin
      check("narrow", 32'(narrow_q), 32'(narrow_history[1]));
      check("wide", 32'(wide_q), 32'(wide_history[2]));
      check("deep", 32'(deep_q), 32'(deep_history[4]));
      narrow_history[1] = narrow_history[0];
      narrow_history[0] = narrow_d;
      for (int stage = 2; stage > 0; stage--) begin
        wide_history[stage] = wide_history[stage-1];
      end
      wide_history[0] = wide_d;
      for (int stage = 4; stage > 0; stage--) begin
        deep_history[stage] = deep_history[stage-1];
      end
      deep_history[0] = deep_d;
    end
  end

  // Summary
  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_fdl_sync";
    end
    wait (cycle == Cycles);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 3 * (Cycles - 100)) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s", test_name);
    end
    $finish;
  end

endmodule
