// APB bridge and register file across both clock domains and both resets

module tb_fdl_apb;
  import fdl_pkg::*;

  localparam int unsigned NumSources = 2;
  localparam int unsigned AccessLimit = 400;
  localparam int unsigned ApbWatchdog = 400_000;
  localparam int unsigned NormalAccesses = 400;
  localparam int unsigned ResetRounds = 24;

  // Register offsets, access masks and reset values as the register map gives them
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegLinkStatus = 16'h000C;
  localparam logic [15:0] RegTcVcMap = 16'h0010;
  localparam logic [15:0] RegBarSize = 16'h0014;
  localparam logic [15:0] RegPartShared = 16'h0020;
  localparam logic [15:0] RegPartCap = 16'h0034;
  localparam logic [15:0] RegPartCommit = 16'h0038;
  localparam logic [15:0] RegIrqStatus = 16'h0040;
  localparam logic [15:0] RegIrqEnable = 16'h0044;
  localparam logic [15:0] RegGlobalErr = 16'h0048;
  localparam logic [15:0] RegFirstInfo = 16'h0050;
  localparam logic [15:0] RegFirstHdr0 = 16'h0054;
  localparam logic [15:0] RegStatBase = 16'h0080;
  localparam logic [15:0] RegContainEn0 = 16'h0100;
  localparam logic [15:0] RegContainEn1 = 16'h0104;
  localparam logic [15:0] RegContained0 = 16'h0108;
  localparam logic [15:0] RegFuncErrBase = 16'h0400;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic preset_n = 1'b0;
  // Half periods in time units, redrawn for every clock ratio
  int unsigned core_half = 10;
  int unsigned apb_half = 13;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  err_event_t err[NumSources];
  localparam int unsigned StatIncW = 4;
  logic [StatIncW-1:0] stat_inc[NUM_STATS] = '{default: '0};
  link_state_e link_state = LINK_INIT;
  func_vec_t func_in_reset = '0;

  logic sw_link_down;
  logic sw_retrain;
  logic [7:0] tc_vc_map;
  logic [5:0] pf_bar_log2;
  logic [5:0] vf_bar_log2;
  credit_partition_t partition;
  logic partition_commit;
  func_vec_t func_contained;
  logic irq;

  string test_name;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned accesses = 0;
  int unsigned core_resets = 0;
  int unsigned apb_resets = 0;

  always #(core_half) clk = ~clk;
  always #(apb_half) pclk = ~pclk;

  fdl_err_unit #(
      .NUM_FUNCTIONS  (NUM_FUNCTIONS),
      .NUM_ERR_SOURCES(NumSources)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .pclk_i            (pclk),
      .preset_ni         (preset_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (3'b000),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .err_i             (err),
      .stat_inc_i        (stat_inc),
      .link_state_i      (link_state),
      .func_in_reset_i   (func_in_reset),
      .sw_link_down_o    (sw_link_down),
      .sw_retrain_o      (sw_retrain),
      .tc_vc_map_o       (tc_vc_map),
      .pf_bar_log2_o     (pf_bar_log2),
      .vf_bar_log2_o     (vf_bar_log2),
      .partition_o       (partition),
      .partition_commit_o(partition_commit),
      .func_contained_o  (func_contained),
      .irq_o             (irq)
  );

  // Watchdog in APB cycles
  int unsigned apb_cycle = 0;
  always @(posedge pclk) begin
    apb_cycle <= apb_cycle + 1;
    if (apb_cycle > ApbWatchdog) begin
      $fatal(1, "watchdog expired after %0d APB cycles", apb_cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Uncorrectable column of the table of error codes in the register map
  function automatic bit table_uncorrectable(int code);
    case (code)
      1, 4, 5, 6, 7, 8: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  logic [31:0] model_value[logic [15:0]];
  logic [31:0] model_alt  [logic [15:0]];

  function automatic logic [31:0] reset_value(logic [15:0] addr);
    case (addr)
      RegId: return 32'h0F10_1DF0;
      RegVersion: return 32'h0000_0100;
      RegTcVcMap: return 32'h0000_00F0;
      RegBarSize: return 32'h0000_1014;
      16'h0020: return {7'd0, 9'd192, 7'd0, 9'd192};
      16'h0024: return {7'd0, 9'd24, 7'd0, 9'd48};
      16'h0028: return {7'd0, 9'd8, 7'd0, 9'd48};
      16'h002C: return {7'd0, 9'd24, 7'd0, 9'd48};
      16'h0030: return {7'd0, 9'd8, 7'd0, 9'd48};
      16'h0034: return {7'd0, 9'd192, 7'd0, 9'd192};
      default: return '0;
    endcase
  endfunction

  // Bits that a write changes (read-write bits only)
  function automatic logic [31:0] write_mask(logic [15:0] addr);
    case (addr)
      RegCtrl: return 32'h0000_0001;
      RegTcVcMap: return 32'h0000_00FF;
      RegBarSize: return 32'h0000_3F3F;
      16'h0020, 16'h0024, 16'h0028, 16'h002C, 16'h0030, 16'h0034: return 32'h01FF_01FF;
      RegIrqEnable: return 32'h0000_0007;
      RegContainEn0, RegContainEn1: return 32'hFFFF_FFFF;
      default: return '0;
    endcase
  endfunction

  function automatic bit mapped(logic [15:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr >= RegFuncErrBase && addr < RegFuncErrBase + 16'h0100) return 1;
    if (addr >= RegStatBase && addr < RegStatBase + 16'h0040) return 1;
    if (addr >= 16'h0100 && addr <= 16'h011C) return 1;
    if (addr >= RegPartShared && addr <= RegPartCommit) return 1;
    if (addr >= RegFirstInfo && addr <= RegFirstHdr0 + 16'h000C) return 1;
    case (addr)
      RegId, RegVersion, RegCtrl, RegLinkStatus, RegTcVcMap, RegBarSize: return 1;
      RegIrqStatus, RegIrqEnable, RegGlobalErr: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic void model_reset();
    model_value.delete();
    model_alt.delete();
  endfunction

  function automatic logic [31:0] model_read(logic [15:0] addr);
    if (addr == RegLinkStatus) return 32'(link_state);
    if (model_value.exists(addr)) return model_value[addr];
    return reset_value(addr);
  endfunction

  function automatic logic [31:0] merged_over(logic [31:0] old, logic [15:0] addr,
                                              logic [31:0] data, logic [3:0] strb);
    logic [31:0] byte_mask;
    logic [31:0] mask;
    byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    mask = byte_mask & write_mask(addr);
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic logic [31:0] merged_write(logic [15:0] addr, logic [31:0] data,
                                               logic [3:0] strb);
    return merged_over(model_read(addr), addr, data, strb);
  endfunction

  // ---------------------------------------------------------------------------
  // APB manager
  // ---------------------------------------------------------------------------

  // Returns with completed clear when an APB reset abandons the access
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                            output bit completed);
    int unsigned waited = 0;
    completed = 0;
    rdata = '0;
    slverr = 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? data : $urandom();
    pstrb <= write ? strb : 4'h0;
    @(posedge pclk);
    if (!preset_n) begin
      psel <= 1'b0;
      return;
    end
    penable <= 1'b1;
    forever begin
      @(posedge pclk);
      if (!preset_n) begin
        psel <= 1'b0;
        penable <= 1'b0;
        return;
      end
      if (pready === 1'b1) begin
        break;
      end
      waited++;
      if (waited > AccessLimit) begin
        fail($sformatf("APB access to %h did not complete", addr));
        psel <= 1'b0;
        penable <= 1'b0;
        return;
      end
    end
    rdata = prdata;
    slverr = pslverr;
    completed = 1;
    accesses++;
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge pclk);
  endtask

  // ---------------------------------------------------------------------------
  // Checked access
  // ---------------------------------------------------------------------------

  int unsigned core_reset_count = 0;
  int unsigned apb_reset_count = 0;
  int unsigned commit_expected = 0;
  int unsigned commit_extra = 0;
  int unsigned commit_seen = 0;

  always @(posedge clk) begin
    if (rst_n && partition_commit) begin
      commit_seen <= commit_seen + 1;
    end
  end

  // An access that a reset overlapped may or may not have taken effect, so the model keeps
  // both outcomes until the next read settles which one the design has
  task automatic checked_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input bit expect_error = 0);
    logic [31:0] rdata;
    logic slverr;
    bit completed;
    logic [31:0] value_before;
    logic [31:0] value_after;
    logic [31:0] written;
    int unsigned core_resets_at_start;
    int unsigned apb_resets_at_start;
    bit overlapped;

    core_resets_at_start = core_reset_count;
    apb_resets_at_start = apb_reset_count;
    value_before = model_read(addr);
    written = merged_write(addr, data, strb);
    apb_access(write, addr, data, strb, rdata, slverr, completed);
    overlapped = (core_reset_count != core_resets_at_start) ||
        (apb_reset_count != apb_resets_at_start) || !rst_n;
    value_after = model_read(addr);
    checks++;
    if ($test$plusargs("verbose")) begin
      $display("%0t %s %h data %h strb %h -> %h err %b done %b overlap %b", $time,
               write ? "write" : "read", addr, data, strb, rdata, slverr, completed, overlapped);
    end

    if (write && (write_mask(addr) != '0) && !expect_error) begin
      if (overlapped) begin
        model_alt[addr] = written;
      end else if (completed && !slverr) begin
        model_value[addr] = written;
        if (model_alt.exists(addr)) begin
          model_alt[addr] = merged_over(model_alt[addr], addr, data, strb);
          if (model_alt[addr] == written) model_alt.delete(addr);
        end
      end
    end
    if (write && addr == RegPartCommit && strb[0] && data[0] && !expect_error) begin
      if (overlapped) begin
        commit_extra++;
      end else if (completed && !slverr) begin
        commit_expected++;
      end
    end

    if (!completed) begin
      if (!overlapped) begin
        fail($sformatf("access to %h abandoned without a reset", addr));
      end
      return;
    end

    if (expect_error) begin
      if (!slverr) begin
        fail($sformatf("access to %h while the core is in reset ended without PSLVERR", addr));
      end
      return;
    end

    if (slverr) begin
      if (!overlapped && mapped(addr)) begin
        fail($sformatf("access to mapped register %h ended with PSLVERR", addr));
      end
      return;
    end
    if (!mapped(addr) && !overlapped) begin
      fail($sformatf("access to unmapped address %h ended without PSLVERR", addr));
    end

    if (!write && mapped(addr)) begin
      if (rdata === value_after || (overlapped && rdata === value_before)) begin
        if (model_alt.exists(addr)) begin
          model_alt.delete(addr);
        end
      end else if (model_alt.exists(addr) && rdata === model_alt[addr]) begin
        model_value[addr] = model_alt[addr];
        model_alt.delete(addr);
      end else begin
        fail($sformatf("read of %h returned %h, expected %h", addr, rdata, value_after));
      end
    end else if (!write && rdata !== '0) begin
      fail($sformatf("read of unmapped %h returned %h", addr, rdata));
    end
  endtask

  // Registers the random traffic picks from
  localparam int unsigned NumPicks = 19;
  localparam logic [15:0] Picks[NumPicks] = '{
      RegId,
      RegVersion,
      RegCtrl,
      RegLinkStatus,
      RegTcVcMap,
      RegBarSize,
      16'h0020,
      16'h0024,
      16'h0028,
      16'h002C,
      16'h0030,
      RegPartCap,
      RegPartCommit,
      RegIrqEnable,
      RegContainEn0,
      RegContainEn1,
      16'h003C,
      16'h0200,
      16'h0011
  };

  task automatic random_access(input bit expect_error = 0);
    logic [15:0] addr;
    bit write;
    logic [31:0] data;
    addr  = Picks[$urandom_range(NumPicks-1)];
    write = 1'($urandom_range(1));
    data  = $urandom();
    // Keep link down and retrain writes rare and cleared again
    if (addr == RegCtrl) data = data & 32'h0000_0001;
    checked_access(write, addr, data, 4'($urandom_range(15)), expect_error);
  endtask

  // Outputs of the core match the model while nothing is in flight
  task automatic check_outputs();
    checks++;
    if (model_alt.size() != 0) return;
    if (tc_vc_map !== model_read(RegTcVcMap) [7:0]) fail("tc_vc_map_o differs from the model");
    if ({vf_bar_log2, pf_bar_log2} !== {model_read(
            RegBarSize
        ) [13:8], model_read(
            RegBarSize
        ) [5:0]})
      fail("BAR size outputs differ from the model");
    if (sw_link_down !== model_read(RegCtrl) [0]) fail("sw_link_down_o differs from the model");
    if (partition.sh_hdr !== model_read(
            RegPartShared
        ) [8:0] || partition.cap_data !== model_read(
            RegPartCap
        ) [24:16])
      fail("partition_o differs from the model");
    if (func_contained !== '0) fail("containment set without any error");
  endtask

  task automatic new_clock_ratio();
    core_half = $urandom_range(10, 80);
    apb_half  = $urandom_range(10, 80);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // Asserted at any moment, released just value_after an edge of the domain's own clock
  task automatic core_reset_pulse(input int unsigned core_cycles);
    rst_n = 1'b0;
    core_reset_count++;
    model_reset();
    repeat (core_cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic apb_reset_pulse(input int unsigned apb_cycles);
    preset_n = 1'b0;
    apb_reset_count++;
    repeat (apb_cycles) @(posedge pclk);
    preset_n <= 1'b1;
  endtask

  // Core reset in mid-access, accesses while it is held, and one in the first cycle value_after
  task automatic core_reset_round();
    @(posedge pclk);
    fork
      random_access();
      begin
        #($urandom_range(0, 400));
        rst_n = 1'b0;
        core_reset_count++;
        model_reset();
      end
    join
    core_resets++;

    // Settle the synchronizer, then every access must fail
    repeat (4) @(posedge pclk);
    repeat ($urandom_range(1, 4)) random_access(1);

    // Release value_after an edge of the core clock and access in the very next APB cycle
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    checked_access(0, RegTcVcMap, '0, 4'h0);
    checked_access(1, RegTcVcMap, 32'($urandom()), 4'h1);
    checked_access(0, RegTcVcMap, '0, 4'h0);
  endtask

  // APB reset in mid-access while the core keeps running
  task automatic apb_reset_round();
    int unsigned core_snapshot;
    @(posedge pclk);
    fork
      random_access();
      begin
        #($urandom_range(0, 300));
        apb_reset_count++;
        preset_n = 1'b0;
      end
    join
    apb_resets++;
    core_snapshot = core_reset_count;
    repeat ($urandom_range(1, 6)) @(posedge pclk);

    // Release and access in the first APB cycle value_after the reset
    preset_n <= 1'b1;
    random_access();
    checked_access(0, RegBarSize, '0, 4'h0);
    if (core_snapshot != core_reset_count) fail("core reset seen during an APB reset round");
  endtask

  // Both resets at once, core released first
  task automatic both_reset_round();
    @(posedge pclk);
    fork
      random_access();
      begin
        #($urandom_range(0, 300));
        apb_reset_count++;
        core_reset_count++;
        model_reset();
        preset_n = 1'b0;
        rst_n = 1'b0;
      end
    join
    repeat ($urandom_range(2, 6)) @(posedge pclk);
    preset_n <= 1'b1;
    repeat (8) @(posedge pclk);
    random_access(1);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    checked_access(0, RegPartShared, '0, 4'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Event counters and error log, in a quiet phase
  // ---------------------------------------------------------------------------

  task automatic counters_and_errors();
    int unsigned expected[NUM_STATS];
    logic [31:0] rdata;
    logic slverr;
    bit completed;
    tlp_hdr_t header;

    // Clear, then count: single events, and up to 15 a cycle on some counters
    for (int index = 0; index < int'(NUM_STATS); index++) begin
      checked_access(1, RegStatBase + 16'(4 * index), '0, 4'hF);
      expected[index] = 0;
    end
    repeat (3) @(posedge clk);
    for (int pulse = 0; pulse < 300; pulse++) begin
      @(negedge clk);
      for (int index = 0; index < int'(NUM_STATS); index++) begin
        stat_inc[index] = (index % 3 == 0) ? StatIncW'($urandom()) : StatIncW'($urandom_range(1));
        expected[index] += int'(stat_inc[index]);
      end
    end
    @(negedge clk);
    stat_inc = '{default: '0};
    repeat (4) @(posedge clk);
    for (int index = 0; index < int'(NUM_STATS); index++) begin
      apb_access(0, RegStatBase + 16'(4 * index), '0, 4'h0, rdata, slverr, completed);
      checks++;
      if (!completed || slverr || rdata !== 32'(expected[index])) begin
        fail($sformatf("counter %0d reads %0d, expected %0d", index, rdata, expected[index]));
      end
    end

    // Two errors in one cycle from two sources: status of both, first log of source 0
    header = tlp_hdr_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    checked_access(1, RegContainEn0, 32'h0, 4'hF);
    checked_access(1, RegContainEn1, 32'h0000_0004, 4'hF);
    checked_access(1, RegIrqEnable, 32'h0000_0002, 4'hF);
    @(negedge clk);
    err[0] = '{valid: 1'b1, func_known: 1'b1, func: 6'd5, code: ERR_POISONED, hdr: header};
    err[1] = '{valid: 1'b1, func_known: 1'b1, func: 6'd34, code: ERR_CPL_TIMEOUT, hdr: '0};
    @(negedge clk);
    err[0].valid = 1'b0;
    err[1].valid = 1'b0;
    repeat (4) @(posedge clk);
    checks++;
    if (func_contained !== (func_vec_t'(1) << 34)) fail("function 34 not contained");
    if (irq !== 1'b1) fail("containment interrupt not raised");
    apb_access(0, RegFuncErrBase + 16'(4 * 5), '0, 4'h0, rdata, slverr, completed);
    if (rdata !== (32'd1 << ERR_POISONED)) fail($sformatf("function 5 status %h", rdata));
    apb_access(0, RegFuncErrBase + 16'(4 * 34), '0, 4'h0, rdata, slverr, completed);
    if (rdata !== (32'd1 << ERR_CPL_TIMEOUT)) fail($sformatf("function 34 status %h", rdata));
    apb_access(0, RegFirstInfo, '0, 4'h0, rdata, slverr, completed);
    if (rdata !== {18'd0, 6'd5, 4'(ERR_POISONED), 1'b0, table_uncorrectable(5), 2'b11}) begin
      fail($sformatf("first error info %h", rdata));
    end
    for (int word = 0; word < 4; word++) begin
      apb_access(0, RegFirstHdr0 + 16'(4 * word), '0, 4'h0, rdata, slverr, completed);
      if (rdata !== header[32*word+:32]) fail($sformatf("first error header word %0d", word));
    end

    // Clears
    apb_access(1, RegFuncErrBase + 16'(4 * 5), 32'hFFFF, 4'hF, rdata, slverr, completed);
    apb_access(0, RegFuncErrBase + 16'(4 * 5), '0, 4'h0, rdata, slverr, completed);
    if (rdata !== '0) fail("function status not cleared");
    apb_access(1, RegContained0 + 16'h0004, 32'h0000_0004, 4'hF, rdata, slverr, completed);
    apb_access(1, RegIrqStatus, 32'h7, 4'hF, rdata, slverr, completed);
    apb_access(1, RegFirstInfo, 32'h1, 4'hF, rdata, slverr, completed);
    repeat (4) @(posedge clk);
    if (func_contained !== '0) fail("containment not cleared");
    if (irq !== 1'b0) fail("interrupt not cleared");
    apb_access(0, RegFirstInfo, '0, 4'h0, rdata, slverr, completed);
    if (rdata !== '0) fail("first error log not cleared");
    for (int word = 0; word < 4; word++) begin
      apb_access(0, RegFirstHdr0 + 16'(4 * word), '0, 4'h0, rdata, slverr, completed);
      checks++;
      if (rdata !== '0) fail($sformatf("first error header word %0d reads %h with no event", word, rdata));
    end
    apb_access(1, RegFuncErrBase + 16'(4 * 34), 32'hFFFF, 4'hF, rdata, slverr, completed);
    apb_access(1, RegContainEn1, 32'h0, 4'hF, rdata, slverr, completed);
    apb_access(1, RegIrqEnable, 32'h0, 4'hF, rdata, slverr, completed);
    model_value[RegContainEn1] = '0;
    model_value[RegIrqEnable]  = '0;
  endtask

  // Every code from source 1, for a function with containment enabled and then with its
  // function unknown. Containment and FIRST_ERR_INFO.UNCORRECTABLE follow the table, and an
  // event without a known function contains nothing.
  localparam int unsigned ContainFunc = 40;

  task automatic containment_by_code();
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] compare_mask;
    logic slverr;
    bit completed;
    bit mark;

    apb_access(1, RegContainEn1, 32'd1 << (ContainFunc - 32), 4'hF, rdata, slverr, completed);
    for (int code = 1; code <= 11; code++) begin
      for (int known = 1; known >= 0; known--) begin
        mark = table_uncorrectable(code);
        @(negedge clk);
        err[1] = '{
            valid: 1'b1,
            func_known: known[0],
            func: 6'(ContainFunc),
            code: err_code_e'(code),
            hdr: tlp_hdr_t'({$urandom(), $urandom(), $urandom(), $urandom()})
        };
        @(negedge clk);
        err[1].valid = 1'b0;
        repeat (4) @(posedge clk);

        checks++;
        if (func_contained !== ((known[0] && mark) ? func_vec_t'(1) << ContainFunc : '0)) begin
          fail($sformatf("code %0d, known %0d: contained %h", code, known, func_contained));
        end
        apb_access(0, RegFirstInfo, '0, 4'h0, rdata, slverr, completed);
        expected = {18'd0, 6'(ContainFunc), 4'(code), 1'b0, mark, known[0], 1'b1};
        // The function field is not defined while FUNC_KNOWN is clear
        compare_mask = known[0] ? 32'hFFFF_FFFF : 32'hFFFF_C0FF;
        if (!completed || slverr || (rdata & compare_mask) !== (expected & compare_mask)) begin
          fail($sformatf("code %0d, known %0d: info %h, not %h", code, known, rdata, expected));
        end

        apb_access(1, RegContained0 + 16'h0004, 32'd1 << (ContainFunc - 32), 4'hF, rdata, slverr,
                   completed);
        apb_access(1, RegFuncErrBase + 16'(4 * ContainFunc), 32'hFFFF, 4'hF, rdata, slverr,
                   completed);
        apb_access(1, RegGlobalErr, 32'hFFFF, 4'hF, rdata, slverr, completed);
        apb_access(1, RegFirstInfo, 32'h1, 4'hF, rdata, slverr, completed);
        apb_access(1, RegIrqStatus, 32'h7, 4'hF, rdata, slverr, completed);
      end
    end
    apb_access(1, RegContainEn1, 32'h0, 4'hF, rdata, slverr, completed);
    model_value[RegContainEn1] = '0;
    repeat (4) @(posedge clk);
    checks++;
    if (func_contained !== '0 || irq !== 1'b0) fail("containment or interrupt left set");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "fdl_apb_unit";
    for (int source = 0; source < int'(NumSources); source++) err[source] = '0;
    model_reset();
    new_clock_ratio();
    #200;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    preset_n <= 1'b1;

    // Ordinary traffic over several clock ratios
    for (int access = 0; access < int'(NormalAccesses); access ++) begin
      if (access % 50 == 0) new_clock_ratio();
      random_access();
      if (access % 25 == 0) check_outputs();
    end
    counters_and_errors();
    containment_by_code();

    // Resets, each round at a new ratio
    for (int round = 0; round < int'(ResetRounds); round++) begin
      new_clock_ratio();
      link_state = link_state_e'($urandom_range(3));
      case (round % 3)
        0: core_reset_round();
        1: apb_reset_round();
        default: both_reset_round();
      endcase
      repeat (10) random_access();
      for (int pick = 0; pick < int'(NumPicks); pick++) checked_access(0, Picks[pick], '0, 4'h0);
      check_outputs();
    end

    // Partition commits: one pulse per committed write, and at most one more per write that
    // a reset cut off
    repeat (20) @(posedge clk);
    checks++;
    if (commit_seen < commit_expected || commit_seen > commit_expected + commit_extra) begin
      fail($sformatf(
           "%0d commit pulses for %0d commits (%0d uncertain)",
           commit_seen,
           commit_expected,
           commit_extra
           ));
    end

    $display("%0d accesses, %0d checks, %0d core resets, %0d APB resets", accesses, checks,
             core_resets, apb_resets);
    if (errors == 0 && core_resets > 0 && apb_resets > 0 && accesses > NormalAccesses) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
