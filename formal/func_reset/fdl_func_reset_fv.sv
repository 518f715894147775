// Function reset progress: a reset ends within a bound once the units stop being busy
//
// Configuration requests, completion backpressure, flit boundaries and busy vectors are
// free, except that the units drop a function's busy bit within BusyBound cycles of the
// latest start of its reset. We count each reset's age from that start and check that it
// ends before the age passes the bound, and well inside the completion timeout plus 512.

module fdl_func_reset_fv
  import fdl_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           cfg_valid_i,
    input rx_beat_t       cfg_i,
    input logic           misc_ready_i,
    input logic           flit_boundary_i,
    input logic     [3:0] busy_i,
    input logic     [5:0] pf_bar_log2_i,
    input logic     [5:0] vf_bar_log2_i
);

  localparam int unsigned NumFunctions = 4;
  localparam int unsigned BusyBound = 40;
  localparam int unsigned MinResetCycles = 16;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned AgeW = 8;

  // The reset must end by the later of the minimum time and the quiet time after busy
  localparam int unsigned ProgressBound =
      (BusyBound + QuietCycles > MinResetCycles) ? BusyBound + QuietCycles : MinResetCycles;
  // Smallest completion timeout, 2^10 cycles, plus the reset allowance
  localparam int unsigned SpecBound = 1024 + 512;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  logic cfg_ready;
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  bar_cfg_t bar_cfg;
  cto_code_t cto_code[NumFunctions];
  func_vec_t func_in_reset;
  err_event_t err;
  logic [NumFunctions-1:0] in_reset;

  assign in_reset = func_in_reset[NumFunctions-1:0];

  // Age of each reset since its latest start. A start while in reset restarts the
  // design's timers and cannot be seen at the ports, so we take the start from inside.
  logic [NumFunctions-1:0] in_reset_q;
  logic [AgeW-1:0] age_q[NumFunctions];
  logic [NumFunctions-1:0] start;

  assign start = u_dut.start_reset[NumFunctions-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '0;
      age_q <= '{default: '0};
    end else begin
      in_reset_q <= in_reset;
      for (int func = 0; func < NumFunctions; func++) begin
        if (start[func]) begin
          age_q[func] <= '0;
        end else if (in_reset[func] && age_q[func] != '1) begin
          age_q[func] <= age_q[func] + 1'b1;
        end
      end
    end
  end

  // Units drop busy within the bound
  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      if (in_reset[func] && int'(age_q[func]) >= BusyBound) begin
        assume (!busy_i[func]);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        assert (!in_reset[func] || int'(age_q[func]) <= ProgressBound);
        assert (!in_reset[func] || int'(age_q[func]) < SpecBound);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (in_reset_q[0] && !in_reset[0] && int'(age_q[0]) == ProgressBound);
      cover (in_reset_q[1] && !in_reset[1]);
    end
  end

  fdl_func_manager #(
      .NUM_FUNCTIONS(NumFunctions)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_valid_i    (cfg_valid_i),
      .cfg_i          (cfg_i),
      .cfg_ready_o    (cfg_ready),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready_i),
      .flit_boundary_i(flit_boundary_i),
      .func_busy_i    (func_vec_t'(busy_i)),
      .pf_bar_log2_i  (pf_bar_log2_i),
      .vf_bar_log2_i  (vf_bar_log2_i),
      .bar_cfg_o      (bar_cfg),
      .cto_code_o     (cto_code),
      .func_in_reset_o(func_in_reset),
      .err_o          (err)
  );

endmodule
