// Register file in the core domain, one access a cycle with a registered response

`include "fdl_assert.svh"

module fdl_reg_file #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned STAT_INC_W = 4,
    parameter fdl_pkg::credit_partition_t PARTITION_RESET = '{
        sh_hdr: 9'd192,
        sh_data: 9'd192,
        ded_hdr_p0: 9'd48,
        ded_data_p0: 9'd24,
        ded_hdr_np0: 9'd48,
        ded_data_np0: 9'd8,
        ded_hdr_p1: 9'd48,
        ded_data_p1: 9'd24,
        ded_hdr_np1: 9'd48,
        ded_data_np1: 9'd8,
        cap_hdr: 9'd192,
        cap_data: 9'd192
    }
) (
    input logic clk_i,
    input logic rst_ni,

    // Access from the bridge
    input  logic                           reg_req_i,
    input  logic                           reg_write_i,
    input  logic [fdl_pkg::APB_ADDR_W-1:0] reg_addr_i,
    input  logic [fdl_pkg::APB_DATA_W-1:0] reg_wdata_i,
    input  logic [                    3:0] reg_strb_i,
    output logic                           reg_rsp_valid_o,
    output logic [fdl_pkg::APB_DATA_W-1:0] reg_rdata_o,
    output logic                           reg_error_o,

    // Status from the block
    input fdl_pkg::link_state_e                  link_state_i,
    input logic                 [STAT_INC_W-1:0] stat_inc_i     [fdl_pkg::NUM_STATS],
    input fdl_pkg::func_vec_t                    func_in_reset_i,

    // Error log
    input  logic                [               15:0] func_status_i       [NUM_FUNCTIONS],
    input  logic                [               15:0] global_status_i,
    input  fdl_pkg::func_vec_t                        pending_i,
    input  fdl_pkg::func_vec_t                        contained_i,
    input  logic                                      first_valid_i,
    input  fdl_pkg::err_event_t                       first_event_i,
    input  logic                                      logged_i,
    input  logic                                      contained_new_i,
    input  logic                                      first_new_i,
    output logic                                      clear_func_valid_o,
    output logic                [fdl_pkg::FUNC_W-1:0] clear_func_o,
    output logic                                      clear_global_valid_o,
    output logic                [               15:0] clear_bits_o,
    output fdl_pkg::func_vec_t                        clear_contained_o,
    output logic                                      clear_first_o,
    output fdl_pkg::func_vec_t                        contain_en_o,

    // Controls
    output logic                             sw_link_down_o,
    output logic                             sw_retrain_o,
    output logic                       [7:0] tc_vc_map_o,
    output logic                       [5:0] pf_bar_log2_o,
    output logic                       [5:0] vf_bar_log2_o,
    output fdl_pkg::credit_partition_t       partition_o,
    output logic                             partition_commit_o,
    output logic                             irq_o
);

  import fdl_pkg::*;

  // Word offsets (byte offset / 4)
  localparam logic [13:0] AddrId = 14'h000;
  localparam logic [13:0] AddrVersion = 14'h001;
  localparam logic [13:0] AddrCtrl = 14'h002;
  localparam logic [13:0] AddrLinkStatus = 14'h003;
  localparam logic [13:0] AddrTcVcMap = 14'h004;
  localparam logic [13:0] AddrBarSize = 14'h005;
  localparam logic [13:0] AddrPartShared = 14'h008;
  localparam logic [13:0] AddrPartP0 = 14'h009;
  localparam logic [13:0] AddrPartNp0 = 14'h00A;
  localparam logic [13:0] AddrPartP1 = 14'h00B;
  localparam logic [13:0] AddrPartNp1 = 14'h00C;
  localparam logic [13:0] AddrPartCap = 14'h00D;
  localparam logic [13:0] AddrPartCommit = 14'h00E;
  localparam logic [13:0] AddrIrqStatus = 14'h010;
  localparam logic [13:0] AddrIrqEnable = 14'h011;
  localparam logic [13:0] AddrGlobalErr = 14'h012;
  localparam logic [13:0] AddrFirstInfo = 14'h014;
  localparam logic [13:0] AddrFirstHdr0 = 14'h015;
  localparam logic [13:0] AddrFirstHdr1 = 14'h016;
  localparam logic [13:0] AddrFirstHdr2 = 14'h017;
  localparam logic [13:0] AddrFirstHdr3 = 14'h018;
  localparam logic [13:0] AddrStatBase = 14'h020;
  localparam logic [13:0] AddrContainEn0 = 14'h040;
  localparam logic [13:0] AddrContainEn1 = 14'h041;
  localparam logic [13:0] AddrContained0 = 14'h042;
  localparam logic [13:0] AddrContained1 = 14'h043;
  localparam logic [13:0] AddrFuncReset0 = 14'h044;
  localparam logic [13:0] AddrFuncReset1 = 14'h045;
  localparam logic [13:0] AddrPending0 = 14'h046;
  localparam logic [13:0] AddrPending1 = 14'h047;
  localparam logic [7:0] FuncStatusPage = 8'h04;

  localparam logic [31:0] IdValue = 32'h0F10_1DF0;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam logic [7:0] TcVcMapReset = 8'hF0;
  localparam logic [5:0] PfBarLog2Reset = 6'd20;
  localparam logic [5:0] VfBarLog2Reset = 6'd16;
  localparam int unsigned NumIrq = 3;
  localparam int unsigned IrqError = 0;
  localparam int unsigned IrqContain = 1;
  localparam int unsigned IrqFirst = 2;

  logic [13:0] word;
  logic aligned;
  logic write;
  logic [31:0] byte_mask;
  logic [31:0] set_bits;
  logic is_stat;
  logic is_func_status;
  logic [3:0] stat_index;
  logic [5:0] func_index;

  logic sw_link_down_q;
  logic sw_retrain_q;
  logic [7:0] tc_vc_map_q;
  logic [5:0] pf_bar_log2_q;
  logic [5:0] vf_bar_log2_q;
  credit_partition_t partition_q;
  logic partition_commit_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic irq_q;
  func_vec_t contain_en_q;
  logic [STAT_INC_W-1:0] stat_inc_q[NUM_STATS];
  logic [31:0] stat_count_q[NUM_STATS];

  logic [31:0] read_data;
  logic read_error;
  logic rsp_valid_q;
  logic [31:0] rdata_q;
  logic rsp_error_q;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Two 9-bit fields at bits 8:0 and 24:16
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [17:0] pair_write(logic [8:0] high_old, logic [8:0] low_old,
                                             logic [31:0] data, logic [31:0] mask);
    logic [31:0] merged;
    merged = merge({7'd0, high_old, 7'd0, low_old}, data, mask);
    return {merged[24:16], merged[8:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode
  assign word = reg_addr_i[APB_ADDR_W-1:2];
  assign aligned = reg_addr_i[1:0] == 2'b00;
  assign write = reg_req_i && reg_write_i && aligned;
  assign byte_mask = {
    {8{reg_strb_i[3]}}, {8{reg_strb_i[2]}}, {8{reg_strb_i[1]}}, {8{reg_strb_i[0]}}
  };
  assign set_bits = reg_wdata_i & byte_mask;
  assign is_stat = word[13:4] == AddrStatBase[13:4];
  assign stat_index = word[3:0];
  assign is_func_status = word[13:6] == FuncStatusPage;
  assign func_index = word[5:0];

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_link_down_q <= 1'b0;
      sw_retrain_q <= 1'b0;
      tc_vc_map_q <= TcVcMapReset;
      pf_bar_log2_q <= PfBarLog2Reset;
      vf_bar_log2_q <= VfBarLog2Reset;
      partition_q <= PARTITION_RESET;
      partition_commit_q <= 1'b0;
      irq_enable_q <= '0;
      contain_en_q <= '0;
    end else begin
      sw_retrain_q <= 1'b0;
      partition_commit_q <= 1'b0;
      if (write) begin
        case (word)
          AddrCtrl: begin
            if (reg_strb_i[0]) begin
              sw_link_down_q <= reg_wdata_i[0];
              sw_retrain_q   <= reg_wdata_i[1];
            end
          end
          AddrTcVcMap: tc_vc_map_q <= 8'(merge(32'(tc_vc_map_q), reg_wdata_i, byte_mask));
          AddrBarSize: begin
            pf_bar_log2_q <= reg_strb_i[0] ? reg_wdata_i[5:0] : pf_bar_log2_q;
            vf_bar_log2_q <= reg_strb_i[1] ? reg_wdata_i[13:8] : vf_bar_log2_q;
          end
          AddrPartShared: begin
            {partition_q.sh_data, partition_q.sh_hdr} <=
                pair_write(partition_q.sh_data, partition_q.sh_hdr, reg_wdata_i, byte_mask);
          end
          AddrPartP0: begin
            {partition_q.ded_data_p0, partition_q.ded_hdr_p0} <=
                pair_write(partition_q.ded_data_p0, partition_q.ded_hdr_p0, reg_wdata_i, byte_mask);
          end
          AddrPartNp0: begin
            {partition_q.ded_data_np0, partition_q.ded_hdr_np0} <= pair_write(
                partition_q.ded_data_np0, partition_q.ded_hdr_np0, reg_wdata_i, byte_mask);
          end
          AddrPartP1: begin
            {partition_q.ded_data_p1, partition_q.ded_hdr_p1} <=
                pair_write(partition_q.ded_data_p1, partition_q.ded_hdr_p1, reg_wdata_i, byte_mask);
          end
          AddrPartNp1: begin
            {partition_q.ded_data_np1, partition_q.ded_hdr_np1} <= pair_write(
                partition_q.ded_data_np1, partition_q.ded_hdr_np1, reg_wdata_i, byte_mask);
          end
          AddrPartCap: begin
            {partition_q.cap_data, partition_q.cap_hdr} <=
                pair_write(partition_q.cap_data, partition_q.cap_hdr, reg_wdata_i, byte_mask);
          end
          AddrPartCommit: partition_commit_q <= set_bits[0];
          AddrIrqEnable: irq_enable_q <= NumIrq'(merge(32'(irq_enable_q), reg_wdata_i, byte_mask));
          AddrContainEn0: contain_en_q[31:0] <= merge(contain_en_q[31:0], reg_wdata_i, byte_mask);
          AddrContainEn1: contain_en_q[63:32] <= merge(contain_en_q[63:32], reg_wdata_i, byte_mask);
          default: ;
        endcase
      end
    end
  end

  // Interrupt status, a new event wins over a clear in the same cycle
  logic [NumIrq-1:0] irq_status_d;

  always_comb begin
    irq_status_d = irq_status_q;
    if (write && (word == AddrIrqStatus)) begin
      irq_status_d = irq_status_d & ~set_bits[NumIrq-1:0];
    end
    irq_status_d[IrqError]   = irq_status_d[IrqError] | logged_i;
    irq_status_d[IrqContain] = irq_status_d[IrqContain] | contained_new_i;
    irq_status_d[IrqFirst]   = irq_status_d[IrqFirst] | first_new_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  // Event counters take several events a cycle and saturate. A write clears the counter
  // but keeps the events of that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NUM_STATS; index++) begin
        stat_inc_q[index]   <= '0;
        stat_count_q[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < NUM_STATS; index++) begin
        logic [32:0] sum;
        sum = 33'(stat_count_q[index]) + 33'(stat_inc_q[index]);
        stat_inc_q[index] <= stat_inc_i[index];
        if (write && is_stat && (stat_index == 4'(index))) begin
          stat_count_q[index] <= 32'(stat_inc_q[index]);
        end else if (sum[32]) begin
          stat_count_q[index] <= '1;
        end else begin
          stat_count_q[index] <= sum[31:0];
        end
      end
    end
  end

  // Clears toward the error log
  assign clear_func_valid_o = write && is_func_status;
  assign clear_func_o = func_index;
  assign clear_global_valid_o = write && (word == AddrGlobalErr);
  assign clear_bits_o = set_bits[15:0];
  assign clear_first_o = write && (word == AddrFirstInfo) && set_bits[0];

  always_comb begin
    clear_contained_o = '0;
    if (write && (word == AddrContained0)) begin
      clear_contained_o[31:0] = set_bits;
    end
    if (write && (word == AddrContained1)) begin
      clear_contained_o[63:32] = set_bits;
    end
  end

  // Read
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (is_stat) begin
      read_data = stat_count_q[stat_index];
    end else if (is_func_status) begin
      if (int'(func_index) < int'(NUM_FUNCTIONS)) begin
        read_data = 32'(func_status_i[func_index]);
      end
    end else begin
      case (word)
        AddrId: read_data = IdValue;
        AddrVersion: read_data = VersionValue;
        AddrCtrl: read_data = {31'd0, sw_link_down_q};
        AddrLinkStatus: read_data = {30'd0, link_state_i};
        AddrTcVcMap: read_data = {24'd0, tc_vc_map_q};
        AddrBarSize: read_data = {18'd0, vf_bar_log2_q, 2'd0, pf_bar_log2_q};
        AddrPartShared: read_data = {7'd0, partition_q.sh_data, 7'd0, partition_q.sh_hdr};
        AddrPartP0: read_data = {7'd0, partition_q.ded_data_p0, 7'd0, partition_q.ded_hdr_p0};
        AddrPartNp0: read_data = {7'd0, partition_q.ded_data_np0, 7'd0, partition_q.ded_hdr_np0};
        AddrPartP1: read_data = {7'd0, partition_q.ded_data_p1, 7'd0, partition_q.ded_hdr_p1};
        AddrPartNp1: read_data = {7'd0, partition_q.ded_data_np1, 7'd0, partition_q.ded_hdr_np1};
        AddrPartCap: read_data = {7'd0, partition_q.cap_data, 7'd0, partition_q.cap_hdr};
        AddrPartCommit: read_data = '0;
        AddrIrqStatus: read_data = 32'(irq_status_q);
        AddrIrqEnable: read_data = 32'(irq_enable_q);
        AddrGlobalErr: read_data = {16'd0, global_status_i};
        AddrFirstInfo: begin
          read_data = {
            18'd0,
            first_event_i.func,
            first_event_i.code,
            1'b0,
            ERR_UNCORRECTABLE[first_event_i.code],
            first_event_i.func_known,
            first_valid_i
          };
          if (!first_valid_i) begin
            read_data = '0;
          end
        end
        AddrContainEn0: read_data = contain_en_q[31:0];
        AddrContainEn1: read_data = contain_en_q[63:32];
        AddrContained0: read_data = contained_i[31:0];
        AddrContained1: read_data = contained_i[63:32];
        AddrFuncReset0: read_data = func_in_reset_i[31:0];
        AddrFuncReset1: read_data = func_in_reset_i[63:32];
        AddrPending0: read_data = pending_i[31:0];
        AddrPending1: read_data = pending_i[63:32];
        AddrFirstHdr0: read_data = first_valid_i ? first_event_i.hdr[31:0] : '0;
        AddrFirstHdr1: read_data = first_valid_i ? first_event_i.hdr[63:32] : '0;
        AddrFirstHdr2: read_data = first_valid_i ? first_event_i.hdr[95:64] : '0;
        AddrFirstHdr3: read_data = first_valid_i ? first_event_i.hdr[127:96] : '0;
        default: read_error = 1'b1;
      endcase
    end
    if (!aligned) begin
      read_data  = '0;
      read_error = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= reg_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_req_i) begin
      rdata_q <= reg_write_i ? '0 : read_data;
      rsp_error_q <= read_error;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rdata_o = rdata_q;
  assign reg_error_o = rsp_error_q;

  assign sw_link_down_o = sw_link_down_q;
  assign sw_retrain_o = sw_retrain_q;
  assign tc_vc_map_o = tc_vc_map_q;
  assign pf_bar_log2_o = pf_bar_log2_q;
  assign vf_bar_log2_o = vf_bar_log2_q;
  assign partition_o = partition_q;
  assign partition_commit_o = partition_commit_q;
  assign irq_o = irq_q;

  // The log's valid bit is read from first_valid_i
  logic unused_first_valid;
  assign unused_first_valid = first_event_i.valid;
  assign contain_en_o = contain_en_q & func_vec_t'((65'd1 << NUM_FUNCTIONS) - 1);

  `FDL_ASSERT(ResponseEveryRequest, reg_req_i |=> rsp_valid_q)
  `FDL_ASSERT(CommitIsPulse, partition_commit_q |=> !partition_commit_q || $past(write))
  `FDL_ASSERT_KNOWN(ControlKnown, {irq_q, irq_status_q, sw_link_down_q, partition_commit_q})
  `FDL_ASSERT(RequestKnown, reg_req_i |-> !$isunknown({reg_write_i, reg_addr_i}))

endmodule
