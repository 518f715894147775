// Error and status unit: APB bridge, register file and error log

`include "fdl_assert.svh"

module fdl_err_unit #(
    parameter int unsigned NUM_FUNCTIONS   = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned NUM_ERR_SOURCES = 8,
    parameter int unsigned STAT_INC_W      = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pclk_i,
    input logic preset_ni,

    // APB
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  logic [fdl_pkg::APB_ADDR_W-1:0] paddr_i,
    input  logic [fdl_pkg::APB_DATA_W-1:0] pwdata_i,
    input  logic [                    3:0] pstrb_i,
    input  logic [                    2:0] pprot_i,
    output logic [fdl_pkg::APB_DATA_W-1:0] prdata_o,
    output logic                           pready_o,
    output logic                           pslverr_o,

    // Events and status
    input fdl_pkg::err_event_t                   err_i          [   NUM_ERR_SOURCES],
    input logic                 [STAT_INC_W-1:0] stat_inc_i     [fdl_pkg::NUM_STATS],
    input fdl_pkg::link_state_e                  link_state_i,
    input fdl_pkg::func_vec_t                    func_in_reset_i,

    // Register outputs
    output logic                             sw_link_down_o,
    output logic                             sw_retrain_o,
    output logic                       [7:0] tc_vc_map_o,
    output logic                       [5:0] pf_bar_log2_o,
    output logic                       [5:0] vf_bar_log2_o,
    output fdl_pkg::credit_partition_t       partition_o,
    output logic                             partition_commit_o,
    output fdl_pkg::func_vec_t               func_contained_o,
    output logic                             irq_o
);

  import fdl_pkg::*;

  logic reg_req;
  logic reg_write;
  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] reg_wdata;
  logic [3:0] reg_strb;
  logic reg_rsp_valid;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic reg_error;

  logic [15:0] func_status[NUM_FUNCTIONS];
  logic [15:0] global_status;
  func_vec_t pending;
  func_vec_t contained;
  logic first_valid;
  err_event_t first_event;
  logic logged;
  logic contained_new;
  logic first_new;
  logic clear_func_valid;
  logic [FUNC_W-1:0] clear_func;
  logic clear_global_valid;
  logic [15:0] clear_bits;
  func_vec_t clear_contained;
  logic clear_first;
  func_vec_t contain_en;

  fdl_apb_bridge u_bridge (
      .pclk_i         (pclk_i),
      .preset_ni      (preset_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_o      (reg_req),
      .reg_write_o    (reg_write),
      .reg_addr_o     (reg_addr),
      .reg_wdata_o    (reg_wdata),
      .reg_strb_o     (reg_strb),
      .reg_rsp_valid_i(reg_rsp_valid),
      .reg_rdata_i    (reg_rdata),
      .reg_error_i    (reg_error)
  );

  fdl_reg_file #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .STAT_INC_W   (STAT_INC_W)
  ) u_reg_file (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_i           (reg_req),
      .reg_write_i         (reg_write),
      .reg_addr_i          (reg_addr),
      .reg_wdata_i         (reg_wdata),
      .reg_strb_i          (reg_strb),
      .reg_rsp_valid_o     (reg_rsp_valid),
      .reg_rdata_o         (reg_rdata),
      .reg_error_o         (reg_error),
      .link_state_i        (link_state_i),
      .stat_inc_i          (stat_inc_i),
      .func_in_reset_i     (func_in_reset_i),
      .func_status_i       (func_status),
      .global_status_i     (global_status),
      .pending_i           (pending),
      .contained_i         (contained),
      .first_valid_i       (first_valid),
      .first_event_i       (first_event),
      .logged_i            (logged),
      .contained_new_i     (contained_new),
      .first_new_i         (first_new),
      .clear_func_valid_o  (clear_func_valid),
      .clear_func_o        (clear_func),
      .clear_global_valid_o(clear_global_valid),
      .clear_bits_o        (clear_bits),
      .clear_contained_o   (clear_contained),
      .clear_first_o       (clear_first),
      .contain_en_o        (contain_en),
      .sw_link_down_o      (sw_link_down_o),
      .sw_retrain_o        (sw_retrain_o),
      .tc_vc_map_o         (tc_vc_map_o),
      .pf_bar_log2_o       (pf_bar_log2_o),
      .vf_bar_log2_o       (vf_bar_log2_o),
      .partition_o         (partition_o),
      .partition_commit_o  (partition_commit_o),
      .irq_o               (irq_o)
  );

  fdl_err_log #(
      .NUM_FUNCTIONS  (NUM_FUNCTIONS),
      .NUM_ERR_SOURCES(NUM_ERR_SOURCES)
  ) u_err_log (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .err_i               (err_i),
      .func_in_reset_i     (func_in_reset_i),
      .contain_en_i        (contain_en),
      .clear_func_valid_i  (clear_func_valid),
      .clear_func_i        (clear_func),
      .clear_global_valid_i(clear_global_valid),
      .clear_bits_i        (clear_bits),
      .clear_contained_i   (clear_contained),
      .clear_first_i       (clear_first),
      .func_status_o       (func_status),
      .global_status_o     (global_status),
      .pending_o           (pending),
      .contained_o         (contained),
      .first_valid_o       (first_valid),
      .first_event_o       (first_event),
      .logged_o            (logged),
      .contained_new_o     (contained_new),
      .first_new_o         (first_new)
  );

  assign func_contained_o = contained;

  `FDL_ASSERT_KNOWN(OutputsKnown, {irq_o, func_contained_o, partition_commit_o, sw_retrain_o})

endmodule
