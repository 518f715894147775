// Configuration space of one instance as written by the testbench

class fdl_tb_cfg_model;
  localparam int REG_ID = 'h000;
  localparam int REG_COMMAND = 'h001;
  localparam int REG_BAR0_LO = 'h004;
  localparam int REG_BAR0_HI = 'h005;
  localparam int REG_DEVCTL = 'h010;
  localparam int REG_DEVSTS = 'h011;
  localparam int REG_SRIOV_CTL = 'h020;
  localparam int REG_SRIOV_NUMVF = 'h021;
  localparam int REG_SRIOV_TOTAL = 'h022;
  localparam int REG_VF_BAR0_LO = 'h024;
  localparam int REG_VF_BAR0_HI = 'h025;
  localparam int REG_ATS_CTL = 'h030;
  localparam int REG_ATS_CAP = 'h031;

  int pf_bar_log2 = 20;
  int vf_bar_log2 = 16;

  logic [31:0] command[NUM_FUNCTIONS];
  logic [3:0] cto_code[NUM_FUNCTIONS];
  logic [31:0] bar_lo;
  logic [31:0] bar_hi;
  logic [31:0] vf_bar_lo;
  logic [31:0] vf_bar_hi;
  bit vf_enable;
  int num_vfs;
  bit in_reset[NUM_FUNCTIONS];
  bit ats_enable[NUM_FUNCTIONS];

  function new();
    reset_all();
  endfunction

  function void reset_function(int func);
    command[func]  = '0;
    cto_code[func] = 4'd6;
    ats_enable[func] = 0;
    if (func == 0) begin
      bar_lo = '0;
      bar_hi = '0;
      vf_bar_lo = '0;
      vf_bar_hi = '0;
      vf_enable = 0;
      num_vfs = 0;
      for (int vf = 1; vf < NUM_FUNCTIONS; vf++) reset_function(vf);
    end
  endfunction

  function void reset_all();
    reset_function(0);
    foreach (in_reset[f]) in_reset[f] = 0;
  endfunction

  function bit exists(int func);
    if (func == 0) return 1;
    return vf_enable && func <= num_vfs;
  endfunction

  function bit usable(int func);
    return exists(func) && !in_reset[func];
  endfunction

  function bit bus_master(int func);
    return usable(func) && command[func][2];
  endfunction

  function bit mem_enable(int func);
    return usable(func) && command[func][1];
  endfunction

  function longint unsigned pf_base();
    return {bar_hi, bar_lo & ~((32'd1 << pf_bar_log2) - 1)};
  endfunction

  function longint unsigned vf_base();
    return {vf_bar_hi, vf_bar_lo & ~((32'd1 << (6 + vf_bar_log2)) - 1)};
  endfunction

  function longint unsigned bar_base(int func);
    if (func == 0) return pf_base();
    return vf_base() + 64'(func - 1) * (64'd1 << vf_bar_log2);
  endfunction

  function int bar_log2(int func);
    return (func == 0) ? pf_bar_log2 : vf_bar_log2;
  endfunction

  // Function whose enabled BAR holds addr, or -1
  function int decode(longint unsigned addr);
    if (mem_enable(0) && (addr >> pf_bar_log2) == (pf_base() >> pf_bar_log2)) return 0;
    for (int f = 1; f < NUM_FUNCTIONS; f++) begin
      if (mem_enable(f) && (addr >> vf_bar_log2) == (bar_base(f) >> vf_bar_log2)) return f;
    end
    return -1;
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] be);
    logic [31:0] merged;
    merged = old;
    for (int b = 0; b < 4; b++) if (be[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  // Expected read data; returns 0 when the request is answered UR
  function bit read_value(int func, int reg_num, output logic [31:0] value);
    value = '0;
    if (!usable(func)) return 0;
    unique case (reg_num)
      REG_ID: value = (func == 0) ? 32'h0001_1DF0 : 32'h0002_1DF0;
      REG_COMMAND: value = command[func] & 32'h6;
      REG_DEVCTL: value = {28'd0, cto_code[func]};
      REG_BAR0_LO: if (func == 0) value = (bar_lo & ~((32'd1 << pf_bar_log2) - 1)) | 32'hC;
      REG_BAR0_HI: if (func == 0) value = bar_hi;
      REG_SRIOV_CTL: if (func == 0) value = {31'd0, vf_enable};
      REG_SRIOV_NUMVF: if (func == 0) value = 32'(num_vfs);
      REG_SRIOV_TOTAL: if (func == 0) value = 32'd63;
      REG_VF_BAR0_LO:
      if (func == 0) value = (vf_bar_lo & ~((32'd1 << (6 + vf_bar_log2)) - 1)) | 32'hC;
      REG_VF_BAR0_HI: if (func == 0) value = vf_bar_hi;
      REG_ATS_CTL: value = {31'd0, ats_enable[func]};
      REG_ATS_CAP: value = 32'(INV_QUEUE_DEPTH);
      default: value = '0;
    endcase
    return 1;
  endfunction

  // Applies a write; returns 0 when it is answered UR, 1 otherwise, and sets
  // reset_started when the write starts a function reset
  function bit write_value(int func, int reg_num, logic [31:0] data, logic [3:0] be,
                           output bit reset_started);
    logic [31:0] merged;
    reset_started = 0;
    if (!usable(func)) return 0;
    unique case (reg_num)
      REG_COMMAND: command[func] = merge(command[func], data, be) & 32'h6;
      REG_DEVCTL: begin
        merged = merge({28'd0, cto_code[func]}, data, be);
        cto_code[func] = merged[3:0];
        if (be[1] && data[15]) reset_started = 1;
      end
      REG_BAR0_LO: if (func == 0) bar_lo = merge(bar_lo, data, be);
      REG_BAR0_HI: if (func == 0) bar_hi = merge(bar_hi, data, be);
      REG_SRIOV_CTL:
      if (func == 0 && be[0]) begin
        if (vf_enable && !data[0]) for (int vf = 1; vf < NUM_FUNCTIONS; vf++) reset_function(vf);
        vf_enable = data[0];
      end
      REG_SRIOV_NUMVF:
      if (func == 0 && be[0]) begin
        for (int vf = int'(data[5:0]) + 1; vf < NUM_FUNCTIONS; vf++) reset_function(vf);
        num_vfs = int'(data[5:0]);
      end
      REG_VF_BAR0_LO: if (func == 0) vf_bar_lo = merge(vf_bar_lo, data, be);
      REG_VF_BAR0_HI: if (func == 0) vf_bar_hi = merge(vf_bar_hi, data, be);
      REG_ATS_CTL: if (be[0]) ats_enable[func] = data[0];
      default: ;
    endcase
    return 1;
  endfunction
endclass
