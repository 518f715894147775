// Receive buffer busy bound: in reset, a function is busy only for its TLPs on their way
// to the queues and for a configuration request of it on offer
//
// The input lanes, the allocation and the dispatch are the units' own. We play the
// unpacker, the free lists, the queues with their engines and every consumer. Once a
// reset has lasted ArrivalBound cycles and no TLP that may be of the function has entered
// for as long, the function is busy only while a configuration request of it is on offer
// to the function manager. A memory request may hit any function's BAR, so it counts as
// an arrival of every function.

module fdl_rxb_busy_fv
  import fdl_pkg::*;
  import fdl_rx_pkg::*;
#(
    localparam int unsigned NumFunctions = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                              req0_valid_i,
    input rx_beat_t                          req0_i,
    input logic                              req1_valid_i,
    input rx_beat_t                          req1_i,
    input bar_cfg_t                          bar_cfg_i,
    input logic [NumFunctions-1:0]           in_reset_i,
    input logic                              link_down_i,
    input logic [RX_HDR_BANKS-1:0]           hdr_free_empty_i,
    input logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_index_i,
    input logic [RX_LINE_BANKS-1:0]          line_free_empty_i,
    input logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_index_i,
    input logic [RX_LINE_BANKS-1:0]          line_bank_read_i,
    input logic                              inv_ready_i,
    input logic [1:0]                        item_valid_i,
    input rx_item_t [1:0]                    item_i,
    input logic [1:0]                        item_stale_i,
    input logic                              cfg_ready_i,
    input logic                              msg_ready_i,
    input logic                              misc_ready_i,
    input logic                              mgr_wr_ready_i,
    input logic                              mgr_rd_ready_i,
    input mgr_retire_t                       mgr_retire_i,
    input logic                              back_i,
    input logic                              back_vc_i
);

  localparam int unsigned BuiltFunctions = NUM_FUNCTIONS;
  localparam int unsigned InvWait = 2;
  localparam int unsigned ArrivalBound = 20;
  localparam int unsigned AgeW = 5;

  typedef logic [AgeW-1:0] age_t;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Input lanes, allocation and dispatch
  logic req0_ready;
  logic req1_ready;
  rx_lane_t [1:0] head;
  logic head_valid;
  logic head_pop;
  logic [1:0] pair_count;
  logic pair_push;
  logic [1:0] arrive_known;
  logic [1:0][FUNC_W-1:0] arrive_func;
  logic [1:0] np_arrive;
  logic [1:0] np_arrive_vc;
  logic [1:0] inv_arrive;
  credit_free_t credit_take[2];

  logic [BuiltFunctions-1:0] in_reset;

  assign in_reset = BuiltFunctions'(in_reset_i);

  fdl_rx_input #(
      .NUM_FUNCTIONS(BuiltFunctions)
  ) u_input (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req0_valid_i  (req0_valid_i),
      .req0_i        (req0_i),
      .req0_ready_o  (req0_ready),
      .req1_valid_i  (req1_valid_i),
      .req1_i        (req1_i),
      .req1_ready_o  (req1_ready),
      .bar_cfg_i     (bar_cfg_i),
      .head_o        (head),
      .head_valid_o  (head_valid),
      .head_pop_i    (head_pop),
      .pair_count_o  (pair_count),
      .pair_push_o   (pair_push),
      .arrive_known_o(arrive_known),
      .arrive_func_o (arrive_func),
      .np_arrive_o   (np_arrive),
      .np_arrive_vc_o(np_arrive_vc),
      .inv_arrive_o  (inv_arrive),
      .credit_take_o (credit_take)
  );

  logic [RX_HDR_BANKS-1:0] hdr_free_pop;
  logic [RX_LINE_BANKS-1:0] line_free_pop;
  logic enq0, enq1;
  logic [RX_QUEUE_W-1:0] enq0_queue, enq1_queue;
  logic [RX_SLOT_W-1:0] slot0, slot1;
  logic [1:0] hdr_write_valid;
  rx_hdr_write_t [1:0] hdr_write;
  logic [RX_HDR_BANKS-1:0] hdr_bank_written;
  logic [1:0] open_valid;
  logic [1:0][RX_SLOT_W-1:0] open_slot;
  logic cut_valid;
  logic cut_lane;
  logic [2:0] cut_lines;
  logic [1:0] line_write;
  logic [1:0][RX_LINE_BANK_W-1:0] line_write_bank;
  logic [1:0] chain;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_from;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_to;
  logic inv_valid;
  tlp_hdr_t inv;

  fdl_rx_alloc u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_down_i       (link_down_i),
      .head_i            (head),
      .head_valid_i      (head_valid),
      .head_pop_o        (head_pop),
      .pair_count_i      (pair_count),
      .pair_push_i       (pair_push),
      .hdr_free_empty_i  (hdr_free_empty_i),
      .hdr_free_index_i  (hdr_free_index_i),
      .hdr_free_pop_o    (hdr_free_pop),
      .line_free_empty_i (line_free_empty_i),
      .line_free_index_i (line_free_index_i),
      .line_bank_read_i  (line_bank_read_i),
      .line_free_pop_o   (line_free_pop),
      .enq0_o            (enq0),
      .enq0_queue_o      (enq0_queue),
      .slot0_o           (slot0),
      .enq1_o            (enq1),
      .enq1_queue_o      (enq1_queue),
      .slot1_o           (slot1),
      .hdr_write_valid_o (hdr_write_valid),
      .hdr_write_o       (hdr_write),
      .hdr_bank_written_o(hdr_bank_written),
      .open_valid_o      (open_valid),
      .open_slot_o       (open_slot),
      .cut_valid_o       (cut_valid),
      .cut_lane_o        (cut_lane),
      .cut_lines_o       (cut_lines),
      .line_write_o      (line_write),
      .line_write_bank_o (line_write_bank),
      .chain_o           (chain),
      .chain_from_o      (chain_from),
      .chain_to_o        (chain_to),
      .inv_valid_o       (inv_valid),
      .inv_o             (inv),
      .inv_ready_i       (inv_ready_i)
  );

  logic [1:0] queued_known;
  logic [1:0][FUNC_W-1:0] queued_func;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      queued_known[lane] = hdr_write_valid[lane] && hdr_write[lane].rec.func_known;
      queued_func[lane] = hdr_write[lane].rec.func;
    end
  end

  logic [1:0] item_pop;
  logic [1:0] item_early_pop;
  credit_free_t credit_free[2];
  logic cfg_valid;
  rx_beat_t cfg;
  logic msg_valid;
  rx_beat_t msg;
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  logic mgr_wr_valid;
  mgr_wr_beat_t mgr_wr;
  logic mgr_rd_valid;
  mgr_rd_req_t mgr_rd;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_retired;
  err_event_t err;
  logic [BuiltFunctions-1:0] busy;
  logic append;
  logic append_down;
  logic append_reset;
  logic [RX_SLOT_W-1:0] append_slot;
  logic [FUNC_W-1:0] append_func;
  logic append_vc;
  logic drop_back;
  logic [FUNC_W-1:0] drop_back_func;
  logic [1:0] drop_back_units;

  fdl_rx_dispatch #(
      .NUM_FUNCTIONS(BuiltFunctions)
  ) u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .item_valid_i   (item_valid_i),
      .item_i         (item_i),
      .item_pop_o     (item_pop),
      .item_early_pop_o(item_early_pop),
      .item_stale_i   (item_stale_i),
      .np_arrive_i    (np_arrive),
      .np_arrive_vc_i (np_arrive_vc),
      .inv_arrive_i   (inv_arrive),
      .arrive_known_i (arrive_known),
      .arrive_func_i  (arrive_func),
      .queued_known_i (queued_known),
      .queued_func_i  (queued_func),
      .back_i         (back_i),
      .back_vc_i      (back_vc_i),
      .append_o       (append),
      .append_down_o  (append_down),
      .append_reset_o (append_reset),
      .append_slot_o  (append_slot),
      .append_func_o  (append_func),
      .append_vc_o    (append_vc),
      .drop_back_o    (drop_back),
      .drop_back_func_o(drop_back_func),
      .drop_back_units_o(drop_back_units),
      .func_in_reset_i(in_reset),
      .link_down_i    (link_down_i),
      .credit_free_o  (credit_free),
      .cfg_valid_o    (cfg_valid),
      .cfg_o          (cfg),
      .cfg_ready_i    (cfg_ready_i),
      .msg_valid_o    (msg_valid),
      .msg_o          (msg),
      .msg_ready_i    (msg_ready_i),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready_i),
      .mgr_wr_valid_o (mgr_wr_valid),
      .mgr_wr_o       (mgr_wr),
      .mgr_wr_ready_i (mgr_wr_ready_i),
      .mgr_rd_valid_o (mgr_rd_valid),
      .mgr_rd_o       (mgr_rd),
      .mgr_rd_ready_i (mgr_rd_ready_i),
      .mgr_retire_i   (mgr_retire_i),
      .p_retired_o    (p_retired),
      .err_o          (err),
      .func_busy_o    (busy)
  );

  // Environment. The unpacker offers nothing while the link is down. The sender stays
  // within the credits, which the header and line stores cover, so some bank always has a
  // free entry, and the engines read at most two of the four line banks. The translation
  // cache takes an invalidation within InvWait cycles. A configuration request on offer
  // names its target in its record.
  logic [2:0] inv_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_stall_q <= '0;
    end else begin
      inv_stall_q <= (inv_valid && !inv_ready_i) ? inv_stall_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!(link_down_i && (req0_valid_i || req1_valid_i)));
    assume (~hdr_free_empty_i != '0);
    assume ((~line_free_empty_i & ~line_bank_read_i) != '0);
    if (inv_stall_q >= 3'(InvWait)) begin
      assume (inv_ready_i);
    end
    for (int side = 0; side < 2; side++) begin
      if (item_i[side].route == ROUTE_CFG) begin
        assume (item_i[side].rec.func_known);
        assume (item_i[side].rec.func == info_cfg_t'(item_i[side].rec.hdr.info).target);
      end
    end
  end

  // A TLP that may be of a function: a memory request, or one that names it
  function automatic logic names_function(tlp_hdr_t hdr, int func);
    case (hdr.tlp_type)
      TLP_CFGRD, TLP_CFGWR: return int'(info_cfg_t'(hdr.info).target) == func;
      TLP_INV_REQ: return int'(info_inv_t'(hdr.info).target) == func;
      TLP_MSG, TLP_MSGD: return int'(info_msg_t'(hdr.info).target) == func;
      default: return 1'b1;
    endcase
  endfunction

  // Cycles since the later of the reset start and the last TLP of the function to enter
  logic [NumFunctions-1:0] in_reset_q;
  age_t age_q[NumFunctions];
  logic [NumFunctions-1:0] entered;

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      entered[func] = (req0_valid_i && req0_ready && req0_i.sop &&
                       names_function(req0_i.hdr, func)) ||
                      (req1_valid_i && req1_ready && req1_i.sop &&
                       names_function(req1_i.hdr, func));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '0;
      age_q <= '{default: '0};
    end else begin
      in_reset_q <= in_reset_i;
      for (int func = 0; func < NumFunctions; func++) begin
        if (!in_reset_i[func] || entered[func]) begin
          age_q[func] <= '0;
        end else if (age_q[func] != '1) begin
          age_q[func] <= age_q[func] + 1'b1;
        end
      end
    end
  end

  // Invariant for the induction step: the dispatch's count of a function's TLPs on their
  // way, with its registered arrivals, equals the TLPs of the function that wait in the
  // lane FIFOs for allocation plus the records being written
  function automatic logic lane_entry_of(rx_lane_t entry, int func);
    return entry.valid && entry.beat.sop && entry.target[FUNC_W] &&
        int'(entry.target[FUNC_W-1:0]) == func;
  endfunction

  int unsigned on_way[NumFunctions];
  int unsigned counted[NumFunctions];

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      on_way[func] = 0;
      counted[func] = int'(u_dispatch.u_queuing.count_q[func]);
      for (int lane = 0; lane < 2; lane++) begin
        if (u_dispatch.arrive_known_q[lane] && int'(u_dispatch.arrive_func_q[lane]) == func) begin
          counted[func] += 1;
        end
        if (queued_known[lane] && int'(queued_func[lane]) == func) begin
          on_way[func] += 1;
        end
      end
    end
    for (int func = 0; func < NumFunctions; func++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot < int'(u_input.gen_lane_fifo[0].u_lane_fifo.count_q)) begin
          if (lane_entry_of(u_input.gen_lane_fifo[0].u_lane_fifo.storage_q[
                  (int'(u_input.gen_lane_fifo[0].u_lane_fifo.read_ptr_q) + slot) % 2], func) &&
              !(slot == 0 && u_alloc.lane0_done_q)) begin
            on_way[func] += 1;
          end
        end
        if (slot < int'(u_input.gen_lane_fifo[1].u_lane_fifo.count_q)) begin
          if (lane_entry_of(u_input.gen_lane_fifo[1].u_lane_fifo.storage_q[
                  (int'(u_input.gen_lane_fifo[1].u_lane_fifo.read_ptr_q) + slot) % 2], func)) begin
            on_way[func] += 1;
          end
        end
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      assert (u_input.gen_lane_fifo[0].u_lane_fifo.count_q ==
              u_input.gen_lane_fifo[1].u_lane_fifo.count_q);
      assert (u_input.gen_lane_fifo[0].u_lane_fifo.read_ptr_q ==
              u_input.gen_lane_fifo[1].u_lane_fifo.read_ptr_q);
      assert (u_input.gen_lane_fifo[0].u_lane_fifo.write_ptr_q ==
              u_input.gen_lane_fifo[1].u_lane_fifo.write_ptr_q);
      assert (u_input.gen_lane_fifo[0].u_lane_fifo.out_of_reset_q ==
              u_input.gen_lane_fifo[1].u_lane_fifo.out_of_reset_q);
      assert (u_input.gen_lane_fifo[0].u_lane_fifo.count_q <= 2'd2);
      assert (!u_alloc.lane0_done_q || u_input.gen_lane_fifo[0].u_lane_fifo.count_q != '0);
      assert (int'(u_input.gen_lane_fifo[0].u_lane_fifo.write_ptr_q) ==
              (int'(u_input.gen_lane_fifo[0].u_lane_fifo.read_ptr_q) +
               int'(u_input.gen_lane_fifo[0].u_lane_fifo.count_q)) % 2);
      for (int func = 0; func < NumFunctions; func++) begin
        assert (counted[func] == on_way[func]);
      end
    end
  end

  // Property
  logic [NumFunctions-1:0] cfg_offered;

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      cfg_offered[func] = cfg_valid && int'(info_cfg_t'(cfg.hdr.info).target) == func;
    end
  end

  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset_i[func] && age_q[func] >= age_t'(ArrivalBound)) begin
          assert (!busy[func] || cfg_offered[func]);
        end
      end
    end
  end

  // Reachability: function 0 busy in reset for a TLP on its way after an invalidation
  // stalled the allocation, and function 1 going quiet in reset
  logic [NumFunctions-1:0] busy_q;
  logic inv_stalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      inv_stalled_q <= 1'b0;
    end else begin
      busy_q <= busy[NumFunctions-1:0];
      inv_stalled_q <= inv_stalled_q || inv_stall_q == 3'(InvWait);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (in_reset_i[0] && busy[0] && !cfg_offered[0] && age_q[0] >= age_t'(4) &&
             inv_stalled_q);
      cover (in_reset_i[1] && busy_q[1] && !busy[1] && u_dispatch.queuing_busy[1] == 1'b0 &&
             age_q[1] >= age_t'(2));
    end
  end

  logic unused;
  assign unused = ^{credit_take[0], credit_take[1], hdr_free_pop, line_free_pop, enq0, enq1,
                    enq0_queue, enq1_queue, slot0, slot1, hdr_bank_written, open_valid,
                    open_slot, cut_valid, cut_lane, cut_lines, line_write, line_write_bank,
                    chain, chain_from, chain_to, inv, item_pop, credit_free[0],
                    credit_free[1], msg_valid, msg, misc_valid, misc_desc, misc_line,
                    mgr_wr_valid, mgr_wr, mgr_rd_valid, mgr_rd, p_retired, err, in_reset_q,
                    busy[BuiltFunctions-1:NumFunctions]};

endmodule
