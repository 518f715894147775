// Unit test of fdl_fifo against a queue model at several depths, with and without a
// registered head

module tb_fdl_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned NumConfigs = 8;
  localparam int unsigned Depths[NumConfigs] = '{1, 2, 3, 5, 8, 2, 3, 8};
  localparam bit RegisteredHeads[NumConfigs] = '{0, 0, 0, 0, 0, 1, 1, 1};
  localparam int unsigned Cycles = 40000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned MinTransfers = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors[NumConfigs];
  int unsigned transfers[NumConfigs];
  int unsigned full_seen[NumConfigs];
  int unsigned flushes[NumConfigs];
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

  for (genvar config_index = 0; config_index < NumConfigs; config_index++) begin : gen_config
    localparam int unsigned Depth = Depths[config_index];
    localparam bit RegisteredHead = RegisteredHeads[config_index];

    logic flush;
    logic in_valid;
    logic in_ready;
    logic [Width-1:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [Width-1:0] out_data;
    bit just_reset = 1'b1;
    bit first_edge = 1'b1;
    logic [$clog2(Depth+1)-1:0] count;
    logic [Width-1:0] model[$];
    int unsigned push_percent = 50;
    int unsigned pop_percent = 50;

    fdl_fifo #(
        .WIDTH          (Width),
        .DEPTH          (Depth),
        .REGISTERED_HEAD(RegisteredHead)
    ) dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .flush_i(flush),
        .in_valid_i(in_valid),
        .in_ready_o(in_ready),
        .in_data_i(in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o(out_data),
        .count_o(count)
    );

    // Stimulus, changed away from the sampling edge
    always @(negedge clk) begin
      if (cycle % PhaseCycles == 0) begin
        push_percent = 10 + 30 * ($urandom % 4);
        pop_percent  = 10 + 30 * ($urandom % 4);
      end
      in_valid = ($urandom % 100) < push_percent;
      in_data = Width'($urandom);
      out_ready = ($urandom % 100) < pop_percent;
      flush = ($urandom % 300) == 0;
    end

    // Model and checks
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
        just_reset = 1'b1;
        // Reset is low from time zero, so the flops only see it at the first edge
        if (in_ready && !first_edge) begin
          $error("depth %0d: in_ready high in reset", Depth);
          errors[config_index]++;
        end
        first_edge = 1'b0;
      end else begin
        first_edge = 1'b0;
        if (out_valid != (model.size() != 0)) begin
          $error("depth %0d: out_valid %0b with %0d words in the model", Depth, out_valid,
                 model.size());
          errors[config_index]++;
        end
        // Ready rises in the second cycle after reset
        if (in_ready != (!just_reset && model.size() < Depth)) begin
          $error("depth %0d: in_ready %0b with %0d words in the model", Depth, in_ready,
                 model.size());
          errors[config_index]++;
        end
        if (int'(count) != model.size()) begin
          $error("depth %0d: count %0d, model %0d", Depth, count, model.size());
          errors[config_index]++;
        end
        if (model.size() != 0 && out_valid && out_data != model[0]) begin
          $error("depth %0d: head %h, expected %h", Depth, out_data, model[0]);
          errors[config_index]++;
        end
        if (model.size() == Depth) begin
          full_seen[config_index]++;
        end

        if (out_valid && out_ready && model.size() != 0) begin
          void'(model.pop_front());
          transfers[config_index]++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
        if (flush) begin
          model.delete();
          flushes[config_index]++;
        end
        just_reset = 1'b0;
      end
    end
  end

  // Summary
  initial begin
    int unsigned total_errors;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_fdl_fifo";
    end
    wait (cycle == Cycles);
    total_errors = 0;
    for (int index = 0; index < NumConfigs; index++) begin
      $display("depth %0d, registered head %0b: %0d transfers, %0d cycles full, %0d flushes",
               Depths[index], RegisteredHeads[index], transfers[index], full_seen[index],
               flushes[index]);
      if (transfers[index] < MinTransfers || full_seen[index] == 0 || flushes[index] == 0) begin
        $error("depth %0d: too little traffic to judge", Depths[index]);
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
