// Receive buffer for posted and non-posted request TLPs.
// Headers and payload lines sit in banked one-port stores and are linked into
// one queue per class and VC. Arrivals on both request lanes, each with its
// own payload line, are allocated and linked in link order. Two engines
// (posted, non-posted) dispatch each queue in order to the AXI manager, the
// function manager, the message port, the ATC or a UR completion, and every
// departure returns its credits.

`include "fdl_assert.svh"

module fdl_rx_buffer #(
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

    // Function state
    input fdl_pkg::bar_cfg_t                     bar_cfg_i,
    input logic              [NUM_FUNCTIONS-1:0] func_in_reset_i,
    input logic              [NUM_FUNCTIONS-1:0] func_contained_i,
    input logic                                  link_down_i,

    // Credit manager
    output fdl_pkg::credit_free_t credit_take_o[2],
    output fdl_pkg::credit_free_t credit_free_o[2],

    // Function manager
    output logic              cfg_valid_o,
    output fdl_pkg::rx_beat_t cfg_o,
    input  logic              cfg_ready_i,

    // Message port
    output logic              msg_valid_o,
    output fdl_pkg::rx_beat_t msg_o,
    input  logic              msg_ready_i,

    // Invalidation requests
    output logic              inv_valid_o,
    output fdl_pkg::tlp_hdr_t inv_o,
    input  logic              inv_ready_i,

    // UR completions to the transmit queues
    output logic                                     misc_valid_o,
    output fdl_pkg::txq_desc_t                       misc_desc_o,
    output logic               [fdl_pkg::LINE_W-1:0] misc_line_o,
    input  logic                                     misc_ready_i,

    // AXI manager
    output logic                     mgr_wr_valid_o,
    output fdl_rx_pkg::mgr_wr_beat_t mgr_wr_o,
    input  logic                     mgr_wr_ready_i,
    output logic                     mgr_rd_valid_o,
    output fdl_rx_pkg::mgr_rd_req_t  mgr_rd_o,
    input  logic                     mgr_rd_ready_i,
    input  fdl_rx_pkg::mgr_retire_t  mgr_retire_i,

    output logic [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_o,

    output fdl_pkg::err_event_t                     err_o,
    output logic                [NUM_FUNCTIONS-1:0] func_busy_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam int unsigned HdrFifoDepth = 3;
  localparam int unsigned HdrCountW = $clog2(HdrFifoDepth + 1);
  localparam int unsigned HdrFreeCountW = $clog2(RX_HDR_BANK_DEPTH + 1);
  localparam int unsigned LineFreeCountW = $clog2(RX_LINE_BANK_DEPTH + 1);
  localparam int unsigned QueueCountW = $clog2(RX_HDR_CREDITS + 1);
  localparam int unsigned SidePosted = 0;
  localparam int unsigned SideNonPosted = 1;

  typedef struct packed {
    logic            valid;
    rx_beat_t        beat;
    logic [FUNC_W:0] target;
  } lane_in_t;

  typedef struct packed {
    logic [RX_HDR_BANK_W-1:0] bank;
    logic [RX_HDR_ADDR_W-1:0] addr;
    rx_rec_t                  rec;
  } hdr_write_t;

  // Helpers look at a few header fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_non_posted(tlp_type_e tlp_type);
    return tlp_class(tlp_type) != CLASS_P;
  endfunction

  function automatic logic [RX_QUEUE_W-1:0] queue_of(tlp_hdr_t hdr);
    return {hdr.vc, is_non_posted(hdr.tlp_type)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Input pairs

  lane_in_t [1:0] lane_in;
  lane_in_t [1:0] head;
  logic [FUNC_W:0] in_target0, in_target1;
  logic pair_push;
  logic pair_ready;
  logic head_valid;
  logic head_pop;

  assign lane_in[0].valid = req0_valid_i;
  assign lane_in[0].beat = req0_i;
  assign lane_in[0].target = in_target0;
  assign lane_in[1].valid = req1_valid_i;
  assign lane_in[1].beat = req1_i;
  assign lane_in[1].target = in_target1;
  assign pair_push = req0_valid_i || req1_valid_i;

  // A procedural block, unlike an assign, also wakes on the BAR registers that
  // the decode reads
  always_comb begin
    in_target0 = target_of(req0_i.hdr);
    in_target1 = target_of(req1_i.hdr);
  end

  // Function counts start as a TLP enters, so that a function reset cannot end
  // while one of its TLPs waits in the input pipeline. The dispatch registers
  // the arrivals and shows them busy until they are counted.
  logic [1:0] arrive_known;
  logic [1:0][FUNC_W-1:0] arrive_func;

  assign arrive_known[0] = req0_valid_i && pair_ready && req0_i.sop && lane_in[0].target[FUNC_W];
  assign arrive_known[1] = req1_valid_i && pair_ready && req1_i.sop && lane_in[1].target[FUNC_W];
  assign arrive_func[0]  = lane_in[0].target[FUNC_W-1:0];
  assign arrive_func[1]  = lane_in[1].target[FUNC_W-1:0];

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
  logic [1:0][1:0] unused_lane_count;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_fifo
    fdl_fifo #(
        .WIDTH($bits(lane_in_t)),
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
        .count_o    (unused_lane_count[lane])
    );
  end

  assign pair_ready = lane_ready[0];
  assign head_valid = lane_head_valid[0];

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
  // Allocation and linking

  logic [RX_HDR_BANKS-1:0] hdr_free_empty;
  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_index;
  logic [RX_HDR_BANKS-1:0] hdr_free_pop;
  logic [RX_HDR_BANKS-1:0] hdr_free_push;
  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_push_index;
  logic [RX_HDR_BANKS-1:0][HdrFreeCountW-1:0] unused_hdr_free_count;

  logic [RX_LINE_BANKS-1:0] line_free_empty;
  logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_index;
  logic [RX_LINE_BANKS-1:0] line_free_pop;
  logic [RX_LINE_BANKS-1:0] line_free_push;
  logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_push_index;
  logic [RX_LINE_BANKS-1:0][LineFreeCountW-1:0] unused_line_free_count;
  logic [RX_LINE_BANKS-1:0] line_bank_read;
  logic [RX_LINE_BANK_W-1:0] line_rr_q;

  logic lane0_done_q, lane0_done_d;
  logic [RX_HDR_BANK_W-1:0] hdr_rr_q;
  logic lane0_pending;
  logic need_hdr0, need_line0, need_hdr1, need_line1;
  logic [RX_HDR_BANK_W-1:0] bank0, bank1;
  logic bank0_found, bank1_found;
  logic [RX_LINE_BANK_W-1:0] line_bank0, line_bank1;
  logic line0_found, line1_found;
  logic do0, do1;
  logic write0, write1;
  logic lane0_finished;
  logic [RX_SLOT_W-1:0] slot0, slot1;
  logic [RX_LINE_IDX_W-1:0] new_line0, new_line1;
  logic [FUNC_W:0] target0, target1;
  rx_rec_t rec0, rec1;
  logic enq0, enq1;
  logic [RX_QUEUE_W-1:0] enq0_queue, enq1_queue;

  rx_beat_t [1:0] lane_beat;
  logic [1:0] lane_do;
  logic [1:0] lane_write;
  logic [1:0][RX_SLOT_W-1:0] lane_slot;
  logic [1:0][RX_LINE_IDX_W-1:0] lane_new_line;
  logic [1:0] open_valid_q;
  logic [1:0][RX_SLOT_W-1:0] open_slot_q;
  logic [1:0][RX_LINE_IDX_W-1:0] prev_line_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_arrived_q, p_arrived_d;

  assign lane0_pending = head[0].valid && !lane0_done_q;
  assign need_hdr0 = lane0_pending && head[0].beat.sop;
  assign need_line0 = lane0_pending && head[0].beat.data_valid;
  assign need_hdr1 = head[1].valid && head[1].beat.sop;
  assign need_line1 = head[1].valid && head[1].beat.data_valid;

  // First bank with a free entry, from a rotating start
  function automatic logic [RX_HDR_BANK_W:0] pick_hdr_bank(logic [RX_HDR_BANKS-1:0] avail,
                                                           logic [RX_HDR_BANK_W-1:0] start);
    logic [RX_HDR_BANK_W-1:0] bank;
    for (int unsigned k = 0; k < RX_HDR_BANKS; k++) begin
      bank = start + RX_HDR_BANK_W'(k);
      if (avail[bank]) return {1'b1, bank};
    end
    return '0;
  endfunction

  function automatic logic [RX_LINE_BANK_W:0] pick_line_bank(logic [RX_LINE_BANKS-1:0] avail,
                                                             logic [RX_LINE_BANK_W-1:0] start);
    logic [RX_LINE_BANK_W-1:0] bank;
    for (int unsigned k = 0; k < RX_LINE_BANKS; k++) begin
      bank = start + RX_LINE_BANK_W'(k);
      if (avail[bank]) return {1'b1, bank};
    end
    return '0;
  endfunction

  // More than one bank open, from a count of the open banks
  function automatic logic two_open(logic [3:0] avail);
    return 3'(avail[0]) + 3'(avail[1]) + 3'(avail[2]) + 3'(avail[3]) >= 3'd2;
  endfunction

  // Whether a lane finds a bank depends on the open banks alone and not on the
  // rotating start, which keeps the start off the path into the queues.
  always_comb begin
    logic [RX_HDR_BANKS-1:0] avail;
    logic unused_found;
    avail = ~hdr_free_empty;
    bank0_found = |avail;
    bank1_found = need_hdr0 ? two_open(avail) : bank0_found;
    {unused_found, bank0} = pick_hdr_bank(avail, hdr_rr_q);
    if (need_hdr0) begin
      avail[bank0] = 1'b0;
      {unused_found, bank1} = pick_hdr_bank(avail, hdr_rr_q + 1'b1);
    end else begin
      bank1 = bank0;
    end
  end

  // Lines of the cycle go to two different banks that the engines are not
  // reading. The reads were registered a cycle earlier, so this choice sees
  // only flops. Two reads leave at least two of the four banks open, and a
  // lane whose banks are all read or empty waits a cycle.
  always_comb begin
    logic [RX_LINE_BANKS-1:0] avail;
    logic unused_found;
    avail = ~line_free_empty & ~line_bank_read;
    line0_found = |avail;
    line1_found = need_line0 ? two_open(avail) : line0_found;
    {unused_found, line_bank0} = pick_line_bank(avail, line_rr_q);
    if (need_line0) begin
      avail[line_bank0] = 1'b0;
      {unused_found, line_bank1} = pick_line_bank(avail, line_rr_q + 1'b1);
    end else begin
      line_bank1 = line_bank0;
    end
  end

  // An invalidation goes to its port as it is allocated and leaves only a
  // placeholder in the posted queue, which keeps the posted count in order.
  // It waits only while the two-entry port FIFO is full, which it never is
  // while the translation cache takes each invalidation at once.
  logic inv0, inv1;
  logic inv_room;
  logic inv_push;
  tlp_hdr_t inv_in;
  logic [1:0] unused_inv_count;

  assign inv0 = need_hdr0 && head[0].beat.hdr.tlp_type == TLP_INV_REQ;
  assign inv1 = need_hdr1 && head[1].beat.hdr.tlp_type == TLP_INV_REQ;

  assign do0 = head_valid && lane0_pending && (!need_hdr0 || bank0_found)
      && (!need_line0 || line0_found) && !(inv0 && !inv_room);
  assign lane0_finished = !head[0].valid || lane0_done_q || do0;
  assign do1 = head_valid && head[1].valid && lane0_finished && (!need_hdr1 || bank1_found)
      && (!need_line1 || line1_found) && !(inv1 && (!inv_room || inv0));
  assign head_pop = head_valid && lane0_finished && (!head[1].valid || do1);

  always_comb begin
    lane0_done_d = lane0_done_q;
    if (head_pop) begin
      lane0_done_d = 1'b0;
    end else if (do0) begin
      lane0_done_d = 1'b1;
    end
  end

  assign slot0 = {hdr_free_index[bank0], bank0};
  assign slot1 = {hdr_free_index[bank1], bank1};
  assign new_line0 = {line_free_index[line_bank0], line_bank0};
  assign new_line1 = {line_free_index[line_bank1], line_bank1};
  assign target0 = head[0].target;
  assign target1 = head[1].target;
  assign enq0 = do0 && head[0].beat.sop;
  assign enq1 = do1 && head[1].beat.sop;
  assign write0 = do0 && need_line0;
  assign write1 = do1 && need_line1;
  assign enq0_queue = queue_of(head[0].beat.hdr);
  assign enq1_queue = queue_of(head[1].beat.hdr);

  assign lane_beat = {head[1].beat, head[0].beat};
  assign lane_do = {do1, do0};
  assign lane_write = {write1, write0};
  assign lane_slot = {slot1, slot0};
  assign lane_new_line = {new_line1, new_line0};

  always_comb begin
    hdr_free_pop = '0;
    if (enq0) begin
      hdr_free_pop[bank0] = 1'b1;
    end
    if (enq1) begin
      hdr_free_pop[bank1] = 1'b1;
    end
    line_free_pop = '0;
    if (write0) begin
      line_free_pop[line_bank0] = 1'b1;
    end
    if (write1) begin
      line_free_pop[line_bank1] = 1'b1;
    end
  end

  // Records and posted tickets in link order, lane 0 first
  always_comb begin
    p_arrived_d = p_arrived_q;
    rec0 = '0;
    rec0.hdr = head[0].beat.hdr;
    rec0.func_known = target0[FUNC_W];
    rec0.func = target0[FUNC_W-1:0];
    rec0.first_line = new_line0;
    rec0.ticket = p_arrived_d[head[0].beat.hdr.vc];
    if (enq0 && !is_non_posted(head[0].beat.hdr.tlp_type)) begin
      p_arrived_d[head[0].beat.hdr.vc] = p_arrived_d[head[0].beat.hdr.vc] + 1'b1;
    end
    rec1 = '0;
    rec1.hdr = head[1].beat.hdr;
    rec1.func_known = target1[FUNC_W];
    rec1.func = target1[FUNC_W-1:0];
    rec1.first_line = new_line1;
    rec1.ticket = p_arrived_d[head[1].beat.hdr.vc];
    if (enq1 && !is_non_posted(head[1].beat.hdr.tlp_type)) begin
      p_arrived_d[head[1].beat.hdr.vc] = p_arrived_d[head[1].beat.hdr.vc] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane0_done_q <= 1'b0;
      hdr_rr_q     <= '0;
      line_rr_q    <= '0;
      p_arrived_q  <= '0;
    end else begin
      lane0_done_q <= lane0_done_d;
      p_arrived_q  <= p_arrived_d;
      if (enq0 || enq1) begin
        hdr_rr_q <= hdr_rr_q + 1'b1;
      end
      if (write1) begin
        line_rr_q <= line_bank1 + 1'b1;
      end else if (write0) begin
        line_rr_q <= line_bank0 + 1'b1;
      end
    end
  end

  // Open TLP and last line of each lane
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_valid_q[lane] <= 1'b0;
        open_slot_q[lane]  <= '0;
        prev_line_q[lane]  <= '0;
      end else if (lane_do[lane]) begin
        if (lane_beat[lane].sop && !lane_beat[lane].eop) begin
          open_valid_q[lane] <= 1'b1;
          open_slot_q[lane]  <= lane_slot[lane];
        end else if (lane_beat[lane].eop) begin
          open_valid_q[lane] <= 1'b0;
        end
        if (lane_write[lane]) begin
          prev_line_q[lane] <= lane_new_line[lane];
        end
      end
    end
  end

  assign inv_push = (enq0 && inv0) || (enq1 && inv1);
  assign inv_in   = inv0 ? head[0].beat.hdr : head[1].beat.hdr;

  fdl_fifo #(
      .WIDTH($bits(tlp_hdr_t)),
      .DEPTH(2)
  ) u_inv_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (inv_push),
      .in_ready_o (inv_room),
      .in_data_i  (inv_in),
      .out_valid_o(inv_valid_o),
      .out_ready_i(inv_ready_i),
      .out_data_o (inv_o),
      .count_o    (unused_inv_count)
  );

  // Header writes, one cycle after allocation
  logic [1:0] hdr_write_valid_q;
  hdr_write_t [1:0] hdr_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_write_valid_q <= '0;
    end else begin
      hdr_write_valid_q <= {enq1, enq0};
    end
  end

  always_ff @(posedge clk_i) begin
    hdr_write_q[0].bank <= bank0;
    hdr_write_q[0].addr <= hdr_free_index[bank0];
    hdr_write_q[0].rec  <= rec0;
    hdr_write_q[1].bank <= bank1;
    hdr_write_q[1].addr <= hdr_free_index[bank1];
    hdr_write_q[1].rec  <= rec1;
  end
  // Credits are taken as a TLP enters, in that cycle, so that every take of a
  // link session reaches the credit manager before link down ends the session
  always_comb begin
    credit_take_o[0].valid  = req0_valid_i && pair_ready && req0_i.sop;
    credit_take_o[0].is_np  = is_non_posted(req0_i.hdr.tlp_type);
    credit_take_o[0].vc     = req0_i.hdr.vc;
    credit_take_o[0].shared = req0_i.hdr.sh;
    credit_take_o[0].lines  = tlp_num_lines(req0_i.hdr);
    credit_take_o[1].valid  = req1_valid_i && pair_ready && req1_i.sop;
    credit_take_o[1].is_np  = is_non_posted(req1_i.hdr.tlp_type);
    credit_take_o[1].vc     = req1_i.hdr.vc;
    credit_take_o[1].shared = req1_i.hdr.sh;
    credit_take_o[1].lines  = tlp_num_lines(req1_i.hdr);
  end

  // ---------------------------------------------------------------------------
  // Queues: linked lists over header slots

  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] queue_head_q, queue_head_d;
  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] queue_tail_q, queue_tail_d;
  logic [RX_NUM_QUEUES-1:0][QueueCountW-1:0] queue_count_q, queue_count_d;
  logic [RX_SLOT_W-1:0] next_slot_q[RX_HDR_CREDITS];
  logic [RX_NUM_QUEUES-1:0] dequeue;
  logic link0_valid, link1_valid;
  logic [RX_SLOT_W-1:0] link0_addr, link1_addr;
  logic [RX_SLOT_W-1:0] link0_data, link1_data;

  always_comb begin
    queue_head_d  = queue_head_q;
    queue_tail_d  = queue_tail_q;
    queue_count_d = queue_count_q;
    link0_valid   = 1'b0;
    link0_addr    = '0;
    link0_data    = '0;
    link1_valid   = 1'b0;
    link1_addr    = '0;
    link1_data    = '0;
    for (int unsigned q = 0; q < RX_NUM_QUEUES; q++) begin
      logic add0;
      logic add1;
      logic was_empty;
      logic drained;
      add0 = enq0 && enq0_queue == RX_QUEUE_W'(q);
      add1 = enq1 && enq1_queue == RX_QUEUE_W'(q);
      was_empty = (queue_count_q[q] == '0);
      drained = (queue_count_q[q] == QueueCountW'(1)) && dequeue[q];
      if (dequeue[q]) begin
        queue_head_d[q] = next_slot_q[queue_head_q[q]];
      end
      // A new tail is linked behind the old one even when the old one leaves in
      // the same cycle. That link is never read, and leaving it keeps the
      // header read choice off the link writes.
      if (add0) begin
        if (was_empty || drained) begin
          queue_head_d[q] = slot0;
        end
        if (!was_empty) begin
          link0_valid = 1'b1;
          link0_addr  = queue_tail_q[q];
          link0_data  = slot0;
        end
        queue_tail_d[q] = slot0;
      end
      if (add1) begin
        if (add0) begin
          link1_valid = 1'b1;
          link1_addr  = slot0;
          link1_data  = slot1;
        end else begin
          if (was_empty || drained) begin
            queue_head_d[q] = slot1;
          end
          if (!was_empty) begin
            link1_valid = 1'b1;
            link1_addr  = queue_tail_q[q];
            link1_data  = slot1;
          end
        end
        queue_tail_d[q] = slot1;
      end
      queue_count_d[q] = queue_count_q[q] - QueueCountW'(dequeue[q]) + QueueCountW'(add0)
          + QueueCountW'(add1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_head_q  <= queue_head_d;
      queue_tail_q  <= queue_tail_d;
      queue_count_q <= queue_count_d;
    end
  end

  // A slot's link is read only after it was written, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (link0_valid) begin
      next_slot_q[link0_addr] <= link0_data;
    end
    if (link1_valid) begin
      next_slot_q[link1_addr] <= link1_data;
    end
  end

  // Payload line chains. The lanes carry different TLPs, so their two links
  // never name the same line. A link is written the cycle after its line
  // arrives, to keep the allocation off the 256 link registers. The engines
  // follow a chain only after the TLP's record is read, which is later.
  logic [RX_LINE_IDX_W-1:0] next_line_q[RX_DATA_CREDITS];
  logic [1:0] chain_valid_q;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_from_q;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_to_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        chain_valid_q[lane] <= lane_write[lane] && !lane_beat[lane].sop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    chain_from_q <= prev_line_q;
    chain_to_q   <= lane_new_line;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (chain_valid_q[lane]) begin
        next_line_q[chain_from_q[lane]] <= chain_to_q[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header reads into per-queue record FIFOs

  logic [RX_HDR_BANKS-1:0] hdr_bank_written;
  logic [RX_NUM_QUEUES-1:0] queue_ready;
  logic [RX_NUM_QUEUES-1:0] hdr_read_q;
  logic [RX_NUM_QUEUES-1:0][RX_HDR_BANK_W-1:0] hdr_read_bank_q;
  logic [1:0] side_rr_q, side_rr_d;
  logic [1:0] side_read;
  logic [1:0][RX_QUEUE_W-1:0] side_queue;
  logic [RX_HDR_BANKS-1:0] hdr_bank_read;
  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_read_addr;
  rx_rec_t [RX_HDR_BANKS-1:0] hdr_rdata;
  logic [RX_NUM_QUEUES-1:0] rec_valid;
  rx_rec_t [RX_NUM_QUEUES-1:0] rec_head;
  logic [RX_NUM_QUEUES-1:0] rec_pop;
  logic [RX_NUM_QUEUES-1:0][HdrCountW-1:0] rec_count;
  logic [RX_NUM_QUEUES-1:0] rec_in_ready;

  // Banks written this cycle, registered one-hot at allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_bank_written <= '0;
    end else begin
      hdr_bank_written <= '0;
      if (enq0) begin
        hdr_bank_written[bank0] <= 1'b1;
      end
      if (enq1) begin
        hdr_bank_written[bank1] <= 1'b1;
      end
    end
  end

  for (genvar q = 0; q < RX_NUM_QUEUES; q++) begin : gen_queue_ready
    logic [RX_SLOT_W-1:0] head_slot;
    assign head_slot = queue_head_q[q];
    assign queue_ready[q] = (queue_count_q[q] != '0)
        && !(open_valid_q[0] && open_slot_q[0] == head_slot)
        && !(open_valid_q[1] && open_slot_q[1] == head_slot)
        && !hdr_bank_written[head_slot[RX_HDR_BANK_W-1:0]]
        && (32'(rec_count[q]) + 32'(hdr_read_q[q]) < HdrFifoDepth);
  end

  // The posted side reads first; the non-posted side takes another bank
  always_comb begin
    logic [RX_HDR_BANK_W-1:0] posted_bank;
    side_read  = '0;
    side_queue = '0;
    side_rr_d  = side_rr_q;
    dequeue    = '0;
    posted_bank = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      logic [RX_QUEUE_W-1:0] q0;
      logic [RX_QUEUE_W-1:0] q1;
      logic ok0;
      logic ok1;
      q0  = {1'b0, 1'(s)};
      q1  = {1'b1, 1'(s)};
      ok0 = queue_ready[q0];
      ok1 = queue_ready[q1];
      if (s == SideNonPosted && side_read[SidePosted]) begin
        ok0 = ok0 && (queue_head_q[q0][RX_HDR_BANK_W-1:0] != posted_bank);
        ok1 = ok1 && (queue_head_q[q1][RX_HDR_BANK_W-1:0] != posted_bank);
      end
      if (ok0 || ok1) begin
        side_read[s] = 1'b1;
        side_queue[s] = (ok0 && ok1) ? (side_rr_q[s] ? q1 : q0) : (ok1 ? q1 : q0);
        side_rr_d[s] = !side_queue[s][1];
        dequeue[side_queue[s]] = 1'b1;
      end
      if (s == SidePosted) begin
        posted_bank = queue_head_q[side_queue[s]][RX_HDR_BANK_W-1:0];
      end
    end
  end

  always_comb begin
    hdr_bank_read = '0;
    hdr_read_addr = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      logic [RX_SLOT_W-1:0] slot;
      slot = queue_head_q[side_queue[s]];
      if (side_read[s]) begin
        hdr_bank_read[slot[RX_HDR_BANK_W-1:0]] = 1'b1;
        hdr_read_addr[slot[RX_HDR_BANK_W-1:0]] = slot[RX_SLOT_W-1:RX_HDR_BANK_W];
      end
    end
  end

  // A slot goes back to its free list the cycle after its record is read, to
  // keep the read choice off the list counters. Its credit returns only once
  // the TLP has left, which is always later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_free_push <= '0;
    end else begin
      hdr_free_push <= hdr_bank_read;
    end
  end

  always_ff @(posedge clk_i) begin
    hdr_free_push_index <= hdr_read_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_rr_q  <= '0;
      hdr_read_q <= '0;
    end else begin
      side_rr_q  <= side_rr_d;
      hdr_read_q <= dequeue;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < RX_NUM_QUEUES; q++) begin
      hdr_read_bank_q[q] <= queue_head_q[q][RX_HDR_BANK_W-1:0];
    end
  end

  for (genvar b = 0; b < RX_HDR_BANKS; b++) begin : gen_hdr_bank
    logic write_sel;
    logic write_lane;
    assign write_lane = hdr_write_valid_q[1] && hdr_write_q[1].bank == RX_HDR_BANK_W'(b);
    assign write_sel = write_lane
        || (hdr_write_valid_q[0] && hdr_write_q[0].bank == RX_HDR_BANK_W'(b));

    fdl_rx_free_list #(
        .DEPTH(RX_HDR_BANK_DEPTH)
    ) u_hdr_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (hdr_free_push[b]),
        .push_index_i(hdr_free_push_index[b]),
        .pop_i       (hdr_free_pop[b]),
        .pop_index_o (hdr_free_index[b]),
        .empty_o     (hdr_free_empty[b]),
        .count_o     (unused_hdr_free_count[b])
    );

    fdl_ram_1p #(
        .WIDTH($bits(rx_rec_t)),
        .DEPTH(RX_HDR_BANK_DEPTH)
    ) u_hdr_ram (
        .clk_i  (clk_i),
        .req_i  (write_sel || hdr_bank_read[b]),
        .we_i   (write_sel),
        .addr_i (write_sel ? hdr_write_q[write_lane].addr : hdr_read_addr[b]),
        .wdata_i(hdr_write_q[write_lane].rec),
        .rdata_o(hdr_rdata[b])
    );

    `FDL_ASSERT(ReadAvoidsWrite, !(write_sel && hdr_bank_read[b]))
    `FDL_ASSERT(OneWritePerBank,
                !(hdr_write_valid_q[0] && hdr_write_valid_q[1]
                  && hdr_write_q[0].bank == hdr_write_q[1].bank))
  end

  for (genvar q = 0; q < RX_NUM_QUEUES; q++) begin : gen_rec_fifo
    fdl_fifo #(
        .WIDTH($bits(rx_rec_t)),
        .DEPTH(HdrFifoDepth)
    ) u_rec_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (hdr_read_q[q]),
        .in_ready_o (rec_in_ready[q]),
        .in_data_i  (hdr_rdata[hdr_read_bank_q[q]]),
        .out_valid_o(rec_valid[q]),
        .out_ready_i(rec_pop[q]),
        .out_data_o (rec_head[q]),
        .count_o    (rec_count[q])
    );

    `FDL_ASSERT(RecordHasRoom, hdr_read_q[q] |-> rec_in_ready[q])
  end

  // ---------------------------------------------------------------------------
  // Dispatch engines and the line store

  logic [1:0] line_req;
  logic [1:0][RX_LINE_IDX_W-1:0] line_idx;
  logic [1:0] line_gnt;
  logic [1:0] read_valid_q;
  logic [1:0][RX_LINE_IDX_W-1:0] read_idx_q;
  logic [1:0][RX_LINE_BANK_W-1:0] read_bank;
  logic [RX_LINE_BANKS-1:0][LINE_W-1:0] line_rdata;
  logic [1:0] item_valid;
  logic [1:0] item_pop;
  rx_item_t [1:0] item;

  for (genvar s = 0; s < 2; s++) begin : gen_engine
    fdl_rx_engine #(
        .NUM_FUNCTIONS(NUM_FUNCTIONS),
        .NON_POSTED   (s == SideNonPosted)
    ) u_engine (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rec_valid_i     ({rec_valid[2+s], rec_valid[s]}),
        .rec_i           ({rec_head[2+s], rec_head[s]}),
        .rec_pop_o       ({rec_pop[2+s], rec_pop[s]}),
        .func_in_reset_i (func_in_reset_i),
        .func_contained_i(func_contained_i),
        .line_req_o      (line_req[s]),
        .line_idx_o      (line_idx[s]),
        .line_gnt_i      (line_gnt[s]),
        .line_next_i     (next_line_q[line_idx[s]]),
        .line_rdata_i    (line_rdata),
        .out_valid_o     (item_valid[s]),
        .out_ready_i     (item_pop[s]),
        .out_item_o      (item[s])
    );
  end

  // The two engines share the banks between them, the non-posted engine
  // first. A granted read is registered and reaches its bank a cycle later,
  // and the line is freed then.
  always_comb begin
    logic [RX_LINE_BANK_W-1:0] np_bank;
    logic [RX_LINE_BANK_W-1:0] p_bank;
    np_bank = line_idx[SideNonPosted][RX_LINE_BANK_W-1:0];
    p_bank = line_idx[SidePosted][RX_LINE_BANK_W-1:0];
    line_gnt[SideNonPosted] = line_req[SideNonPosted];
    line_gnt[SidePosted] = line_req[SidePosted] && !(line_gnt[SideNonPosted] && np_bank == p_bank);
  end

  // The banks of the granted reads are also kept one-hot, ready for the
  // allocation of the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= '0;
      line_bank_read <= '0;
    end else begin
      read_valid_q   <= line_gnt;
      line_bank_read <= '0;
      for (int unsigned s = 0; s < 2; s++) begin
        if (line_gnt[s]) begin
          line_bank_read[line_idx[s][RX_LINE_BANK_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_idx_q <= line_idx;
  end

  always_comb begin
    line_free_push = '0;
    line_free_push_index = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      read_bank[s] = read_idx_q[s][RX_LINE_BANK_W-1:0];
      if (read_valid_q[s]) begin
        line_free_push[read_bank[s]] = 1'b1;
        line_free_push_index[read_bank[s]] = read_idx_q[s][RX_LINE_IDX_W-1:RX_LINE_BANK_W];
      end
    end
  end

  for (genvar b = 0; b < RX_LINE_BANKS; b++) begin : gen_line_bank
    logic [RX_LINE_ADDR_W-1:0] line_addr;
    logic write_sel;
    logic write_lane;
    logic read_sel;
    logic read_side;
    assign write_lane = write1 && line_bank1 == RX_LINE_BANK_W'(b);
    assign write_sel = write_lane || (write0 && line_bank0 == RX_LINE_BANK_W'(b));
    assign read_side = read_valid_q[SideNonPosted] && read_bank[SideNonPosted] == RX_LINE_BANK_W'(b);
    assign read_sel = read_side
        || (read_valid_q[SidePosted] && read_bank[SidePosted] == RX_LINE_BANK_W'(b));
    assign line_addr = read_sel ? read_idx_q[read_side][RX_LINE_IDX_W-1:RX_LINE_BANK_W]
        : line_free_index[b];

    fdl_rx_free_list #(
        .DEPTH(RX_LINE_BANK_DEPTH)
    ) u_line_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (line_free_push[b]),
        .push_index_i(line_free_push_index[b]),
        .pop_i       (line_free_pop[b]),
        .pop_index_o (line_free_index[b]),
        .empty_o     (line_free_empty[b]),
        .count_o     (unused_line_free_count[b])
    );

    fdl_ram_1p #(
        .WIDTH(LINE_W),
        .DEPTH(RX_LINE_BANK_DEPTH)
    ) u_line_ram (
        .clk_i  (clk_i),
        .req_i  (write_sel || read_sel),
        .we_i   (write_sel),
        .addr_i (line_addr),
        .wdata_i(write_lane ? head[1].beat.data : head[0].beat.data),
        .rdata_o(line_rdata[b])
    );

    `FDL_ASSERT(ReadAvoidsLineWrite, !(write_sel && read_sel))
    `FDL_ASSERT(
        OneLineWritePerBank,
        !(write0 && write1 && line_bank0 == RX_LINE_BANK_W'(b) && line_bank1 == RX_LINE_BANK_W'(b)))
  end

  `FDL_ASSERT(OneReadPerBank, read_valid_q == 2'b11 |-> read_bank[0] != read_bank[1])
  // ---------------------------------------------------------------------------
  // Consumers, credits and retirement

  logic [1:0] np_arrive;
  logic [1:0] np_arrive_vc;

  assign np_arrive[0] = req0_valid_i && pair_ready && req0_i.sop && is_non_posted(
      req0_i.hdr.tlp_type
  );
  assign np_arrive[1] = req1_valid_i && pair_ready && req1_i.sop && is_non_posted(
      req1_i.hdr.tlp_type
  );
  assign np_arrive_vc = {req1_i.hdr.vc, req0_i.hdr.vc};

  fdl_rx_dispatch #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .item_valid_i  (item_valid),
      .item_i        (item),
      .item_pop_o    (item_pop),
      .np_arrive_i   (np_arrive),
      .np_arrive_vc_i(np_arrive_vc),
      .arrive_known_i(arrive_known),
      .arrive_func_i (arrive_func),
      .link_down_i   (link_down_i),
      .credit_free_o (credit_free_o),
      .cfg_valid_o   (cfg_valid_o),
      .cfg_o         (cfg_o),
      .cfg_ready_i   (cfg_ready_i),
      .msg_valid_o   (msg_valid_o),
      .msg_o         (msg_o),
      .msg_ready_i   (msg_ready_i),
      .misc_valid_o  (misc_valid_o),
      .misc_desc_o   (misc_desc_o),
      .misc_line_o   (misc_line_o),
      .misc_ready_i  (misc_ready_i),
      .mgr_wr_valid_o(mgr_wr_valid_o),
      .mgr_wr_o      (mgr_wr_o),
      .mgr_wr_ready_i(mgr_wr_ready_i),
      .mgr_rd_valid_o(mgr_rd_valid_o),
      .mgr_rd_o      (mgr_rd_o),
      .mgr_rd_ready_i(mgr_rd_ready_i),
      .mgr_retire_i  (mgr_retire_i),
      .p_retired_o   (p_retired_o),
      .err_o         (err_o),
      .func_busy_o   (func_busy_o)
  );

  // ---------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(HeaderSpaceCovered, enq0 |-> bank0_found)
  // Credits cover every arrival, so only banks that are read hold a line back
  `FDL_ASSERT(LineSpaceCovered, head_valid && need_line0 |-> |(~line_free_empty))
  `FDL_ASSERT(
      NoStuckArrival,
      head_valid && lane0_pending && (!need_line0 || line0_found) && !(inv0 && !inv_room) |-> do0)
  `FDL_ASSERT(Lane0StartsWhenClosed, head_valid && need_hdr0 |-> !open_valid_q[0])
  `FDL_ASSERT(Lane1StartsWhenClosed, head_valid && need_hdr1 |-> !open_valid_q[1])
  `FDL_ASSERT(Lane0ContinuesOpen,
              head_valid && lane0_pending && !head[0].beat.sop |-> open_valid_q[0])
  `FDL_ASSERT(Lane1ContinuesOpen,
              head_valid && head[1].valid && !head[1].beat.sop |-> open_valid_q[1])
  `FDL_ASSERT(InvHeld, inv_valid_o && !inv_ready_i |=> inv_valid_o && $stable(inv_o))
  `FDL_ASSERT(
      QueueCountInRange,
      queue_count_q[0] + queue_count_q[1] + queue_count_q[2] + queue_count_q[3] <= QueueCountW'(RX_HDR_CREDITS))
  `FDL_ASSERT_KNOWN(ReadyKnown, pair_ready)
  `FDL_ASSERT_KNOWN(TakeKnown, {credit_take_o[0].valid, credit_take_o[1].valid})
  `FDL_COVER(TwoArrivals, enq0 && enq1)
  `FDL_COVER(SplitPair, do0 && !head_pop)
  `FDL_COVER(BothSidesRead, side_read == 2'b11)
  `FDL_COVER(TwoLineWrites, write0 && write1)
  `FDL_COVER(TwoWritesTwoReads, write0 && write1 && read_valid_q == 2'b11)
  `FDL_COVER(LineWaitsForRead, head_valid && lane0_pending && need_line0 && !line0_found)
  `FDL_COVER(BothLanesOpen, open_valid_q == 2'b11)

endmodule
