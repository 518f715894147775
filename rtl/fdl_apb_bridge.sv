// APB4 slave carried across to the core clock, one access at a time
//
// The APB half holds the access in its own registers and raises a request level; the core
// half sees it through a synchronizer, runs the access on the register file and answers with
// an acknowledge level that follows the request down again (four-phase handshake). The
// command and the read data sit still in their registers while the levels cross, so only
// the levels go through synchronizers. After an APB reset the APB half runs an abort
// handshake before it takes the next access, so the core half drops whatever it was doing
// and a request left half-way by the reset can never be mistaken for a new one.

`include "fdl_assert.svh"

module fdl_apb_bridge
  import fdl_pkg::*;
(
    // APB side
    input  logic                  pclk_i,
    input  logic                  preset_ni,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Core side
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  reg_req_o,
    output logic                  reg_write_o,
    output logic [APB_ADDR_W-1:0] reg_addr_o,
    output logic [APB_DATA_W-1:0] reg_wdata_o,
    output logic [           3:0] reg_strb_o,
    input  logic                  reg_rsp_valid_i,
    input  logic [APB_DATA_W-1:0] reg_rdata_i,
    input  logic                  reg_error_i
);

  // An access that still sees the core in reset after this many cycles ends with PSLVERR.
  // It covers the synchronizer, so an access in the first cycle after core reset goes through.
  localparam int unsigned SyncStages = 2;
  localparam logic [1:0] CoreDownWait = 2'(SyncStages + 1);

  typedef enum logic [1:0] {
    APB_ABORT,
    APB_RELEASE,
    APB_IDLE,
    APB_REQUEST
  } apb_state_e;

  // ---------------------------------------------------------------------------
  // APB half
  // ---------------------------------------------------------------------------

  apb_state_e apb_state_d, apb_state_q;
  logic request_d, request_q;
  logic abort_d, abort_q;
  logic [1:0] wait_d, wait_q;
  logic pready_d, pready_q;
  logic pslverr_d, pslverr_q;
  logic [APB_DATA_W-1:0] prdata_d, prdata_q;

  // Command held for the core, written only while no request is up
  logic cmd_write_q;
  logic [APB_ADDR_W-1:0] cmd_addr_q;
  logic [APB_DATA_W-1:0] cmd_wdata_q;
  logic [3:0] cmd_strb_q;

  logic core_up_sync;
  logic ack_sync;
  logic abort_ack_sync;
  logic pending;
  logic core_down;
  logic capture;
  logic complete;
  logic complete_error;

  // Core half outputs seen by the APB half
  logic ack_q;
  logic abort_ack_q;
  logic [APB_DATA_W-1:0] rsp_rdata_q;
  logic rsp_error_q;

  // Core reset through a synchronizer of our own. Its reset value says the core is up, so
  // that an APB reset alone never fails an access while the synchronizer refills.
  fdl_sync #(
      .WIDTH(1),
      .STAGES(SyncStages),
      .RESET_VALUE(1'b1)
  ) u_core_up_sync (
      .clk_i (pclk_i),
      .rst_ni(preset_ni),
      .d_i   (rst_ni),
      .q_o   (core_up_sync)
  );

  fdl_sync #(
      .WIDTH(1),
      .STAGES(SyncStages),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(preset_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  fdl_sync #(
      .WIDTH(1),
      .STAGES(SyncStages),
      .RESET_VALUE(1'b0)
  ) u_abort_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(preset_ni),
      .d_i   (abort_ack_q),
      .q_o   (abort_ack_sync)
  );

  assign pending   = psel_i && !pready_q;
  assign core_down = !core_up_sync && (wait_q == CoreDownWait);

  // Handshake
  always_comb begin
    apb_state_d = apb_state_q;
    request_d = request_q;
    abort_d = abort_q;
    capture = 1'b0;
    complete = 1'b0;
    complete_error = 1'b0;

    unique case (apb_state_q)
      APB_ABORT: begin
        abort_d = 1'b1;
        if (abort_ack_sync) begin
          abort_d = 1'b0;
          apb_state_d = APB_RELEASE;
        end
      end
      APB_RELEASE: begin
        if (!abort_ack_sync) begin
          apb_state_d = APB_IDLE;
        end
      end
      APB_IDLE: begin
        if (pending && core_up_sync && !ack_sync) begin
          capture = 1'b1;
          request_d = 1'b1;
          apb_state_d = APB_REQUEST;
        end
      end
      APB_REQUEST: begin
        if (ack_sync) begin
          complete = 1'b1;
          request_d = 1'b0;
          apb_state_d = APB_IDLE;
        end else if (core_down) begin
          // The core went into reset under us. The abort keeps a late look at the dropped
          // request from being taken for a new one.
          complete_error = 1'b1;
          request_d = 1'b0;
          abort_d = 1'b1;
          apb_state_d = APB_ABORT;
        end
      end
    endcase

    if (pending && core_down && (apb_state_q != APB_REQUEST)) begin
      complete_error = 1'b1;
    end
  end

  // Completion
  always_comb begin
    pready_d  = complete || complete_error;
    pslverr_d = complete_error || (complete && rsp_error_q);
    prdata_d  = complete ? rsp_rdata_q : '0;
    wait_d    = '0;
    if (pending && !pready_d && (wait_q != CoreDownWait)) begin
      wait_d = wait_q + 1'b1;
    end else if (pending && !pready_d) begin
      wait_d = wait_q;
    end
  end

  always_ff @(posedge pclk_i or negedge preset_ni) begin
    if (!preset_ni) begin
      apb_state_q <= APB_ABORT;
      request_q   <= 1'b0;
      abort_q     <= 1'b1;
      wait_q      <= '0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      request_q   <= request_d;
      abort_q     <= abort_d;
      wait_q      <= wait_d;
      pready_q    <= pready_d;
      pslverr_q   <= pslverr_d;
      prdata_q    <= prdata_d;
    end
  end

  always_ff @(posedge pclk_i) begin
    if (capture) begin
      cmd_write_q <= pwrite_i;
      cmd_addr_q  <= paddr_i;
      cmd_wdata_q <= pwdata_i;
      cmd_strb_q  <= pwrite_i ? pstrb_i : 4'h0;
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // Protection bits are accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^{pprot_i, penable_i};

  // ---------------------------------------------------------------------------
  // Core half
  // ---------------------------------------------------------------------------

  logic request_sync;
  logic abort_sync;
  logic issued_q;
  logic start;
  logic reg_req_q;
  logic reg_write_q;
  logic [APB_ADDR_W-1:0] reg_addr_q;
  logic [APB_DATA_W-1:0] reg_wdata_q;
  logic [3:0] reg_strb_q;

  fdl_sync #(
      .WIDTH(1),
      .STAGES(SyncStages),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (request_q),
      .q_o   (request_sync)
  );

  fdl_sync #(
      .WIDTH(1),
      .STAGES(SyncStages),
      .RESET_VALUE(1'b0)
  ) u_abort_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (abort_q),
      .q_o   (abort_sync)
  );

  assign start = request_sync && !issued_q && !abort_sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q    <= 1'b0;
      reg_req_q   <= 1'b0;
      ack_q       <= 1'b0;
      abort_ack_q <= 1'b0;
    end else if (abort_sync) begin
      issued_q    <= 1'b0;
      reg_req_q   <= 1'b0;
      ack_q       <= 1'b0;
      abort_ack_q <= 1'b1;
    end else begin
      abort_ack_q <= 1'b0;
      reg_req_q   <= start;
      if (start) begin
        issued_q <= 1'b1;
      end else if (!request_sync) begin
        issued_q <= 1'b0;
      end
      if (reg_rsp_valid_i) begin
        ack_q <= 1'b1;
      end else if (!request_sync) begin
        ack_q <= 1'b0;
      end
    end
  end

  // The command registers of the APB half have been still for the synchronizer's depth
  // when the request level arrives, so they are sampled here without a synchronizer.
  always_ff @(posedge clk_i) begin
    if (start) begin
      reg_write_q <= cmd_write_q;
      reg_addr_q  <= cmd_addr_q;
      reg_wdata_q <= cmd_wdata_q;
      reg_strb_q  <= cmd_strb_q;
    end
    if (reg_rsp_valid_i && !abort_sync) begin
      rsp_rdata_q <= reg_rdata_i;
      rsp_error_q <= reg_error_i;
    end
  end

  assign reg_req_o   = reg_req_q;
  assign reg_write_o = reg_write_q;
  assign reg_addr_o  = reg_addr_q;
  assign reg_wdata_o = reg_wdata_q;
  assign reg_strb_o  = reg_strb_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `FDL_ASSERT_CLK(ReadyOnlyInTransfer, pready_q |-> psel_i, pclk_i, preset_ni)
  `FDL_ASSERT_CLK(OneReadyPerTransfer, pready_q |=> !pready_q, pclk_i, preset_ni)
  `FDL_ASSERT_CLK(NoRequestDuringAbort, !(request_q && abort_q), pclk_i, preset_ni)
  `FDL_ASSERT_CLK(CommandStillWhileRequest, request_q && $past(request_q) |-> $stable
                                            ({cmd_write_q, cmd_addr_q}), pclk_i, preset_ni)
  `FDL_ASSERT_CLK(ApbStateKnown, !$isunknown({apb_state_q, pready_q, pslverr_q}), pclk_i, preset_ni)
  `FDL_ASSERT(ResponseFollowsRequest, reg_rsp_valid_i |-> $past(reg_req_q))
  `FDL_ASSERT(OneRequestPerLevel, reg_req_q |-> issued_q)
  `FDL_ASSERT(AckOnlyAfterIssue, ack_q |-> issued_q || abort_sync || !request_sync)
  `FDL_ASSERT_KNOWN(CoreControlKnown, {reg_req_q, ack_q, abort_ack_q, issued_q})
  `FDL_COVER(AbortWhileIssued, abort_sync && issued_q)

endmodule
