// Extract stage of the TLP unpacker
//
// A cycle behind the start window, a copy of its two flits of data is kept
// here, and each plan cuts a header and an address-aligned line out of it.
// Request beats leave in lane pairs through a small queue, and completions
// leave from registers. After a link down the queue and the registers hand
// nothing on, and their beats are shown to the unpacker as cut instead.

`include "fdl_assert.svh"

module fdl_tlp_extract
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Cut-off drain, a pair pop allowed in it, and the beats it discards
    input  logic                    cut_i,
    input  logic                    cut_pop_i,
    output logic [UNPACK_PORTS-1:0] cut_beat_o,

    // Window moves, the data of the list taken, and the plans
    input logic                         shift_i,
    input logic                         load_cur_i,
    input logic                         load_nxt_i,
    input flit_dws_t                    list_dws_i,
    input slot_plan_t [NUM_ENGINES-1:0] plan_i,

    // Headers of the plans, for the error log
    output tlp_hdr_t [NUM_ENGINES-1:0] slot_hdr_o,

    // Request pair queue fill, and the posted TLPs it has handed over
    output logic [PAIR_COUNT_W-1:0]               pair_count_o,
    output logic [     NUM_VCS-1:0][TICKET_W-1:0] forwarded_o,

    output logic         req0_valid_o,
    output rx_beat_t     req0_o,
    input  logic         req0_ready_i,
    output logic         req1_valid_o,
    output rx_beat_t     req1_o,
    input  logic         req1_ready_i,
    output logic         cpl_valid_o,
    output rx_cpl_beat_t cpl_o,
    output logic         cpl_bare_valid_o,
    output tlp_hdr_t     cpl_bare_o,
    output logic         ats_cpl_valid_o,
    output rx_beat_t     ats_cpl_o,
    output logic         msg_cpl_valid_o,
    output rx_beat_t     msg_cpl_o
);

  localparam int unsigned FlitDw = FLIT_DW;
  localparam int unsigned WindowDw = 2 * FlitDw;
  localparam int unsigned NumEngines = NUM_ENGINES;
  localparam int unsigned PairDepth = PAIR_DEPTH;
  localparam int unsigned PairCountW = PAIR_COUNT_W;

  typedef struct packed {
    logic     l0_valid;
    rx_beat_t l0;
    logic     l1_valid;
    rx_beat_t l1;
  } req_pair_t;

  logic shift, load_cur, load_nxt;
  slot_plan_t [NumEngines-1:0] plan_q;
  flit_dws_t list_dws;
  logic [PairCountW-1:0] pair_count;
  logic [NUM_VCS-1:0][TICKET_W-1:0] forwarded_d, forwarded_q;

  assign shift = shift_i;
  assign load_cur = load_cur_i;
  assign load_nxt = load_nxt_i;
  assign plan_q = plan_i;
  assign list_dws = list_dws_i;
  assign pair_count_o = pair_count;
  assign forwarded_o = forwarded_q;


  logic shift_q, load_cur_q, load_nxt_q;
  flit_dws_t load_dws_q, cur_dws_q, nxt_dws_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q    <= 1'b0;
      load_cur_q <= 1'b0;
      load_nxt_q <= 1'b0;
    end else begin
      shift_q    <= shift;
      load_cur_q <= load_cur;
      load_nxt_q <= load_nxt;
    end
  end

  always_ff @(posedge clk_i) begin
    // Taken every cycle, so that the late list take does not enable it
    load_dws_q <= list_dws;
    if (shift_q) begin
      cur_dws_q <= nxt_dws_q;
    end
    if (load_cur_q) begin
      cur_dws_q <= load_dws_q;
    end
    if (load_nxt_q) begin
      nxt_dws_q <= load_dws_q;
    end
  end

  // ---------------------------------------------------------------------
  // Extract stage

  logic [(WindowDw+2*LINE_DW)*32-1:0] padded_window;
  logic [WindowDw*32-1:0] window_flat;
  tlp_hdr_t [NumEngines-1:0] open_hdr_q;
  tlp_hdr_t [NumEngines-1:0] slot_hdr;
  logic [NumEngines-1:0][LINE_W-1:0] slot_line;
  rx_beat_t [NumEngines-1:0] slot_beat;

  assign window_flat   = {nxt_dws_q, cur_dws_q};
  assign padded_window = {{(LINE_DW * 32) {1'b0}}, window_flat, {(LINE_DW * 32) {1'b0}}};

  for (genvar s = 0; s < NumEngines; s++) begin : gen_slot
    logic [LINE_W-1:0] shifted;

    assign slot_hdr[s] = plan_q[s].sop || plan_q[s].drop ?
        tlp_hdr_t'(window_flat[32*plan_q[s].hdr_pos+:TLP_HDR_W]) : open_hdr_q[s];
    assign shifted = padded_window[32*plan_q[s].line_offset+:LINE_W];

    always_comb begin
      for (int l = 0; l < int'(LINE_DW); l++) begin
        if (plan_q[s].data_valid && l >= int'(plan_q[s].lane_lo) && l <= int'(plan_q[s].lane_hi)) begin
          slot_line[s][32*l+:32] = shifted[32*l+:32];
        end else begin
          slot_line[s][32*l+:32] = '0;
        end
      end
    end

    assign slot_beat[s].hdr = slot_hdr[s];
    assign slot_beat[s].data = slot_line[s];
    assign slot_beat[s].data_valid = plan_q[s].data_valid;
    assign slot_beat[s].sop = plan_q[s].sop;
    assign slot_beat[s].eop = plan_q[s].eop;

    // Header of the engine's open TLP
    always_ff @(posedge clk_i) begin
      if (plan_q[s].valid && plan_q[s].sop && !plan_q[s].eop) begin
        open_hdr_q[s] <= slot_hdr[s];
      end
    end
  end

  assign slot_hdr_o = slot_hdr;

  // Request pair queue
  req_pair_t pair_in, pair_out;
  logic pair_push, pair_valid, pair_pop, pair_ready;
  logic l0_done_q, l1_done_q, req0_take, req1_take;

  always_comb begin
    pair_in = '0;
    for (int s = 0; s < int'(NumEngines); s++) begin
      if (plan_q[s].valid && plan_q[s].lane == LANE_REQ0) begin
        pair_in.l0_valid = 1'b1;
        pair_in.l0 = slot_beat[s];
      end
      if (plan_q[s].valid && plan_q[s].lane == LANE_REQ1) begin
        pair_in.l1_valid = 1'b1;
        pair_in.l1 = slot_beat[s];
      end
    end
  end

  assign pair_push = pair_in.l0_valid || pair_in.l1_valid;

  // One queue per lane, pushed and popped together, keeps each queue's
  // storage under the flop array limit
  logic [PairCountW-1:0] unused_l1_count;
  logic unused_l1_ready, unused_l1_valid;

  fdl_fifo #(
      .WIDTH(1 + $bits(rx_beat_t)),
      .DEPTH(PairDepth)
  ) u_lane0_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pair_push),
      .in_ready_o (pair_ready),
      .in_data_i  ({pair_in.l0_valid, pair_in.l0}),
      .out_valid_o(pair_valid),
      .out_ready_i(pair_pop),
      .out_data_o ({pair_out.l0_valid, pair_out.l0}),
      .count_o    (pair_count)
  );

  fdl_fifo #(
      .WIDTH(1 + $bits(rx_beat_t)),
      .DEPTH(PairDepth)
  ) u_lane1_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pair_push),
      .in_ready_o (unused_l1_ready),
      .in_data_i  ({pair_in.l1_valid, pair_in.l1}),
      .out_valid_o(unused_l1_valid),
      .out_ready_i(pair_pop),
      .out_data_o ({pair_out.l1_valid, pair_out.l1}),
      .count_o    (unused_l1_count)
  );

  // Nothing is offered from the first cycle of a link down, because a TLP
  // taken then would reach the receive buffer after its session had ended.
  // The drain discards the lanes not yet taken, a pair at a time.
  logic cut_pop, cut_l0, cut_l1;

  assign req0_valid_o = pair_valid && pair_out.l0_valid && !l0_done_q && !cut_i;
  assign req1_valid_o = pair_valid && pair_out.l1_valid && !l1_done_q && !cut_i;
  assign req0_o = pair_out.l0;
  assign req1_o = pair_out.l1;
  assign req0_take = req0_valid_o && req0_ready_i;
  assign req1_take = req1_valid_o && req1_ready_i;

  assign cut_pop = cut_i && cut_pop_i && pair_valid;
  assign cut_l0 = cut_pop && pair_out.l0_valid && !l0_done_q;
  assign cut_l1 = cut_pop && pair_out.l1_valid && !l1_done_q;

  assign pair_pop = cut_pop || (pair_valid && (!pair_out.l0_valid || l0_done_q || req0_take) &&
                                (!pair_out.l1_valid || l1_done_q || req1_take));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l0_done_q <= 1'b0;
      l1_done_q <= 1'b0;
    end else if (pair_pop) begin
      l0_done_q <= 1'b0;
      l1_done_q <= 1'b0;
    end else begin
      l0_done_q <= l0_done_q || req0_take;
      l1_done_q <= l1_done_q || req1_take;
    end
  end

  // Posted TLPs whose first beat the receive buffer has taken. The planner
  // reads the count only at a link down, when no beat is taken, so it gets
  // the register.
  logic req0_posted, req1_posted;

  assign req0_posted = req0_take && req0_o.sop && (tlp_class(req0_o.hdr.tlp_type) == CLASS_P);
  assign req1_posted = req1_take && req1_o.sop && (tlp_class(req1_o.hdr.tlp_type) == CLASS_P);

  always_comb begin
    forwarded_d = forwarded_q;
    for (int vc = 0; vc < int'(NUM_VCS); vc++) begin
      forwarded_d[vc] = forwarded_q[vc] +
          TICKET_W'(req0_posted && (req0_o.hdr.vc == vc[0])) +
          TICKET_W'(req1_posted && (req1_o.hdr.vc == vc[0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= '0;
    end else begin
      forwarded_q <= forwarded_d;
    end
  end

  // Completion registers
  logic cpl_valid_q, ats_valid_q, msg_valid_q, bare_valid_q, slot_cut_q;
  rx_cpl_beat_t cpl_q;
  tlp_hdr_t bare_q;
  logic [NumEngines-1:0] slot_is_bare;
  logic bare_slot;
  rx_beat_t ats_q, msg_q;
  logic [NumEngines-1:0] slot_is_cpl, slot_is_ats, slot_is_msg;
  logic cpl_slot, ats_slot, msg_slot;

  for (genvar s = 0; s < NumEngines; s++) begin : gen_cpl_sel
    assign slot_is_cpl[s]  = plan_q[s].valid && plan_q[s].lane == LANE_CPL;
    assign slot_is_ats[s]  = plan_q[s].valid && plan_q[s].lane == LANE_ATS;
    assign slot_is_msg[s]  = plan_q[s].valid && plan_q[s].lane == LANE_MSG;
    assign slot_is_bare[s] = plan_q[s].valid && plan_q[s].lane == LANE_CPL_BARE;
  end

  assign cpl_slot  = slot_is_cpl[1];
  assign bare_slot = slot_is_bare[1];
  assign ats_slot  = slot_is_ats[1];
  assign msg_slot  = slot_is_msg[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q  <= 1'b0;
      bare_valid_q <= 1'b0;
      ats_valid_q  <= 1'b0;
      msg_valid_q  <= 1'b0;
      slot_cut_q   <= 1'b0;
    end else begin
      cpl_valid_q  <= |slot_is_cpl;
      bare_valid_q <= |slot_is_bare;
      ats_valid_q  <= |slot_is_ats;
      msg_valid_q  <= |slot_is_msg;
      slot_cut_q   <= cut_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|slot_is_cpl) begin
      cpl_q.beat     <= slot_beat[cpl_slot];
      cpl_q.p_ticket <= plan_q[cpl_slot].ticket;
    end
    if (|slot_is_bare) begin
      bare_q <= slot_hdr[bare_slot];
    end
    if (|slot_is_ats) begin
      ats_q <= slot_beat[ats_slot];
    end
    if (|slot_is_msg) begin
      msg_q <= slot_beat[msg_slot];
    end
  end

  // A beat registered in a link down is kept with a cut mark, and it goes to
  // the unpacker's cut-off log instead of its port
  assign cpl_valid_o = cpl_valid_q && !slot_cut_q;
  assign cpl_o = cpl_q;
  assign cpl_bare_valid_o = bare_valid_q && !slot_cut_q;
  assign cpl_bare_o = bare_q;
  assign ats_cpl_valid_o = ats_valid_q && !slot_cut_q;
  assign ats_cpl_o = ats_q;
  assign msg_cpl_valid_o = msg_valid_q && !slot_cut_q;
  assign msg_cpl_o = msg_q;

  // Discarded beats in the unpacker's port order
  assign cut_beat_o = {
    bare_valid_q && slot_cut_q,
    msg_valid_q && slot_cut_q,
    ats_valid_q && slot_cut_q,
    cpl_valid_q && slot_cut_q,
    cut_l1,
    cut_l0
  };

  // ---------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(Req0HeldWhileStalled,
              req0_valid_o && !req0_ready_i |=> cut_i || (req0_valid_o && $stable(req0_o)))
  `FDL_ASSERT(Req1HeldWhileStalled,
              req1_valid_o && !req1_ready_i |=> cut_i || (req1_valid_o && $stable(req1_o)))
  `FDL_ASSERT(Req1NotBeforeReq0, req1_take && req0_valid_o && req0_o.sop |-> req0_take)
  `FDL_ASSERT(PairQueueNeverOverflows, pair_push |-> pair_ready)
  `FDL_ASSERT(ForwardedHeldInCut, cut_i |-> forwarded_d == forwarded_q)
  `FDL_ASSERT(LaneQueuesInStep, unused_l1_valid == pair_valid && unused_l1_count == pair_count)
  `FDL_ASSERT(DataWindowLoaded, plan_q[0].valid |-> !$isunknown(cur_dws_q[0]))
  `FDL_ASSERT_KNOWN(Req0ValidKnown, req0_valid_o)
  `FDL_ASSERT_KNOWN(CplValidKnown, cpl_valid_o)
  `FDL_COVER(BothRequestLanes, req0_take && req1_take)
  `FDL_COVER(BothCompletionLanes, cpl_valid_q && bare_valid_q)
  for (genvar s = 0; s < NumEngines; s++) begin : gen_bare_check
    `FDL_ASSERT(BareLaneOneBeat,
                slot_is_bare[s] |-> plan_q[s].sop && plan_q[s].eop && !plan_q[s].data_valid)
  end

endmodule
