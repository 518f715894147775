// Configuration space, BAR setup and function reset sequencer
//
// Configuration requests are served one at a time: the request is registered, the access
// runs in the next cycle (two cycles later for a DEVSTS read), and the completion waits in
// a register until the transmit queues take it. A function reset that a write starts is
// marked only once its completion has been taken, so the completion is never purged with the
// function's queues. Each function in reset finishes on its own once every unit has been idle
// for it for a few cycles.

`include "fdl_assert.svh"

module fdl_func_manager #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration requests from the receive buffer
    input  logic              cfg_valid_i,
    input  fdl_pkg::rx_beat_t cfg_i,
    output logic              cfg_ready_o,

    // Completions to misc port 0 of the transmit queues
    output logic                                     misc_valid_o,
    output fdl_pkg::txq_desc_t                       misc_desc_o,
    output logic               [fdl_pkg::LINE_W-1:0] misc_line_o,
    input  logic                                     misc_ready_i,

    input logic                     flit_boundary_i,
    input fdl_pkg::func_vec_t       func_busy_i,
    input logic               [5:0] pf_bar_log2_i,
    input logic               [5:0] vf_bar_log2_i,

    output fdl_pkg::bar_cfg_t   bar_cfg_o,
    output fdl_pkg::cto_code_t  cto_code_o     [NUM_FUNCTIONS],
    output fdl_pkg::func_vec_t  func_in_reset_o,
    output fdl_pkg::func_vec_t  ats_enable_o,
    output fdl_pkg::err_event_t err_o
);

  import fdl_pkg::*;

  // Register numbers
  localparam logic [9:0] RegId = 10'h000;
  localparam logic [9:0] RegCommand = 10'h001;
  localparam logic [9:0] RegBar0Lo = 10'h004;
  localparam logic [9:0] RegBar0Hi = 10'h005;
  localparam logic [9:0] RegDevCtl = 10'h010;
  localparam logic [9:0] RegDevSts = 10'h011;
  localparam logic [9:0] RegSriovCtl = 10'h020;
  localparam logic [9:0] RegSriovNumVf = 10'h021;
  localparam logic [9:0] RegSriovTotal = 10'h022;
  localparam logic [9:0] RegVfBar0Lo = 10'h024;
  localparam logic [9:0] RegVfBar0Hi = 10'h025;
  localparam logic [9:0] RegAtsCtl = 10'h030;
  localparam logic [9:0] RegAtsCap = 10'h031;

  localparam logic [15:0] VendorId = 16'h1DF0;
  localparam logic [15:0] PfDeviceId = 16'h0001;
  localparam logic [15:0] VfDeviceId = 16'h0002;
  localparam logic [3:0] BarType = 4'hC;
  localparam logic [31:0] SriovTotal = 32'd63;
  localparam logic [31:0] AtsCap = INV_QUEUE_DEPTH;
  localparam cto_code_t CtoReset = 4'd6;
  localparam int unsigned CommandMem = 1;
  localparam int unsigned CommandMaster = 2;
  localparam int unsigned DevCtlReset = 15;
  localparam logic [12:0] CplByteCount = 13'd4;

  // A reset lasts at least MinResetCycles and ends after QuietCycles without busy
  localparam int unsigned MinResetCycles = 16;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned ElapsedWidth = $clog2(MinResetCycles + 1);
  localparam int unsigned QuietWidth = $clog2(QuietCycles);
  localparam int unsigned ResetBound = 512;

  // The receive buffer still counts a configuration request busy in the cycle after we take
  // it, and busy_q adds a cycle. A DEVSTS read waits these two cycles before it runs, so the
  // pending bit it returns no longer includes the read itself.
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  typedef enum logic [2:0] {
    CFG_START,
    CFG_IDLE,
    CFG_SETTLE,
    CFG_EXEC,
    CFG_RESP
  } cfg_state_e;

  // Function state
  logic [NUM_FUNCTIONS-1:0] mem_enable_q;
  logic [NUM_FUNCTIONS-1:0] bus_master_q;
  logic [NUM_FUNCTIONS-1:0] ats_enable_q;
  cto_code_t cto_q[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0] in_reset_q;
  logic [ElapsedWidth-1:0] elapsed_q[NUM_FUNCTIONS];
  logic [QuietWidth-1:0] quiet_q[NUM_FUNCTIONS];
  logic [NUM_FUNCTIONS-1:0] busy_q;

  // PF state
  logic [31:4] bar_lo_q;
  logic [31:0] bar_hi_q;
  logic [31:4] vf_bar_lo_q;
  logic [31:0] vf_bar_hi_q;
  logic vf_enable_q;
  logic [FUNC_W-1:0] num_vfs_shadow_q;
  logic [FUNC_W-1:0] num_vfs_q;
  logic num_vfs_pending_q;

  // Request and completion
  cfg_state_e state_d, state_q;
  logic [SettleWidth-1:0] settle_q;
  tlp_hdr_t req_hdr_q;
  logic [31:0] req_data_q;
  txq_desc_t cpl_desc_q;
  logic [31:0] cpl_data_q;
  logic [NUM_FUNCTIONS-1:0] reset_pending_q;
  err_event_t err_q;
  logic err_valid_q;

  // Derived
  logic [63:0] pf_mask_q;
  bar_cfg_t bar_cfg_q;
  logic [63:0] vf_mask_q;
  logic [NUM_FUNCTIONS-1:0] exists;
  logic [NUM_FUNCTIONS-1:0] finish;
  logic [NUM_FUNCTIONS-1:0] start_reset;
  logic [NUM_FUNCTIONS-1:0] vf_drop;
  logic num_vfs_apply;

  // ---------------------------------------------------------------------------
  // Existence
  // ---------------------------------------------------------------------------

  // VFs exist while VF enable is set, up to the applied count, and not during a PF reset
  always_comb begin
    exists = '0;
    exists[0] = 1'b1;
    for (int unsigned func = 1; func < NUM_FUNCTIONS; func++) begin
      exists[func] = vf_enable_q && !in_reset_q[0] && (FUNC_W'(func) <= num_vfs_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Request decode and execution
  // ---------------------------------------------------------------------------

  info_cfg_t req_info;
  logic [FUNC_W-1:0] target;
  logic target_valid;
  logic target_ok;
  logic is_write;
  logic is_pf;
  logic [31:0] byte_mask;
  logic [31:0] read_data;
  logic start_self;
  logic start_vfs;
  cto_code_t target_cto;
  logic target_mem;
  logic target_master;
  logic target_ats;
  logic target_busy;
  logic target_in_reset;

  assign req_info = info_cfg_t'(req_hdr_q.info);
  assign target = req_info.target;
  assign target_valid = int'(target) < int'(NUM_FUNCTIONS);
  assign is_write = req_hdr_q.tlp_type == TLP_CFGWR;
  assign is_pf = target == '0;
  assign byte_mask = {
    {8{req_hdr_q.first_be[3]}},
    {8{req_hdr_q.first_be[2]}},
    {8{req_hdr_q.first_be[1]}},
    {8{req_hdr_q.first_be[0]}}
  };

  always_comb begin
    target_cto = CtoReset;
    target_mem = 1'b0;
    target_master = 1'b0;
    target_ats = 1'b0;
    target_busy = 1'b0;
    target_in_reset = 1'b0;
    target_ok = 1'b0;
    if (target_valid) begin
      target_cto = cto_q[target];
      target_mem = mem_enable_q[target];
      target_master = bus_master_q[target];
      target_ats = ats_enable_q[target];
      target_busy = busy_q[target];
      target_in_reset = in_reset_q[target];
      target_ok = exists[target] && !in_reset_q[target];
    end
  end

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Read data
  always_comb begin
    read_data = '0;
    case (req_info.reg_num)
      RegId: read_data = {is_pf ? PfDeviceId : VfDeviceId, VendorId};
      RegCommand: begin
        read_data[CommandMem] = target_mem;
        read_data[CommandMaster] = target_master;
      end
      RegDevCtl: read_data = {28'd0, target_cto};
      RegDevSts: read_data = {30'd0, target_in_reset, target_busy};
      RegBar0Lo: if (is_pf) read_data = {bar_lo_q, BarType} & {pf_mask_q[31:4], 4'hF};
      RegBar0Hi: if (is_pf) read_data = bar_hi_q & pf_mask_q[63:32];
      RegSriovCtl: if (is_pf) read_data = {31'd0, vf_enable_q};
      RegSriovNumVf: if (is_pf) read_data = 32'(num_vfs_shadow_q);
      RegSriovTotal: if (is_pf) read_data = SriovTotal;
      RegVfBar0Lo: if (is_pf) read_data = {vf_bar_lo_q, BarType} & {vf_mask_q[31:4], 4'hF};
      RegVfBar0Hi: if (is_pf) read_data = vf_bar_hi_q & vf_mask_q[63:32];
      RegAtsCtl: read_data = {31'd0, target_ats};
      RegAtsCap: read_data = AtsCap;
      default: read_data = '0;
    endcase
  end

  // Resets a write starts, taken when its completion leaves
  logic [31:0] devctl_written;
  assign devctl_written = merge({28'd0, target_cto}, req_data_q, byte_mask);
  assign start_self = is_write && target_ok && (req_info.reg_num == RegDevCtl) &&
      req_hdr_q.first_be[1] && req_data_q[DevCtlReset];
  assign start_vfs = is_write && target_ok && is_pf && (req_info.reg_num == RegSriovCtl) &&
      req_hdr_q.first_be[0] && !req_data_q[0] && vf_enable_q;

  // Completion
  tlp_hdr_t  cpl_hdr;
  info_cpl_t cpl_info;

  always_comb begin
    cpl_info = '0;
    cpl_info.status = target_ok ? CPL_SC : CPL_UR;
    cpl_info.completer = target;
    cpl_info.byte_count = CplByteCount;
    cpl_info.lower_addr = '0;

    cpl_hdr = '0;
    cpl_hdr.tlp_type = (!is_write && target_ok) ? TLP_CPLD : TLP_CPL;
    cpl_hdr.len_dw = (!is_write && target_ok) ? LEN_W'(1) : '0;
    cpl_hdr.vc = req_hdr_q.vc;
    cpl_hdr.gen = req_hdr_q.gen;
    cpl_hdr.req_id = req_hdr_q.req_id;
    cpl_hdr.tag = req_hdr_q.tag;
    cpl_hdr.info = 64'(cpl_info);
  end

  // Status reads
  info_cfg_t incoming_info;
  logic incoming_status_read;

  assign incoming_info = info_cfg_t'(cfg_i.hdr.info);
  assign incoming_status_read = (cfg_i.hdr.tlp_type == TLP_CFGRD) &&
      (incoming_info.reg_num == RegDevSts);

  // Request state machine
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CFG_START: state_d = CFG_IDLE;
      CFG_IDLE: begin
        if (cfg_valid_i) state_d = incoming_status_read ? CFG_SETTLE : CFG_EXEC;
      end
      CFG_SETTLE: if (settle_q == SettleWidth'(SettleCycles - 1)) state_d = CFG_EXEC;
      CFG_EXEC: state_d = CFG_RESP;
      CFG_RESP: if (misc_ready_i) state_d = CFG_IDLE;
      default: state_d = CFG_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (state_q == CFG_SETTLE) begin
      settle_q <= settle_q + 1'b1;
    end else begin
      settle_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CFG_START;
      reset_pending_q <= '0;
      err_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      err_valid_q <= (state_q == CFG_EXEC) && !target_ok;
      if (state_q == CFG_EXEC) begin
        reset_pending_q <= '0;
        if (start_self) begin
          reset_pending_q[target] <= 1'b1;
          if (is_pf) begin
            reset_pending_q[NUM_FUNCTIONS-1:1] <= exists[NUM_FUNCTIONS-1:1];
          end
        end
        if (start_vfs) begin
          reset_pending_q[NUM_FUNCTIONS-1:1] <= exists[NUM_FUNCTIONS-1:1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i && cfg_ready_o) begin
      req_hdr_q  <= cfg_i.hdr;
      req_data_q <= cfg_i.data[31:0];
    end
    if (state_q == CFG_EXEC) begin
      cpl_desc_q.xlat <= '0;
      cpl_desc_q.func <= target;
      cpl_desc_q.hdr <= cpl_hdr;
      cpl_data_q <= target_ok ? read_data : '0;
      err_q.valid <= 1'b1;
      err_q.func_known <= target_valid;
      err_q.func <= target;
      err_q.code <= ERR_UNSUPPORTED;
      err_q.hdr <= req_hdr_q;
    end
  end

  assign cfg_ready_o  = state_q == CFG_IDLE;
  assign misc_valid_o = state_q == CFG_RESP;
  assign misc_desc_o  = cpl_desc_q;
  assign misc_line_o  = LINE_W'(cpl_data_q);
  always_comb begin
    err_o = err_q;
    err_o.valid = err_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Register writes and function reset
  // ---------------------------------------------------------------------------

  logic config_write;
  assign config_write  = (state_q == CFG_EXEC) && is_write && target_ok;

  // VF count, applied at a flit boundary. VFs above a reduced count are reset.
  assign num_vfs_apply = num_vfs_pending_q && flit_boundary_i;

  always_comb begin
    vf_drop = '0;
    for (int unsigned func = 1; func < NUM_FUNCTIONS; func++) begin
      vf_drop[func] = num_vfs_apply && exists[func] && (FUNC_W'(func) > num_vfs_shadow_q);
    end
  end

  // A reset starts the cycle after its completion was taken. The ready of the transmit
  // queues comes late, so it only goes into a register here and never into the reset and
  // register updates.
  logic cpl_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_taken_q <= 1'b0;
    end else begin
      cpl_taken_q <= misc_valid_o && misc_ready_i;
    end
  end

  assign start_reset = (cpl_taken_q ? reset_pending_q : '0) | vf_drop;

  // The busy vectors are ORed from every unit, so we register them before any use. The
  // quiet count then covers one cycle less, and the registered bit of the latest cycle
  // completes the window, so a reset still ends QuietCycles after the last busy cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= NUM_FUNCTIONS'(func_busy_i);
    end
  end

  // Reset ends after the minimum time and the quiet cycles, and a new start wins over it
  always_comb begin
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      finish[func] = in_reset_q[func] && !start_reset[func] &&
          (elapsed_q[func] == ElapsedWidth'(MinResetCycles)) &&
          (quiet_q[func] == QuietWidth'(QuietCycles - 1)) && !busy_q[func];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '0;
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        elapsed_q[func] <= '0;
        quiet_q[func]   <= '0;
      end
    end else begin
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        if (start_reset[func]) begin
          in_reset_q[func] <= 1'b1;
          elapsed_q[func] <= '0;
          quiet_q[func] <= '0;
        end else if (finish[func]) begin
          in_reset_q[func] <= 1'b0;
        end else if (in_reset_q[func]) begin
          if (elapsed_q[func] != ElapsedWidth'(MinResetCycles)) begin
            elapsed_q[func] <= elapsed_q[func] + 1'b1;
          end
          if (busy_q[func]) begin
            quiet_q[func] <= '0;
          end else if (quiet_q[func] != QuietWidth'(QuietCycles - 1)) begin
            quiet_q[func] <= quiet_q[func] + 1'b1;
          end
        end
      end
    end
  end

  // Per-function registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_enable_q <= '0;
      bus_master_q <= '0;
      ats_enable_q <= '0;
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        cto_q[func] <= CtoReset;
      end
    end else begin
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        if (finish[func]) begin
          mem_enable_q[func] <= 1'b0;
          bus_master_q[func] <= 1'b0;
          ats_enable_q[func] <= 1'b0;
          cto_q[func] <= CtoReset;
        end else if (config_write && (int'(target) == int'(func))) begin
          if ((req_info.reg_num == RegCommand) && req_hdr_q.first_be[0]) begin
            mem_enable_q[func] <= req_data_q[CommandMem];
            bus_master_q[func] <= req_data_q[CommandMaster];
          end
          if (req_info.reg_num == RegDevCtl) begin
            cto_q[func] <= devctl_written[3:0];
          end
          if ((req_info.reg_num == RegAtsCtl) && req_hdr_q.first_be[0]) begin
            ats_enable_q[func] <= req_data_q[0];
          end
        end
      end
    end
  end

  // PF registers
  logic [31:0] bar_lo_written;
  logic [31:0] vf_bar_lo_written;
  assign bar_lo_written = merge({bar_lo_q, 4'h0}, req_data_q, byte_mask);
  assign vf_bar_lo_written = merge({vf_bar_lo_q, 4'h0}, req_data_q, byte_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_lo_q <= '0;
      bar_hi_q <= '0;
      vf_bar_lo_q <= '0;
      vf_bar_hi_q <= '0;
      vf_enable_q <= 1'b0;
      num_vfs_shadow_q <= '0;
      num_vfs_q <= '0;
      num_vfs_pending_q <= 1'b0;
    end else if (finish[0]) begin
      bar_lo_q <= '0;
      bar_hi_q <= '0;
      vf_bar_lo_q <= '0;
      vf_bar_hi_q <= '0;
      vf_enable_q <= 1'b0;
      num_vfs_shadow_q <= '0;
      num_vfs_q <= '0;
      num_vfs_pending_q <= 1'b0;
    end else begin
      if (num_vfs_apply) begin
        num_vfs_q <= num_vfs_shadow_q;
        num_vfs_pending_q <= 1'b0;
      end
      if (config_write && is_pf) begin
        case (req_info.reg_num)
          RegBar0Lo: bar_lo_q <= bar_lo_written[31:4];
          RegBar0Hi: bar_hi_q <= merge(bar_hi_q, req_data_q, byte_mask);
          RegVfBar0Lo: vf_bar_lo_q <= vf_bar_lo_written[31:4];
          RegVfBar0Hi: vf_bar_hi_q <= merge(vf_bar_hi_q, req_data_q, byte_mask);
          RegSriovCtl: if (req_hdr_q.first_be[0]) vf_enable_q <= req_data_q[0];
          RegSriovNumVf: begin
            if (req_hdr_q.first_be[0]) begin
              num_vfs_shadow_q  <= req_data_q[FUNC_W-1:0];
              num_vfs_pending_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // Address masks and the BAR setup are registered, so a write takes effect one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_mask_q <= '0;
      vf_mask_q <= '0;
      bar_cfg_q <= '0;
    end else begin
      pf_mask_q <= '1 << pf_bar_log2_i;
      vf_mask_q <= ((7'(vf_bar_log2_i) + 7'd6) > 7'd63) ? '0 : ('1 << (vf_bar_log2_i + 6'd6));
      bar_cfg_q.pf_bar_base <= {bar_hi_q, bar_lo_q, 4'h0} & pf_mask_q;
      bar_cfg_q.pf_bar_log2 <= pf_bar_log2_i;
      bar_cfg_q.vf_bar_base <= {vf_bar_hi_q, vf_bar_lo_q, 4'h0} & vf_mask_q;
      bar_cfg_q.vf_bar_log2 <= vf_bar_log2_i;
      bar_cfg_q.num_vfs <= num_vfs_q;
      bar_cfg_q.vf_enable <= vf_enable_q && !in_reset_q[0];
      bar_cfg_q.mem_enable <= func_vec_t'(mem_enable_q);
      bar_cfg_q.bus_master <= func_vec_t'(bus_master_q);
    end
  end

  assign bar_cfg_o = bar_cfg_q;

  always_comb begin
    for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
      cto_code_o[func] = cto_q[func];
    end
  end

  assign func_in_reset_o = func_vec_t'(in_reset_q);
  assign ats_enable_o = func_vec_t'(ats_enable_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `FDL_ASSERT(ConfigSingleBeat, cfg_valid_i |-> cfg_i.sop && cfg_i.eop)
  `FDL_ASSERT(ConfigType, cfg_valid_i |-> cfg_i.hdr.tlp_type inside {TLP_CFGRD, TLP_CFGWR})
  `FDL_ASSERT(CompletionHeld, misc_valid_o && !misc_ready_i |=> misc_valid_o && $stable(misc_desc_o
                                                                                           ))
  `FDL_ASSERT(NoWriteInReset, config_write |-> !in_reset_q[target])
  `FDL_ASSERT(ResetOnlyAfterCompletion, (start_reset & ~vf_drop) != '0 |-> cpl_taken_q)
  `FDL_ASSERT(PendingHeldForStart, cpl_taken_q |-> $stable(reset_pending_q))
  `FDL_ASSERT_KNOWN(StateKnown, {state_q, in_reset_q, vf_enable_q, num_vfs_q})
  `FDL_ASSERT(ErrorKnown, err_valid_q |-> !$isunknown(err_q.func))

  // Fields that configuration requests do not use
  logic unused_request;
  assign unused_request = ^{
    cfg_i.data[LINE_W-1:32],
    cfg_i.data_valid,
    req_info.rsvd,
    incoming_info.target,
    incoming_info.rsvd,
    devctl_written[31:4],
    bar_lo_written[3:0],
    vf_bar_lo_written[3:0]
  };

  // Every reset finishes within the function's completion timeout plus 512 cycles
`ifndef SYNTHESIS
  for (genvar func = 0; func < NUM_FUNCTIONS; func++) begin : gen_reset_bound
    longint unsigned age_q;
    longint unsigned limit_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q   <= 0;
        limit_q <= 0;
      end else if (start_reset[func] && !in_reset_q[func]) begin
        age_q   <= 0;
        limit_q <= (longint'(1) << (10 + int'(cto_q[func]))) + longint'(ResetBound);
      end else if (in_reset_q[func]) begin
        age_q <= age_q + 1;
      end
    end

    `FDL_ASSERT(ResetWithinBound, in_reset_q[func] |-> age_q <= limit_q)
    `FDL_ASSERT(ResetMinimumTime, finish[func] |-> age_q >= longint'(MinResetCycles))
  end
`endif

endmodule
