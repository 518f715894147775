// Receive buffer input: the two request lanes from the unpacker, each into its
// own two-entry FIFO, with the BAR decode that names the target function of
// every arriving TLP. Both FIFOs are pushed and popped together, so a pair of
// beats stays a pair. The arrivals are reported for the function counts, and
// the credits each TLP takes as it enters.

`include "fdl_assert.svh"

module fdl_rx_input #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    // Request lanes from the unpacker
    input  logic              req0_valid_i,
    input  fdl_pkg::rx_beat_t req0_i,
    output logic              req0_ready_o,
    input  logic              req1_valid_i,
    input  fdl_pkg::rx_beat_t req1_i,
    output logic              req1_ready_o,

    input fdl_pkg::bar_cfg_t bar_cfg_i,

    // Head pair of the lane FIFOs
    output fdl_rx_pkg::rx_lane_t [1:0] head_o,
    output logic                       head_valid_o,
    input  logic                       head_pop_i,

    // Pairs in the lane FIFOs, and a pair entering in this cycle
    output logic [1:0] pair_count_o,
    output logic       pair_push_o,

    // Arrivals, one per lane: a TLP of a known function, and a non-posted TLP
    output logic [1:0]                      arrive_known_o,
    output logic [1:0][fdl_pkg::FUNC_W-1:0] arrive_func_o,
    output logic [1:0]                      np_arrive_o,
    output logic [1:0]                      np_arrive_vc_o,
    output logic [1:0]                      inv_arrive_o,

    // Credits taken, one report per TLP
    output fdl_pkg::credit_free_t credit_take_o[2]
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  // ---------------------------------------------------------------------------
  // Input pairs

  rx_lane_t [1:0] lane_in;
  rx_lane_t [1:0] head;
  logic [FUNC_W:0] in_target0, in_target1;
  logic pair_push;
  logic pair_ready;
  logic [1:0] enter;
  logic head_valid;
  logic head_pop;

  assign head_o = head;
  assign head_valid_o = head_valid;
  assign head_pop = head_pop_i;

  assign lane_in[0].valid = req0_valid_i;
  assign lane_in[0].beat = req0_i;
  assign lane_in[0].target = in_target0;
  assign lane_in[1].valid = req1_valid_i;
  assign lane_in[1].beat = req1_i;
  assign lane_in[1].target = in_target1;
  assign pair_push = req0_valid_i || req1_valid_i;

  // A TLP enters with its first beat
  assign enter[0] = req0_valid_i && pair_ready && req0_i.sop;
  assign enter[1] = req1_valid_i && pair_ready && req1_i.sop;

  // A procedural block, unlike an assign, also wakes on the BAR registers that
  // the decode reads
  always_comb begin
    in_target0 = target_of(req0_i.hdr);
    in_target1 = target_of(req1_i.hdr);
  end

  // Credits are taken as a TLP enters, in that cycle, so that every take of a
  // link session reaches the credit manager before link down ends the session
  always_comb begin
    credit_take_o[0].valid  = enter[0];
    credit_take_o[0].is_np  = is_non_posted(req0_i.hdr.tlp_type);
    credit_take_o[0].vc     = req0_i.hdr.vc;
    credit_take_o[0].shared = req0_i.hdr.sh;
    credit_take_o[0].lines  = tlp_num_lines(req0_i.hdr);
    credit_take_o[1].valid  = enter[1];
    credit_take_o[1].is_np  = is_non_posted(req1_i.hdr.tlp_type);
    credit_take_o[1].vc     = req1_i.hdr.vc;
    credit_take_o[1].shared = req1_i.hdr.sh;
    credit_take_o[1].lines  = tlp_num_lines(req1_i.hdr);
  end

  // Function counts start as a TLP enters, so that a function reset cannot end
  // while one of its TLPs waits in the input pipeline. The dispatch registers
  // the arrivals and shows them busy until they are counted.
  assign arrive_known_o[0] = enter[0] && lane_in[0].target[FUNC_W];
  assign arrive_known_o[1] = enter[1] && lane_in[1].target[FUNC_W];
  assign arrive_func_o[0]  = lane_in[0].target[FUNC_W-1:0];
  assign arrive_func_o[1]  = lane_in[1].target[FUNC_W-1:0];

  // Bus master enables gate DMA, not this unit
  logic unused_inputs;
  assign unused_inputs = ^bar_cfg_i.bus_master;

  // Both lanes share one ready, so the link order of the two lanes is kept. A
  // TLP stays on its lane from first beat to last, and when both lanes start a
  // TLP in one cycle, lane 0 holds the earlier one.
  assign req0_ready_o  = pair_ready;
  assign req1_ready_o  = pair_ready;

  // One FIFO per lane, pushed and popped together
  logic [1:0] lane_ready;
  logic [1:0] lane_head_valid;
  logic [1:0][1:0] lane_count;
  logic [1:0] unused_lane1_count;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_fifo
    fdl_fifo #(
        .WIDTH($bits(rx_lane_t)),
        .DEPTH(2)
    ) u_lane_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (pair_push),
        .in_ready_o (lane_ready[lane]),
        .in_data_i  (lane_in[lane]),
        .out_valid_o(lane_head_valid[lane]),
        .out_ready_i(head_pop),
        .out_data_o (head[lane]),
        .count_o    (lane_count[lane])
    );
  end

  assign pair_ready = lane_ready[0];
  assign head_valid = lane_head_valid[0];
  assign pair_count_o = lane_count[0];
  assign pair_push_o = pair_push && pair_ready;
  assign unused_lane1_count = lane_count[1];

  `FDL_ASSERT(LaneFifosAgree,
              lane_ready[0] == lane_ready[1] && lane_head_valid[0] == lane_head_valid[1])

  // ---------------------------------------------------------------------------
  // BAR decode of arriving TLPs, on configuration registered one cycle late

  logic [AXI_ADDR_W-1:0] pf_base_q, pf_mask_q, vf_base_q, vf_mask_q;
  logic [5:0] vf_shift_q;
  logic [FUNC_W-1:0] num_vfs_q;
  logic vf_enable_q;
  logic [NUM_FUNCTIONS-1:0] mem_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_base_q    <= '0;
      pf_mask_q    <= '0;
      vf_base_q    <= '0;
      vf_mask_q    <= '0;
      vf_shift_q   <= '0;
      num_vfs_q    <= '0;
      vf_enable_q  <= 1'b0;
      mem_enable_q <= '0;
    end else begin
      pf_base_q    <= bar_cfg_i.pf_bar_base;
      pf_mask_q    <= '1 << bar_cfg_i.pf_bar_log2;
      vf_base_q    <= bar_cfg_i.vf_bar_base;
      vf_mask_q    <= '1 << (bar_cfg_i.vf_bar_log2 + 6'd6);
      vf_shift_q   <= bar_cfg_i.vf_bar_log2;
      num_vfs_q    <= bar_cfg_i.num_vfs;
      vf_enable_q  <= bar_cfg_i.vf_enable;
      mem_enable_q <= bar_cfg_i.mem_enable[NUM_FUNCTIONS-1:0];
    end
  end

  // Target function of a request: BAR hit for memory requests, the named
  // function for configuration, invalidation and message requests. Header
  // views are read in part, so unused bits are waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FUNC_W:0] target_of(tlp_hdr_t hdr);
    info_mem_t mem;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ADDR_W-1:0] shifted;
    logic [FUNC_W-1:0] vf_index;
    logic [FUNC_W:0] vf_func;
    logic pf_hit;
    logic vf_hit;
    logic known;
    logic [FUNC_W-1:0] func;
    info_cfg_t cfg;
    info_inv_t inv;
    info_msg_t msg;
    mem = info_mem_t'(hdr.info);
    cfg = info_cfg_t'(hdr.info);
    inv = info_inv_t'(hdr.info);
    msg = info_msg_t'(hdr.info);
    addr = {mem.addr_dw, 2'b00};
    shifted = addr >> vf_shift_q;
    vf_index = shifted[FUNC_W-1:0];
    vf_func = {1'b0, vf_index} + 1'b1;
    pf_hit = (((addr ^ pf_base_q) & pf_mask_q) == '0) && mem_enable_q[0];
    vf_hit = (((addr ^ vf_base_q) & vf_mask_q) == '0) && vf_enable_q
        && (vf_index < num_vfs_q) && (32'(vf_func) < NUM_FUNCTIONS)
        && mem_enable_q[vf_func[FUNC_W-1:0]];
    known = 1'b0;
    func = '0;
    unique case (hdr.tlp_type)
      TLP_MWR, TLP_MRD: begin
        known = pf_hit || vf_hit;
        func  = pf_hit ? '0 : vf_func[FUNC_W-1:0];
      end
      TLP_CFGRD, TLP_CFGWR: begin
        known = 1'b1;
        func  = cfg.target;
      end
      TLP_INV_REQ: begin
        known = 1'b1;
        func  = inv.target;
      end
      TLP_MSG, TLP_MSGD: begin
        known = 1'b1;
        func  = msg.target;
      end
      default: known = 1'b0;
    endcase
    if (32'(func) >= NUM_FUNCTIONS) begin
      known = 1'b0;
    end
    return {known, func};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  // ---------------------------------------------------------------------------
  // Non-posted arrivals, counted by VC for the link-down drop

  assign np_arrive_o[0] = enter[0] && is_non_posted(req0_i.hdr.tlp_type);
  assign np_arrive_o[1] = enter[1] && is_non_posted(req1_i.hdr.tlp_type);
  assign np_arrive_vc_o = {req1_i.hdr.vc, req0_i.hdr.vc};

  // Invalidation requests and completions, on the same VCs
  assign inv_arrive_o[0] = enter[0] && is_inv_msg(req0_i.hdr.tlp_type);
  assign inv_arrive_o[1] = enter[1] && is_inv_msg(req1_i.hdr.tlp_type);

  `FDL_ASSERT_KNOWN(ReadyKnown, pair_ready)
  `FDL_ASSERT_KNOWN(TakeKnown, {credit_take_o[0].valid, credit_take_o[1].valid})

endmodule
