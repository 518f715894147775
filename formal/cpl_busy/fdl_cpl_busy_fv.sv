// Completion tracker busy bound: a function in reset stops being busy after its timeout
//
// The tag sweep of the tracker reports a function busy while it holds tags. During a
// reset of the function its tags stay until their completions or their timeouts, so we
// check that the busy bit is low once the reset has lasted the function's completion
// timeout plus ResetSlack cycles. Allocations, sent requests, tag states and completions
// are free, except that no tag is allocated to a function in reset and the timeout code
// of a function holds still while it is in reset.

module fdl_cpl_busy_fv
  import fdl_pkg::*;
#(
    localparam int unsigned NumFunctions = 4,
    localparam int unsigned NumTags = 8,
    localparam int unsigned NumBusy = 5,
    localparam int unsigned TagIdxW = $clog2(NumTags)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 alloc_i,
    input logic [TagIdxW-1:0]   alloc_tag_i,
    input logic [FUNC_W-1:0]    alloc_func_i,
    input logic                 sent_i,
    input logic [TagIdxW-1:0]   sent_tag_i,
    input logic [FUNC_W-1:0]    sent_func_i,
    input logic [NumTags-1:0]   sent_vec_i,
    input logic [NumTags-1:0]   held_i,
    input logic [NumTags-1:0]   outstanding_i,
    input logic [NumTags-1:0]   listed_i,
    input logic [NumTags-1:0]   ready_i,
    input logic [NumTags-1:0]   picked_i,
    input logic [NumBusy-1:0]   cpl_busy_valid_i,
    input logic [TagIdxW-1:0]   cpl_busy_tag_i[NumBusy],
    input logic                 err_busy_i,
    input cto_code_t            cto_code_i[NumFunctions],
    input logic [NumFunctions-1:0] in_reset_i,
    input logic                 link_down_i
);

  localparam int unsigned CtoBase = 10;
  localparam int unsigned ResetSlack = 8;
  localparam int unsigned TimeW = 26;
  // The age stops here, past the largest bound
  localparam logic [TimeW-1:0] AgeMax = TimeW'((1 << (CtoBase + 15)) + 64);

  typedef logic [TimeW-1:0] time_t;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Environment
  cto_code_t cto_q[NumFunctions];
  logic [NumFunctions-1:0] in_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '0;
    end else begin
      in_reset_q <= in_reset_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cto_q <= cto_code_i;
  end

  always_comb begin
    assume (!alloc_i || int'(alloc_func_i) < NumFunctions);
    assume (!alloc_i || !in_reset_i[alloc_func_i[1:0]]);
    for (int func = 0; func < NumFunctions; func++) begin
      if (in_reset_i[func] && in_reset_q[func]) begin
        assume (cto_code_i[func] == cto_q[func]);
      end
    end
  end

  // Age of each reset: one in the cycle after it starts
  time_t age_q[NumFunctions];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '{default: '0};
    end else begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (!in_reset_i[func]) begin
          age_q[func] <= '0;
        end else if (!in_reset_q[func]) begin
          age_q[func] <= time_t'(1);
        end else if (age_q[func] != AgeMax) begin
          age_q[func] <= age_q[func] + 1'b1;
        end
      end
    end
  end

  // Unit under proof
  cto_code_t [NumFunctions-1:0] cto_packed;
  func_vec_t in_reset_vec;
  func_vec_t busy;
  logic [TagIdxW-1:0] unused_visit_tag;
  logic [FUNC_W-1:0] unused_visit_func;
  logic unused_timeout, unused_logged, unused_answer;

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      cto_packed[func] = cto_code_i[func];
    end
    in_reset_vec = '0;
    in_reset_vec[NumFunctions-1:0] = in_reset_i;
  end

  fdl_cpl_sweep #(
      .NUM_FUNCTIONS(NumFunctions),
      .NUM_TAGS     (NumTags),
      .NUM_BUSY     (NumBusy)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc_i),
      .alloc_tag_i     (alloc_tag_i),
      .alloc_func_i    (alloc_func_i),
      .sent_i          (sent_i),
      .sent_tag_i      (sent_tag_i),
      .sent_func_i     (sent_func_i),
      .sent_vec_i      (sent_vec_i),
      .held_i          (held_i),
      .outstanding_i   (outstanding_i),
      .listed_i        (listed_i),
      .ready_i         (ready_i),
      .picked_i        (picked_i),
      .cpl_busy_valid_i(cpl_busy_valid_i),
      .cpl_busy_tag_i  (cpl_busy_tag_i),
      .err_busy_i      (err_busy_i),
      .cto_code_i      (cto_packed),
      .func_in_reset_i (in_reset_vec),
      .link_down_i     (link_down_i),
      .visit_tag_o     (unused_visit_tag),
      .visit_func_o    (unused_visit_func),
      .timeout_o       (unused_timeout),
      .timeout_logged_o(unused_logged),
      .answer_o        (unused_answer),
      .func_busy_o     (busy)
  );

  // Bound of each function: its completion timeout plus the slack
  function automatic time_t bound(cto_code_t code);
    return (time_t'(1) << (CtoBase + int'(code))) + time_t'(ResetSlack);
  endfunction

  // Invariants that tie the unit's time base and reset starts to the ages, for the
  // induction step
  always_comb begin
    if (!init_q) begin
      assert (u_dut.now_carry_q == (u_dut.now_low_q == '1));
      assert (u_dut.in_reset_q == in_reset_q);
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset_q[func] && age_q[func] != AgeMax) begin
          assert (u_dut.reset_start_q[func] + age_q[func] == u_dut.time_now);
        end
        if (in_reset_q[func] && age_q[func] > bound(cto_q[func])) begin
          assert (u_dut.reset_expired_q[func]);
        end
      end
    end
  end

  // Property
  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset_q[func] && age_q[func] > bound(cto_q[func])) begin
          assert (!busy[func]);
        end
      end
    end
  end

  // Reachability: a function stays busy in reset while it holds a tag, and another goes
  // quiet in reset once it holds none
  logic [NumFunctions-1:0] busy_q;

  always_ff @(posedge clk_i) begin
    busy_q <= busy[NumFunctions-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (in_reset_q[0] && busy[0] && age_q[0] == time_t'(24));
      cover (in_reset_q[1] && busy_q[1] && !busy[1] && age_q[1] < time_t'(64));
    end
  end

endmodule
