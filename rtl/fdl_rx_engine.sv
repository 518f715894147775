// Receive dispatch engine for the posted or the non-posted queues of both VCs.
// Each cycle it takes the head record of one VC queue, decides where the TLP
// goes, and emits one beat per payload line (one beat for a TLP without
// payload), freeing each line as it is read. The store registers the read
// address, so a beat lands in the small output queue two cycles after it is
// emitted, when its line data returns.

`include "fdl_assert.svh"

module fdl_rx_engine #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter bit          NON_POSTED    = 1'b0,
    parameter int unsigned OUT_DEPTH     = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Head records of the two VC queues
    input  logic    [fdl_pkg::NUM_VCS-1:0] rec_valid_i,
    input  fdl_rx_pkg::rx_rec_t [fdl_pkg::NUM_VCS-1:0] rec_i,
    output logic    [fdl_pkg::NUM_VCS-1:0] rec_pop_o,

    input logic [NUM_FUNCTIONS-1:0] func_in_reset_i,
    input logic [NUM_FUNCTIONS-1:0] func_contained_i,

    // Line store access
    output logic                                                      line_req_o,
    output logic [fdl_rx_pkg::RX_LINE_IDX_W-1:0]                      line_idx_o,
    input  logic                                                      line_gnt_i,
    input  logic [fdl_rx_pkg::RX_LINE_IDX_W-1:0]                      line_next_i,
    input  logic [fdl_rx_pkg::RX_LINE_BANKS-1:0][fdl_pkg::LINE_W-1:0] line_rdata_i,

    // Dispatched beats
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output fdl_rx_pkg::rx_item_t out_item_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam int unsigned CountW = $clog2(OUT_DEPTH + 1);

  logic active_q, active_d;
  logic vc_q, vc_d;
  logic rr_q, rr_d;
  logic [2:0] beat_q, beat_d;
  logic [RX_LINE_IDX_W-1:0] line_q, line_d;
  rx_route_e route_q, route_d;
  logic log_err_q, log_err_d;

  logic cur_vc;
  logic cur_valid;
  rx_rec_t cur_rec;
  logic [2:0] num_lines;
  logic has_line;
  logic last_beat;
  logic first_beat;
  rx_route_e head_route;
  logic head_log_err;
  rx_route_e cur_route;
  logic out_space;
  logic emit;

  logic emit_q;
  rx_item_t emit_item_q;
  logic [RX_LINE_BANK_W-1:0] emit_bank_q;
  logic data_q;
  rx_item_t data_item_q;
  logic [RX_LINE_BANK_W-1:0] data_bank_q;
  rx_item_t push_item;
  logic fifo_in_ready;
  logic [CountW-1:0] fifo_count;

  // VC choice, held for the beats of one TLP
  always_comb begin
    if (active_q) begin
      cur_vc = vc_q;
    end else if (rec_valid_i[0] && rec_valid_i[1]) begin
      cur_vc = rr_q;
    end else begin
      cur_vc = rec_valid_i[1];
    end
  end

  assign cur_valid = rec_valid_i[cur_vc];
  assign cur_rec = rec_i[cur_vc];
  assign num_lines = cur_rec.cut_off ? cur_rec.cut_lines : tlp_num_lines(cur_rec.hdr);
  assign first_beat = !active_q;
  assign has_line = (num_lines != 3'd0);
  assign last_beat = !has_line || (beat_q == num_lines - 3'd1);

  // Routing of the head TLP
  always_comb begin
    logic usable;
    usable = cur_rec.func_known && !func_in_reset_i[cur_rec.func]
        && !func_contained_i[cur_rec.func];
    head_route = ROUTE_MSG;
    head_log_err = 1'b0;
    if (NON_POSTED) begin
      unique case (cur_rec.hdr.tlp_type)
        TLP_MRD: begin
          head_route   = usable ? ROUTE_AXI_RD : ROUTE_UR;
          head_log_err = !usable;
        end
        TLP_CFGRD, TLP_CFGWR: head_route = ROUTE_CFG;
        default: head_route = ROUTE_MSG;
      endcase
    end else begin
      unique case (cur_rec.hdr.tlp_type)
        TLP_MWR: begin
          head_route   = usable ? ROUTE_AXI_WR : ROUTE_DROP;
          head_log_err = !usable;
        end
        TLP_INV_REQ: head_route = ROUTE_INV;
        default: head_route = ROUTE_MSG;
      endcase
    end
    if (cur_rec.cut_off) begin
      head_route   = ROUTE_DROP;
      head_log_err = 1'b0;
    end
  end

  assign cur_route = first_beat ? head_route : route_q;

  // Beat emission
  // A beat leaving the FIFO this cycle makes room, so three entries cover the
  // two beats in flight at one beat a cycle
  assign out_space = (32'(fifo_count) + 32'(emit_q) + 32'(data_q) - 32'(out_valid_o && out_ready_i))
      < OUT_DEPTH;
  assign line_req_o = cur_valid && has_line && out_space;
  assign line_idx_o = first_beat ? cur_rec.first_line : line_q;
  assign emit = cur_valid && out_space && (!has_line || line_gnt_i);

  always_comb begin
    rec_pop_o = '0;
    active_d  = active_q;
    vc_d      = vc_q;
    rr_d      = rr_q;
    beat_d    = beat_q;
    line_d    = line_q;
    route_d   = route_q;
    log_err_d = log_err_q;
    if (emit) begin
      if (last_beat) begin
        rec_pop_o[cur_vc] = 1'b1;
        active_d = 1'b0;
        beat_d = '0;
        rr_d = !cur_vc;
      end else begin
        active_d = 1'b1;
        vc_d = cur_vc;
        beat_d = beat_q + 3'd1;
        line_d = line_next_i;
        if (first_beat) begin
          route_d   = head_route;
          log_err_d = head_log_err;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      vc_q      <= 1'b0;
      rr_q      <= 1'b0;
      beat_q    <= '0;
      line_q    <= '0;
      route_q   <= ROUTE_DROP;
      log_err_q <= 1'b0;
    end else begin
      active_q  <= active_d;
      vc_q      <= vc_d;
      rr_q      <= rr_d;
      beat_q    <= beat_d;
      line_q    <= line_d;
      route_q   <= route_d;
      log_err_q <= log_err_d;
    end
  end

  // Beat registers while the line store answers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= 1'b0;
      data_q <= 1'b0;
    end else begin
      emit_q <= emit;
      data_q <= emit_q;
    end
  end

  // Beat registers load every cycle, and the valid bits say which are live
  always_ff @(posedge clk_i) begin
    emit_item_q.route      <= cur_route;
    emit_item_q.log_err    <= first_beat ? head_log_err : log_err_q;
    emit_item_q.rec        <= cur_rec;
    emit_item_q.data       <= '0;
    emit_item_q.data_valid <= has_line;
    emit_item_q.sop        <= first_beat;
    emit_item_q.eop        <= last_beat;
    emit_bank_q            <= line_idx_o[RX_LINE_BANK_W-1:0];
  end

  always_ff @(posedge clk_i) begin
    data_item_q <= emit_item_q;
    data_bank_q <= emit_bank_q;
  end

  always_comb begin
    push_item = data_item_q;
    if (data_item_q.data_valid) begin
      push_item.data = line_rdata_i[data_bank_q];
    end
  end

  // Output queue. Two output registers take turns, so the consumers' paths
  // start at flops behind one 2:1 select. The consumer's pop only moves the
  // read side, and a register is refilled at the earliest in the cycle after
  // it was popped, which keeps the pop off the load enables of the wide item.
  // Beats that find no empty register wait in a FIFO, which needs two entries
  // because a register popped in the cycle a beat arrives is not yet empty.
  localparam int unsigned SpillDepth = OUT_DEPTH - 1;

  logic [1:0] reg_valid_q, reg_valid_d;
  rx_item_t reg_item_q[2];
  logic read_sel_q;
  logic write_sel_q;
  logic out_pop;
  logic reg_free;
  logic load;
  logic spill_valid;
  logic spill_push;
  logic spill_pop;
  rx_item_t spill_item;
  logic [$clog2(SpillDepth+1)-1:0] spill_count;

  assign out_valid_o = reg_valid_q[read_sel_q];
  assign out_item_o = reg_item_q[read_sel_q];
  assign out_pop = out_valid_o && out_ready_i;

  // Older beats in the FIFO go first
  assign reg_free = !reg_valid_q[write_sel_q];
  assign load = reg_free && (spill_valid || data_q);
  assign spill_pop = reg_free && spill_valid;
  assign spill_push = data_q && !(reg_free && !spill_valid);

  fdl_fifo #(
      .WIDTH($bits(rx_item_t)),
      .DEPTH(SpillDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (spill_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_item),
      .out_valid_o(spill_valid),
      .out_ready_i(spill_pop),
      .out_data_o (spill_item),
      .count_o    (spill_count)
  );

  always_comb begin
    reg_valid_d = reg_valid_q;
    if (load) begin
      reg_valid_d[write_sel_q] = 1'b1;
    end
    if (out_pop) begin
      reg_valid_d[read_sel_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_valid_q <= '0;
      read_sel_q  <= 1'b0;
      write_sel_q <= 1'b0;
    end else begin
      reg_valid_q <= reg_valid_d;
      read_sel_q  <= read_sel_q ^ out_pop;
      write_sel_q <= write_sel_q ^ load;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : gen_out_reg
    always_ff @(posedge clk_i) begin
      if (load && write_sel_q == 1'(r)) begin
        reg_item_q[r] <= spill_valid ? spill_item : push_item;
      end
    end
  end

  assign fifo_count = CountW'(reg_valid_q[0]) + CountW'(reg_valid_q[1]) + spill_count;

  `FDL_ASSERT(PushHasRoom, spill_push |-> fifo_in_ready)
  `FDL_ASSERT(LoadOnlyEmpty, load |-> !reg_valid_q[write_sel_q])
  `FDL_ASSERT(StoredWithinDepth,
              32'(reg_valid_q[0]) + 32'(reg_valid_q[1]) + 32'(spill_count) <= OUT_DEPTH)
  `FDL_ASSERT(RegistersInTurn, reg_valid_q[!read_sel_q] |-> reg_valid_q[read_sel_q])
  `FDL_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_item_o))
  `FDL_ASSERT(HeldVcStaysValid, active_q |-> rec_valid_i[vc_q])
  `FDL_ASSERT(BeatInRange, active_q |-> beat_q < tlp_num_lines(rec_i[vc_q].hdr))
  `FDL_ASSERT(GrantOnlyOnRequest, line_gnt_i |-> line_req_o)
  `FDL_ASSERT(CutShort, cur_valid && cur_rec.cut_off |-> num_lines < tlp_num_lines(cur_rec.hdr))
  `FDL_ASSERT_KNOWN(RouteKnown, !cur_valid || !$isunknown(cur_route))
  `FDL_COVER(BothVcsWaiting, !active_q && rec_valid_i == 2'b11)
  `FDL_COVER(MultiLineTlp, emit && !first_beat && last_beat)
  `FDL_COVER(CutOffDropped, emit && first_beat && cur_rec.cut_off)

endmodule
