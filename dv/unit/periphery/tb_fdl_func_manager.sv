// Configuration space and function reset sequencer against the testbench configuration model

module tb_fdl_func_manager;
  import fdl_pkg::*;

  `include "fdl_tb_cfg_model.svh"

  // Translation registers on top of the shared configuration model
  class cfg_model_ats extends fdl_tb_cfg_model;
    localparam int REG_ATS_CTL = 'h030;
    localparam int REG_ATS_CAP = 'h031;
    localparam int INV_DEPTH = 32;

    bit ats_enable[NUM_FUNCTIONS];
    bit pending[NUM_FUNCTIONS];

    function void reset_function(int func);
      ats_enable[func] = 0;
      if (func == 0) foreach (ats_enable[vf]) ats_enable[vf] = 0;
      super.reset_function(func);
    endfunction

    function bit read_value(int func, int reg_num, output logic [31:0] value);
      if (!super.read_value(func, reg_num, value)) return 0;
      if (reg_num == REG_ATS_CTL) value = {31'd0, ats_enable[func]};
      if (reg_num == REG_ATS_CAP) value = INV_DEPTH;
      if (reg_num == REG_DEVSTS) value[0] = pending[func];
      return 1;
    endfunction

    function bit write_value(int func, int reg_num, logic [31:0] data, logic [3:0] be,
                             output bit reset_started);
      if (!super.write_value(func, reg_num, data, be, reset_started)) return 0;
      if (reg_num == REG_ATS_CTL && be[0]) ats_enable[func] = data[0];
      return 1;
    endfunction
  endclass

  localparam int unsigned Requests = 3000;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned MinReset = 16;
  localparam int unsigned Quiet = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic cfg_valid = 1'b0;
  rx_beat_t cfg = '0;
  logic cfg_ready;
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  logic misc_ready = 1'b0;
  logic flit_boundary = 1'b0;
  func_vec_t func_busy = '0;
  func_vec_t busy_hold = '0;
  func_vec_t own_busy = '0;
  func_vec_t busy;
  bar_cfg_t bar_cfg;
  cto_code_t cto_code[NUM_FUNCTIONS];
  func_vec_t func_in_reset;
  func_vec_t ats_enable;
  err_event_t err;

  fdl_func_manager u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
      .cfg_ready_o    (cfg_ready),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready),
      .flit_boundary_i(flit_boundary),
      .func_busy_i    (busy),
      .pf_bar_log2_i  (6'd20),
      .vf_bar_log2_i  (6'd16),
      .bar_cfg_o      (bar_cfg),
      .cto_code_o     (cto_code),
      .func_in_reset_o(func_in_reset),
      .ats_enable_o   (ats_enable),
      .err_o          (err)
  );

  string test_name;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned resets_seen = 0;
  int unsigned ur_seen = 0;
  int unsigned err_events = 0;
  cfg_model_ats model;
  int unsigned ats_enabled_seen = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Completion backpressure and flit boundaries at random
  always @(negedge clk) begin
    misc_ready <= ($urandom_range(3) != 0);
    flit_boundary <= ($urandom_range(3) == 0);
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) err_events <= err_events + 1;
  end

  assign busy = func_busy | busy_hold | own_busy;

  // Reset timing: at least MinReset cycles, and the end within two cycles of Quiet cycles
  // without busy once that minimum has passed
  int unsigned reset_age[NUM_FUNCTIONS];
  int unsigned quiet_count[NUM_FUNCTIONS];
  int unsigned ready_since[NUM_FUNCTIONS];
  bit previous_in_reset[NUM_FUNCTIONS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int func = 0; func < int'(NUM_FUNCTIONS); func++) begin
        if (func_in_reset[func]) begin
          if (!previous_in_reset[func]) begin
            reset_age[func]   = 0;
            quiet_count[func] = 0;
            ready_since[func] = 0;
            resets_seen++;
          end
          reset_age[func]++;
          quiet_count[func] = busy[func] ? 0 : quiet_count[func] + 1;
          if (reset_age[func] >= MinReset && quiet_count[func] >= Quiet) ready_since[func]++;
          if (ready_since[func] > 2) fail($sformatf("function %0d stays in reset", func));
        end else if (previous_in_reset[func]) begin
          if (ready_since[func] == 0) begin
            fail($sformatf(
                 "function %0d left reset after %0d cycles, %0d quiet",
                 func,
                 reset_age[func],
                 quiet_count[func]
                 ));
          end
          model.in_reset[func] = 0;
          model.reset_function(func);
        end
        previous_in_reset[func] = func_in_reset[func];
      end
    end
  end

  // Busy stays up for a while in every function that enters reset
  always @(negedge clk) begin
    for (int func = 0; func < int'(NUM_FUNCTIONS); func++) begin
      if (func_in_reset[func] && !previous_in_reset[func]) begin
        func_busy[func] <= ($urandom_range(1) == 1);
      end else if (func_in_reset[func] && func_busy[func] && $urandom_range(7) == 0) begin
        func_busy[func] <= 1'b0;
      end else if (!func_in_reset[func]) begin
        func_busy[func] <= 1'b0;
      end
    end
  end

  // One configuration request and its completion
  task automatic request(input int target, input int reg_num, input bit write,
                         input logic [31:0] data, input logic [3:0] be);
    tlp_hdr_t hdr;
    info_cfg_t info;
    info_cpl_t cpl;
    logic [31:0] expected;
    bit ok;
    bit reset_started;
    bit vf_enable_before;
    int num_vfs_before;

    info = '0;
    info.target = FUNC_W'(target);
    info.reg_num = 10'(reg_num);
    hdr = '0;
    hdr.tlp_type = write ? TLP_CFGWR : TLP_CFGRD;
    hdr.len_dw = 1;
    hdr.vc = 1'($urandom_range(1));
    hdr.gen = GEN_W'($urandom());
    hdr.req_id = 16'($urandom_range(63));
    hdr.tag = TAG_W'($urandom_range(575));
    hdr.first_be = write ? be : 4'hF;
    hdr.info = 64'(info);

    // The receive buffer shows the request busy until the cycle after it is taken
    @(negedge clk);
    own_busy[target] = 1'b1;
    cfg_valid = 1'b1;
    cfg = '0;
    cfg.hdr = hdr;
    cfg.data = LINE_W'(data);
    cfg.data_valid = write;
    cfg.sop = 1'b1;
    cfg.eop = 1'b1;
    do @(posedge clk); while (!cfg_ready);
    @(negedge clk);
    cfg_valid = 1'b0;
    @(negedge clk);
    own_busy[target] = 1'b0;

    // Expected outcome, taken from the model before the write changes it
    vf_enable_before = model.vf_enable;
    num_vfs_before   = model.num_vfs;
    if (write) begin
      ok = model.write_value(target, reg_num, data, be, reset_started);
    end else begin
      ok = model.read_value(target, reg_num, expected);
    end

    do @(posedge clk); while (!(misc_valid && misc_ready));
    checks++;
    cpl = info_cpl_t'(misc_desc.hdr.info);
    if (misc_desc.func != FUNC_W'(target) || cpl.completer != FUNC_W'(target)) begin
      fail("completion names the wrong function");
    end
    if (misc_desc.hdr.tag != hdr.tag || misc_desc.hdr.gen != hdr.gen ||
        misc_desc.hdr.req_id != hdr.req_id || misc_desc.hdr.vc != hdr.vc) begin
      fail("completion does not echo the request");
    end
    if (cpl.byte_count != 13'd4 || cpl.lower_addr != '0) fail("completion byte count");
    if (cpl.status != (ok ? CPL_SC : CPL_UR)) begin
      fail($sformatf(
           "%s of function %0d register %h: status %0d, expected %0d",
           write ? "write" : "read",
           target,
           reg_num,
           cpl.status,
           !ok
           ));
    end
    if (misc_desc.hdr.tlp_type != ((!write && ok) ? TLP_CPLD : TLP_CPL)) fail("completion type");
    if (!write && ok && misc_line[31:0] !== expected) begin
      fail($sformatf(
           "read of function %0d register %h: %h, expected %h",
           target,
           reg_num,
           misc_line[31:0],
           expected
           ));
    end
    if (!ok) ur_seen++;
    if ($test$plusargs("verbose")) begin
      $display("%0t %s f%0d r%h d=%h be=%h ok=%b rd=%h", $time, write ? "W" : "R", target, reg_num,
               data, be, ok, misc_line[31:0]);
    end

    // Functions that this request puts in reset
    if (write && ok) begin
      if (reset_started) begin
        model.in_reset[target] = 1;
        if (target == 0) begin
          for (int vf = 1; vf < int'(NUM_FUNCTIONS); vf++) begin
            if (vf_enable_before && vf <= num_vfs_before) model.in_reset[vf] = 1;
          end
        end
      end
      if (target == 0 && reg_num == fdl_tb_cfg_model::REG_SRIOV_CTL && be[0] && !data[0]) begin
        for (int vf = 1; vf < int'(NUM_FUNCTIONS); vf++) begin
          if (vf_enable_before && vf <= num_vfs_before) model.in_reset[vf] = 1;
        end
      end
      if (target == 0 && reg_num == fdl_tb_cfg_model::REG_SRIOV_NUMVF && be[0]) begin
        for (int vf = int'(data[5:0]) + 1; vf < int'(NUM_FUNCTIONS); vf++) begin
          if (vf_enable_before && vf <= num_vfs_before) model.in_reset[vf] = 1;
        end
      end
    end
  endtask

  function automatic bit any_model_reset();
    foreach (model.in_reset[func]) if (model.in_reset[func]) return 1;
    return 0;
  endfunction

  // Registers that requests pick from, with some that are not implemented
  int registers[] = '{
      'h000,
      'h001,
      'h004,
      'h005,
      'h010,
      'h011,
      'h020,
      'h021,
      'h022,
      'h024,
      'h025,
      'h030,
      'h030,
      'h031,
      'h3FF
  };

  // Transactions pending of idle and busy functions
  task automatic status_test();
    request(0, 'h021, 1, 32'd2, 4'h1);
    repeat (30) @(posedge clk);
    request(0, 'h020, 1, 32'd1, 4'h1);
    repeat (8) @(posedge clk);

    for (int round = 0; round < 20; round++) begin
      for (int func = 0; func < 3; func++) request(func, 'h011, 0, '0, 4'hF);

      // Another unit holds a request of VF 2, as a DMA read outstanding would
      busy_hold[2] = 1'b1;
      model.pending[2] = 1;
      repeat ($urandom_range(6)) @(posedge clk);
      for (int func = 2; func >= 0; func--) request(func, 'h011, 0, '0, 4'hF);
      request(2, 'h011, 0, '0, 4'hF);

      busy_hold[2] = 1'b0;
      model.pending[2] = 0;
      request(2, 'h011, 0, '0, 4'hF);
      request(1, 'h011, 0, '0, 4'hF);
      repeat ($urandom_range(4)) @(posedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "fdl_func_manager_unit";
    model = new();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("status")) begin
      status_test();
      repeat (4) @(posedge clk);
      $display("%0d checks", checks);
      if (errors == 0 && checks == 2 + 20 * 9) begin
        $display("TEST PASSED: %s", test_name);
      end else begin
        $fatal(1, "TEST FAILED: %s with %0d errors", test_name, errors);
      end
      $finish;
    end

    // Set up the PF and a few VFs
    request(0, 'h004, 1, 32'hFFFF_FFFF, 4'hF);
    request(0, 'h004, 0, '0, 4'hF);
    request(0, 'h005, 1, 32'h0000_0012, 4'hF);
    request(0, 'h024, 1, 32'h8000_0000, 4'hF);
    request(0, 'h021, 1, 32'd6, 4'h1);
    repeat (30) @(posedge clk);
    request(0, 'h020, 1, 32'd1, 4'h1);
    repeat (8) @(posedge clk);

    for (int index = 0; index < int'(Requests); index++) begin
      int target;
      int reg_num;
      bit write;
      logic [31:0] data;
      target = ($urandom_range(3) == 0) ? 0 : $urandom_range(9);
      reg_num = registers[$urandom_range(registers.size()-1)];
      write = 1'($urandom_range(1));
      data = $urandom();

      // Function resets are rare, SR-IOV changes keep a few VFs around
      if (reg_num == 'h010 && $urandom_range(7) != 0) data[15] = 1'b0;
      if (reg_num == 'h020 && $urandom_range(3) != 0) data[0] = 1'b1;
      if (reg_num == 'h021) data[5:0] = 6'($urandom_range(9));
      request(target, reg_num, write, data, 4'($urandom_range(15)));

      // The VF count applies at a flit boundary, which the model does not wait for
      if (write && reg_num == 'h021) repeat (30) @(posedge clk);

      // A request to a function in reset is answered UR, then every reset is left to end
      if (any_model_reset()) begin
        int in_reset[$];
        in_reset.delete();
        foreach (model.in_reset[func]) if (model.in_reset[func]) in_reset.push_back(func);
        repeat (2) @(posedge clk);
        if ($urandom_range(1) == 1) begin
          busy_hold[in_reset[0]] = 1'b1;
          request(in_reset[0], 'h000, 0, '0, 4'hF);
          busy_hold[in_reset[0]] = 1'b0;
        end
        while (any_model_reset()) @(posedge clk);
        repeat (4) @(posedge clk);
      end

      // The BAR setup follows the registers
      if (index % 50 == 0) begin
        repeat (3) @(posedge clk);
        checks++;
        if (bar_cfg.vf_enable !== model.vf_enable || int'(bar_cfg.num_vfs) != model.num_vfs) begin
          fail("bar_cfg_o VF enable or count differs from the model");
        end
        if (bar_cfg.pf_bar_base !== 64'(model.pf_base())) begin
          fail($sformatf("bar_cfg_o PF base %h, expected %h", bar_cfg.pf_bar_base, model.pf_base()
               ));
        end
        for (int func = 0; func < 10; func++) begin
          if (cto_code[func] !== model.cto_code[func]) fail("cto_code_o differs from the model");
          if (bar_cfg.mem_enable[func] !== model.command[func][1]) fail("mem_enable differs");
          if (bar_cfg.bus_master[func] !== model.command[func][2]) fail("bus_master differs");
          if (ats_enable[func] !== model.ats_enable[func]) fail("ats_enable_o differs");
          if (ats_enable[func]) ats_enabled_seen++;
        end
      end
    end

    repeat (4) @(posedge clk);
    $display("%0d checks, %0d resets, %0d UR, %0d error events", checks, resets_seen, ur_seen,
             err_events);
    if (err_events != ur_seen) fail("every UR must be logged once");
    if (ats_enabled_seen == 0) fail("translation was never enabled on any function");
    if (errors == 0 && resets_seen > 10 && ur_seen > 20) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
