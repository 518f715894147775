// Function reset progress: a reset ends within a bound once the units stop being busy
//
// Configuration requests, completion backpressure and flit boundaries are free. The
// completion tracker's busy bit follows the bound of its own proof (cpl_busy), low once a
// reset has lasted the function's completion timeout plus 9 cycles, and the AXI manager's
// follows mgr_busy, never high for a function in reset. The message port's follows
// msg_busy, low 315 cycles after the later of the start and the latest TLP of the function
// taken on msg_tx, and msg_tx takes none later than 40 cycles after the start. The busy
// bits of the units without a proof of their own are assumed low 40 cycles after the latest
// start. We count each reset's age from that start and check that it ends within the
// tracker's bound plus the quiet window, and well inside the completion timeout plus 512.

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
    input logic     [3:0] cpl_busy_i,
    input logic     [3:0] mgr_busy_i,
    input logic     [3:0] msg_busy_i,
    input logic     [3:0] msg_tx_taken_i,
    input logic     [5:0] pf_bar_log2_i,
    input logic     [5:0] vf_bar_log2_i
);

  localparam int unsigned NumFunctions = 4;
  localparam int unsigned BusyBound = 40;
  localparam int unsigned MsgBound = 315;
  localparam int unsigned MsgTxStop = 40;
  localparam int unsigned CtoBase = 10;
  localparam int unsigned TrackerSlack = 9;
  localparam int unsigned MinResetCycles = 16;
  localparam int unsigned AgeW = 27;
  // The reset ends this long after the tracker's bound, for the registered busy bit and
  // the quiet window
  localparam int unsigned EndSlack = 4;
  localparam int unsigned SpecSlack = 512;

  typedef logic [AgeW-1:0] age_t;

  function automatic age_t timeout_cycles(cto_code_t code);
    return age_t'(1) << (CtoBase + int'(code));
  endfunction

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
  age_t age_q[NumFunctions];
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

  // Cycles since the later of the start and the latest TLP of the function on msg_tx
  age_t msg_quiet_q[NumFunctions];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_quiet_q <= '{default: '0};
    end else begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (start[func] || msg_tx_taken_i[func]) begin
          msg_quiet_q[func] <= '0;
        end else if (in_reset[func] && msg_quiet_q[func] != '1) begin
          msg_quiet_q[func] <= msg_quiet_q[func] + 1'b1;
        end
      end
    end
  end

  // The timeout code of a function holds still while it is in reset, because the receive
  // buffer answers configuration requests to such a function UR
  cto_code_t cto_prev_q[NumFunctions];

  always_ff @(posedge clk_i) begin
    cto_prev_q <= cto_code;
  end

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      if (in_reset[func] && in_reset_q[func]) begin
        assume (cto_code[func] == cto_prev_q[func]);
      end
    end
  end

  // Units drop busy within their bounds
  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      if (in_reset[func] && age_q[func] >= age_t'(BusyBound)) begin
        assume (!busy_i[func]);
      end
      if (in_reset[func] &&
          age_q[func] >= timeout_cycles(cto_code[func]) + age_t'(TrackerSlack)) begin
        assume (!cpl_busy_i[func]);
      end
      if (in_reset[func]) begin
        assume (!mgr_busy_i[func]);
      end
      if (in_reset[func] && age_q[func] >= age_t'(MsgTxStop)) begin
        assume (!msg_tx_taken_i[func]);
      end
      if (in_reset[func] && msg_quiet_q[func] >= age_t'(MsgBound)) begin
        assume (!msg_busy_i[func]);
      end
    end
  end

  // Minimum time counter and message port age of each reset, for the induction step
  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset[func]) begin
          assert (msg_quiet_q[func] <= age_q[func]);
          assert ((AgeW + 1)'(msg_quiet_q[func]) + (AgeW + 1)'(MsgTxStop) >= (AgeW + 1)'(age_q[func]));
          assert (int'(u_dut.elapsed_q[func]) ==
                  ((age_q[func] >= age_t'(MinResetCycles)) ? MinResetCycles : int'(age_q[func])));
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset[func]) begin
          assert (age_q[func] <=
                  timeout_cycles(cto_code[func]) + age_t'(TrackerSlack + EndSlack));
          assert (age_q[func] < timeout_cycles(cto_code[func]) + age_t'(SpecSlack));
        end
      end
    end
  end

  // Reachability: a reset that ends once the other units are quiet, and a VF reset
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (in_reset_q[0] && !in_reset[0] && age_q[0] >= age_t'(BusyBound));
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
      .func_busy_i    (func_vec_t'(busy_i | cpl_busy_i | mgr_busy_i | msg_busy_i)),
      .pf_bar_log2_i  (pf_bar_log2_i),
      .vf_bar_log2_i  (vf_bar_log2_i),
      .bar_cfg_o      (bar_cfg),
      .cto_code_o     (cto_code),
      .func_in_reset_o(func_in_reset),
      .err_o          (err)
  );

endmodule
