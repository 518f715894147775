// Receive buffer for posted and non-posted request TLPs.
// Headers and payload lines sit in banked one-port stores and are linked into
// one queue per class and VC. Arrivals are allocated and linked in link order,
// two engines (posted, non-posted) dispatch each queue in order to the AXI
// manager, the function manager, the message port, the ATC or a UR completion,
// and every departure returns its credits.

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
  localparam int unsigned LineQueueDepth = 3;
  localparam int unsigned LineQueuePtrW = $clog2(LineQueueDepth);

  typedef struct packed {
    logic            lane0_valid;
    rx_beat_t        lane0;
    logic [FUNC_W:0] target0;
    logic            lane1_valid;
    tlp_hdr_t        lane1_hdr;
    logic [FUNC_W:0] target1;
  } rx_pair_t;

  typedef struct packed {
    logic [RX_HDR_BANK_W-1:0] bank;
    logic [RX_HDR_ADDR_W-1:0] addr;
    rx_rec_t                  rec;
  } hdr_write_t;

  typedef struct packed {
    logic [RX_LINE_IDX_W-1:0] idx;
    logic [LINE_W-1:0]        data;
  } line_write_t;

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

  rx_pair_t pair_in;
  logic [FUNC_W:0] in_target0, in_target1;
  rx_pair_t head;
  logic pair_push;
  logic pair_ready;
  logic head_valid;
  logic head_pop;
  logic [1:0] unused_pair_count;

  assign pair_in.lane0_valid = req0_valid_i;
  assign pair_in.lane0 = req0_i;
  assign pair_in.target0 = in_target0;
  assign pair_in.lane1_valid = req1_valid_i;
  assign pair_in.lane1_hdr = req1_i.hdr;
  assign pair_in.target1 = in_target1;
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

  assign arrive_known[0] = req0_valid_i && pair_ready && req0_i.sop && pair_in.target0[FUNC_W];
  assign arrive_known[1] = req1_valid_i && pair_ready && pair_in.target1[FUNC_W];
  assign arrive_func[0]  = pair_in.target0[FUNC_W-1:0];
  assign arrive_func[1]  = pair_in.target1[FUNC_W-1:0];

  // Lane 1 carries headers only, and bus master enables gate DMA, not this unit
  logic unused_inputs;
  assign unused_inputs = ^{req1_i.data, req1_i.data_valid, req1_i.sop, req1_i.eop,
                           bar_cfg_i.bus_master};

  // Both lanes share one ready, so the link order of the two lanes is kept.
  assign req0_ready_o = pair_ready;
  assign req1_ready_o = pair_ready;

  fdl_fifo #(
      .WIDTH($bits(rx_pair_t)),
      .DEPTH(2)
  ) u_pair_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pair_push),
      .in_ready_o (pair_ready),
      .in_data_i  (pair_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (unused_pair_count)
  );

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
  logic last_line_bank_q;
  logic line_queue_room;

  logic lane0_done_q, lane0_done_d;
  logic [RX_HDR_BANK_W-1:0] hdr_rr_q;
  logic need_hdr0, need_line0, lane0_pending;
  logic [RX_HDR_BANK_W-1:0] bank0, bank1;
  logic bank0_found, bank1_found;
  logic line_bank;
  logic line_avail;
  logic do0, do1;
  logic lane0_finished;
  logic [RX_SLOT_W-1:0] slot0, slot1;
  logic [RX_LINE_IDX_W-1:0] new_line;
  logic [FUNC_W:0] target0, target1;
  rx_rec_t rec0, rec1;
  logic enq0, enq1;
  logic [RX_QUEUE_W-1:0] enq0_queue, enq1_queue;

  logic open_valid_q;
  logic [RX_SLOT_W-1:0] open_slot_q;
  logic [RX_LINE_IDX_W-1:0] prev_line_q;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_arrived_q, p_arrived_d;

  assign lane0_pending = head.lane0_valid && !lane0_done_q;
  assign need_hdr0 = lane0_pending && head.lane0.sop;
  assign need_line0 = lane0_pending && head.lane0.data_valid;

  // First bank with a free header slot, from a rotating start
  function automatic logic [RX_HDR_BANK_W:0] pick_bank(logic [RX_HDR_BANKS-1:0] avail,
                                                       logic [RX_HDR_BANK_W-1:0] start);
    logic [RX_HDR_BANK_W-1:0] bank;
    for (int unsigned k = 0; k < RX_HDR_BANKS; k++) begin
      bank = start + RX_HDR_BANK_W'(k);
      if (avail[bank]) return {1'b1, bank};
    end
    return '0;
  endfunction

  always_comb begin
    logic [RX_HDR_BANKS-1:0] avail;
    avail = ~hdr_free_empty;
    {bank0_found, bank0} = pick_bank(avail, hdr_rr_q);
    if (need_hdr0 && bank0_found) begin
      avail[bank0] = 1'b0;
    end
    {bank1_found, bank1} = pick_bank(avail, hdr_rr_q + 1'b1);
    if (!need_hdr0) begin
      {bank1_found, bank1} = {bank0_found, bank0};
    end
  end

  // Lines alternate between the two banks. The engines read them back in much
  // the same order, so a read and the queued write mostly meet different banks.
  assign line_avail = |(~line_free_empty) && line_queue_room;
  assign line_bank  = line_free_empty[!last_line_bank_q] ? last_line_bank_q : !last_line_bank_q;

  // An invalidation goes to its port as it is allocated and leaves only a
  // placeholder in the posted queue, which keeps the posted count in order.
  // It waits only while the two-entry port FIFO is full, which it never is
  // while the translation cache takes each invalidation at once.
  logic inv0, inv1;
  logic inv_room;
  logic inv_push;
  tlp_hdr_t inv_in;
  logic [1:0] unused_inv_count;

  assign inv0 = need_hdr0 && head.lane0.hdr.tlp_type == TLP_INV_REQ;
  assign inv1 = head.lane1_valid && head.lane1_hdr.tlp_type == TLP_INV_REQ;

  assign do0 = head_valid && lane0_pending && (!need_hdr0 || bank0_found)
      && (!need_line0 || line_avail) && !(inv0 && !inv_room);
  assign lane0_finished = !head.lane0_valid || lane0_done_q || do0;
  assign do1 = head_valid && head.lane1_valid && lane0_finished && bank1_found
      && !(inv1 && (!inv_room || inv0));
  assign head_pop = head_valid && lane0_finished && (!head.lane1_valid || do1);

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
  assign new_line = {line_free_index[line_bank], line_bank};
  assign target0 = head.target0;
  assign target1 = head.target1;
  assign enq0 = do0 && head.lane0.sop;
  assign enq1 = do1;
  assign enq0_queue = queue_of(head.lane0.hdr);
  assign enq1_queue = queue_of(head.lane1_hdr);

  always_comb begin
    hdr_free_pop = '0;
    if (enq0) begin
      hdr_free_pop[bank0] = 1'b1;
    end
    if (enq1) begin
      hdr_free_pop[bank1] = 1'b1;
    end
    line_free_pop = '0;
    if (do0 && need_line0) begin
      line_free_pop[line_bank] = 1'b1;
    end
  end

  // Records and posted tickets in link order, lane 0 first
  always_comb begin
    p_arrived_d = p_arrived_q;
    rec0 = '0;
    rec0.hdr = head.lane0.hdr;
    rec0.func_known = target0[FUNC_W];
    rec0.func = target0[FUNC_W-1:0];
    rec0.first_line = new_line;
    rec0.ticket = p_arrived_d[head.lane0.hdr.vc];
    if (enq0 && !is_non_posted(head.lane0.hdr.tlp_type)) begin
      p_arrived_d[head.lane0.hdr.vc] = p_arrived_d[head.lane0.hdr.vc] + 1'b1;
    end
    rec1 = '0;
    rec1.hdr = head.lane1_hdr;
    rec1.func_known = target1[FUNC_W];
    rec1.func = target1[FUNC_W-1:0];
    rec1.ticket = p_arrived_d[head.lane1_hdr.vc];
    if (enq1 && !is_non_posted(head.lane1_hdr.tlp_type)) begin
      p_arrived_d[head.lane1_hdr.vc] = p_arrived_d[head.lane1_hdr.vc] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane0_done_q     <= 1'b0;
      hdr_rr_q         <= '0;
      open_valid_q     <= 1'b0;
      open_slot_q      <= '0;
      prev_line_q      <= '0;
      p_arrived_q      <= '0;
      last_line_bank_q <= 1'b1;
    end else begin
      lane0_done_q <= lane0_done_d;
      p_arrived_q  <= p_arrived_d;
      if (enq0 || enq1) begin
        hdr_rr_q <= hdr_rr_q + 1'b1;
      end
      if (do0) begin
        if (head.lane0.sop && !head.lane0.eop) begin
          open_valid_q <= 1'b1;
          open_slot_q  <= slot0;
        end else if (head.lane0.eop) begin
          open_valid_q <= 1'b0;
        end
        if (need_line0) begin
          prev_line_q <= new_line;
          last_line_bank_q <= line_bank;
        end
      end
    end
  end

  assign inv_push = (enq0 && inv0) || (enq1 && inv1);
  assign inv_in   = inv0 ? head.lane0.hdr : head.lane1_hdr;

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

  // Line writes wait in a short queue, because the engines' reads win the
  // line banks. The oldest queued line whose bank is not being read goes, so
  // with lines alternating between banks one write a cycle gets through. The
  // queue is kept in age order, entry 0 oldest, and closes up behind a write.
  // A read of a line still queued is held back until it is written.
  line_write_t line_queue_q[LineQueueDepth];
  line_write_t line_queue_d[LineQueueDepth];
  logic [LineQueueDepth-1:0] line_queue_valid_q, line_queue_valid_d;
  logic [RX_LINE_BANKS-1:0] line_cand_valid;
  logic [RX_LINE_BANKS-1:0][LineQueuePtrW-1:0] line_cand_entry;
  line_write_t [RX_LINE_BANKS-1:0] line_cand;
  logic [RX_LINE_BANKS-1:0] line_bank_write;
  logic [LineQueuePtrW-1:0] line_queue_write_entry;
  logic line_queue_push;
  logic line_queue_pop;
  logic [RX_LINE_BANKS-1:0] line_bank_read;

  assign line_queue_room = !line_queue_valid_q[LineQueueDepth-1];
  assign line_queue_push = do0 && need_line0;

  // The oldest queued line of each bank is its candidate, found from registers
  // alone. The reads of the cycle then only choose between the two candidates,
  // which keeps them off the address path. Entry 0 is the oldest, so its bank
  // goes first.
  always_comb begin
    line_cand_valid = '0;
    line_cand_entry = '0;
    for (int e = LineQueueDepth - 1; e >= 0; e--) begin
      if (line_queue_valid_q[e]) begin
        line_cand_valid[line_queue_q[e].idx[0]] = 1'b1;
        line_cand_entry[line_queue_q[e].idx[0]] = LineQueuePtrW'(e);
      end
    end
  end

  always_comb begin
    logic first_bank;
    first_bank = line_queue_q[0].idx[0];
    line_bank_write = '0;
    if (line_queue_valid_q[0] && !line_bank_read[first_bank]) begin
      line_bank_write[first_bank] = 1'b1;
    end else if (line_cand_valid[!first_bank] && !line_bank_read[!first_bank]) begin
      line_bank_write[!first_bank] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < RX_LINE_BANKS; b++) begin
      line_cand[b] = line_queue_q[0];
      for (int unsigned e = 1; e < LineQueueDepth; e++) begin
        if (line_cand_entry[b] == LineQueuePtrW'(e)) begin
          line_cand[b] = line_queue_q[e];
        end
      end
    end
  end

  assign line_queue_pop = |line_bank_write;
  assign line_queue_write_entry = line_bank_write[1] ? line_cand_entry[1] : line_cand_entry[0];

  always_comb begin
    logic placed;
    placed = !line_queue_push;
    for (int unsigned e = 0; e < LineQueueDepth; e++) begin
      line_queue_d[e] = line_queue_q[e];
      line_queue_valid_d[e] = line_queue_valid_q[e];
      if (line_queue_pop && e >= 32'(line_queue_write_entry)) begin
        if (e + 1 < LineQueueDepth) begin
          line_queue_d[e] = line_queue_q[e+1];
          line_queue_valid_d[e] = line_queue_valid_q[e+1];
        end else begin
          line_queue_valid_d[e] = 1'b0;
        end
      end
      if (!placed && !line_queue_valid_d[e]) begin
        line_queue_d[e].idx = new_line;
        line_queue_d[e].data = head.lane0.data;
        line_queue_valid_d[e] = 1'b1;
        placed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_queue_valid_q <= '0;
    end else begin
      line_queue_valid_q <= line_queue_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < LineQueueDepth; e++) begin
      line_queue_q[e] <= line_queue_d[e];
    end
  end

  // Credits taken, one report per accepted TLP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_take_o[0] <= '0;
      credit_take_o[1] <= '0;
    end else begin
      credit_take_o[0].valid  <= enq0;
      credit_take_o[0].is_np  <= is_non_posted(head.lane0.hdr.tlp_type);
      credit_take_o[0].vc     <= head.lane0.hdr.vc;
      credit_take_o[0].shared <= head.lane0.hdr.sh;
      credit_take_o[0].lines  <= tlp_num_lines(head.lane0.hdr);
      credit_take_o[1].valid  <= enq1;
      credit_take_o[1].is_np  <= is_non_posted(head.lane1_hdr.tlp_type);
      credit_take_o[1].vc     <= head.lane1_hdr.vc;
      credit_take_o[1].shared <= head.lane1_hdr.sh;
      credit_take_o[1].lines  <= tlp_num_lines(head.lane1_hdr);
    end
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
      logic emptied;
      add0 = enq0 && enq0_queue == RX_QUEUE_W'(q);
      add1 = enq1 && enq1_queue == RX_QUEUE_W'(q);
      emptied = (queue_count_q[q] == QueueCountW'(dequeue[q]));
      if (dequeue[q]) begin
        queue_head_d[q] = next_slot_q[queue_head_q[q]];
      end
      if (add0) begin
        if (emptied) begin
          queue_head_d[q] = slot0;
        end else begin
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
        end else if (emptied) begin
          queue_head_d[q] = slot1;
        end else begin
          link1_valid = 1'b1;
          link1_addr  = queue_tail_q[q];
          link1_data  = slot1;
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

  // Payload line chains, written as lines arrive
  logic [RX_LINE_IDX_W-1:0] next_line_q[RX_DATA_CREDITS];

  always_ff @(posedge clk_i) begin
    if (do0 && need_line0 && !head.lane0.sop) begin
      next_line_q[prev_line_q] <= new_line;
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

  always_comb begin
    hdr_bank_written = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (hdr_write_valid_q[i]) begin
        hdr_bank_written[hdr_write_q[i].bank] = 1'b1;
      end
    end
  end

  for (genvar q = 0; q < RX_NUM_QUEUES; q++) begin : gen_queue_ready
    logic [RX_SLOT_W-1:0] head_slot;
    assign head_slot = queue_head_q[q];
    assign queue_ready[q] = (queue_count_q[q] != '0)
        && !(open_valid_q && open_slot_q == head_slot)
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
    hdr_free_push = '0;
    hdr_free_push_index = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      logic [RX_SLOT_W-1:0] slot;
      slot = queue_head_q[side_queue[s]];
      if (side_read[s]) begin
        hdr_bank_read[slot[RX_HDR_BANK_W-1:0]] = 1'b1;
        hdr_read_addr[slot[RX_HDR_BANK_W-1:0]] = slot[RX_SLOT_W-1:RX_HDR_BANK_W];
        hdr_free_push[slot[RX_HDR_BANK_W-1:0]] = 1'b1;
        hdr_free_push_index[slot[RX_HDR_BANK_W-1:0]] = slot[RX_SLOT_W-1:RX_HDR_BANK_W];
      end
    end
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
  logic [1:0] line_free;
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
        .line_free_o     (line_free[s]),
        .out_valid_o     (item_valid[s]),
        .out_ready_i     (item_pop[s]),
        .out_item_o      (item[s])
    );
  end

  // Reads win, the non-posted engine first
  logic [1:0] line_queued;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      line_queued[s] = 1'b0;
      for (int unsigned e = 0; e < LineQueueDepth; e++) begin
        if (line_queue_valid_q[e] && line_queue_q[e].idx == line_idx[s]) begin
          line_queued[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic np_bank;
    logic p_bank;
    np_bank = line_idx[SideNonPosted][0];
    p_bank = line_idx[SidePosted][0];
    line_gnt[SideNonPosted] = line_req[SideNonPosted] && !line_queued[SideNonPosted];
    line_gnt[SidePosted] = line_req[SidePosted] && !line_queued[SidePosted]
        && !(line_gnt[SideNonPosted] && np_bank == p_bank);
    line_bank_read = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      if (line_gnt[s]) begin
        line_bank_read[line_idx[s][0]] = 1'b1;
      end
    end
  end

  always_comb begin
    line_free_push = '0;
    line_free_push_index = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      if (line_free[s]) begin
        line_free_push[line_idx[s][0]] = 1'b1;
        line_free_push_index[line_idx[s][0]] = line_idx[s][RX_LINE_IDX_W-1:1];
      end
    end
  end

  for (genvar b = 0; b < RX_LINE_BANKS; b++) begin : gen_line_bank
    logic [RX_LINE_ADDR_W-1:0] line_addr;
    logic write_sel;
    logic read_sel;
    logic read_side;
    assign write_sel = line_bank_write[b];
    assign line_addr = read_sel ? line_idx[read_side][RX_LINE_IDX_W-1:1]
        : line_cand[b].idx[RX_LINE_IDX_W-1:1];
    assign read_side = line_gnt[SideNonPosted] && line_idx[SideNonPosted][0] == 1'(b);
    assign read_sel = read_side || (line_gnt[SidePosted] && line_idx[SidePosted][0] == 1'(b));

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
        .wdata_i(line_cand[b].data),
        .rdata_o(line_rdata[b])
    );

    `FDL_ASSERT(ReadAvoidsLineWrite, !(write_sel && read_sel))
    `FDL_ASSERT(
        OneFreePerBank,
        !(line_free[0] && line_free[1] && line_idx[0][0] == 1'(b) && line_idx[1][0] == 1'(b)))
  end

  // ---------------------------------------------------------------------------
  // Consumers, credits and retirement

  logic [1:0] np_arrive;
  logic [1:0] np_arrive_vc;

  assign np_arrive[0] = req0_valid_i && pair_ready && req0_i.sop && is_non_posted(
      req0_i.hdr.tlp_type
  );
  assign np_arrive[1] = req1_valid_i && pair_ready && is_non_posted(req1_i.hdr.tlp_type);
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
  `FDL_ASSERT(LineSpaceCovered, do0 && need_line0 |-> line_avail)
  // Credits cover every arrival, so only a full line write queue holds one back
  `FDL_ASSERT(NoStuckArrival,
              head_valid && lane0_pending && line_queue_room && !(inv0 && !inv_room) |-> do0)
  `FDL_ASSERT(InvHeld, inv_valid_o && !inv_ready_i |=> inv_valid_o && $stable(inv_o))
  `FDL_ASSERT(
      QueueCountInRange,
      queue_count_q[0] + queue_count_q[1] + queue_count_q[2] + queue_count_q[3] <= QueueCountW'(RX_HDR_CREDITS))
  `FDL_ASSERT_KNOWN(ReadyKnown, pair_ready)
  `FDL_ASSERT_KNOWN(TakeKnown, {credit_take_o[0].valid, credit_take_o[1].valid})
  `FDL_COVER(TwoArrivals, enq0 && enq1)
  `FDL_COVER(SplitPair, do0 && !head_pop)
  `FDL_COVER(BothSidesRead, side_read == 2'b11)
  `FDL_COVER(LineWriteWaits, |line_queue_valid_q && !line_queue_pop)
  `FDL_COVER(LineQueueFull, !line_queue_room)
  `FDL_ASSERT(LineQueueInOrder, $onehot({1'b0, line_queue_valid_q} + 1'b1))
  `FDL_COVER(ReadOfQueuedLine, |(line_req & line_queued))

endmodule
