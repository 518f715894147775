// Unit test of fdl_rr_arb against a pointer-based round-robin model

module tb_fdl_rr_arb;

  localparam int unsigned NumConfigs = 8;
  localparam int unsigned Sizes[NumConfigs] = '{2, 3, 7, 16, 128, 128, 16, 12};
  // Requesters per group of the two-level search, 0 for one search
  localparam int unsigned GroupSizes[NumConfigs] = '{0, 0, 0, 0, 0, 8, 4, 3};
  localparam int unsigned Cycles = 30000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned PhaseCycles = 300;
  localparam int unsigned MinGrants = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors[NumConfigs];
  int unsigned grants[NumConfigs];
  int unsigned wrapped_grants[NumConfigs];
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
    localparam int unsigned Size = Sizes[config_index];
    localparam int unsigned Group = GroupSizes[config_index];

    logic [Size-1:0] req;
    logic advance;
    logic [Size-1:0] gnt;
    logic [$clog2(Size)-1:0] gnt_idx;
    logic gnt_valid;
    int unsigned pointer;
    int unsigned req_percent = 50;
    int unsigned advance_percent = 50;

    fdl_rr_arb #(
        .N    (Size),
        .GROUP(Group)
    ) dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .req_i(req),
        .advance_i(advance),
        .gnt_o(gnt),
        .gnt_idx_o(gnt_idx),
        .gnt_valid_o(gnt_valid)
    );

    // Stimulus, changed away from the sampling edge
    always @(negedge clk) begin
      if (cycle % PhaseCycles == 0) begin
        req_percent = 1 + 33 * ($urandom % 4);
        advance_percent = 20 + 40 * ($urandom % 3);
      end
      for (int unsigned index = 0; index < Size; index++) begin
        req[index] = ($urandom % 100) < req_percent;
      end
      advance = ($urandom % 100) < advance_percent;
    end

    // Model and checks
    always @(posedge clk) begin
      int expected;
      if (!rst_n) begin
        pointer = 0;
      end else begin
        expected = -1;
        for (int unsigned offset = 0; offset < Size; offset++) begin
          int unsigned index;
          index = (pointer + offset) % Size;
          if (req[index] && expected < 0) begin
            expected = int'(index);
          end
        end

        if (gnt_valid != (expected >= 0)) begin
          $error("N=%0d GROUP=%0d: gnt_valid %0b, expected %0b", Size, Group, gnt_valid,
                 expected >= 0);
          errors[config_index]++;
        end else if (expected >= 0) begin
          if (gnt != Size'(1) << expected || int'(gnt_idx) != expected) begin
            $error("N=%0d GROUP=%0d: granted %0d (%h), expected %0d, pointer %0d, req %h", Size,
                   Group, gnt_idx, gnt, expected, pointer, req);
            errors[config_index]++;
          end
          if (advance) begin
            grants[config_index]++;
            if (expected < int'(pointer)) begin
              wrapped_grants[config_index]++;
            end
            pointer = (int'(expected) + 1) % Size;
          end
        end else if (gnt != '0) begin
          $error("N=%0d GROUP=%0d: grant %h without requests", Size, Group, gnt);
          errors[config_index]++;
        end
      end
    end
  end

  // Summary
  initial begin
    int unsigned total_errors;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_fdl_rr_arb";
    end
    wait (cycle == Cycles);
    total_errors = 0;
    for (int index = 0; index < NumConfigs; index++) begin
      $display("N=%0d GROUP=%0d: %0d grants, %0d past the last requester", Sizes[index],
               GroupSizes[index], grants[index], wrapped_grants[index]);
      if (grants[index] < MinGrants || wrapped_grants[index] == 0) begin
        $error("N=%0d GROUP=%0d: too few grants to judge", Sizes[index], GroupSizes[index]);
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
