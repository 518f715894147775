// DMA write path: AXI AW and W into posted TLPs, B in AW order
//
// AWs wait in a queue of slots and are looked up as they arrive, so the lookup
// runs ahead of the data. W beats then pass three stages once the head AW has
// its translation: line address and burst, strobe run, and the TLP cut that
// loads the line and, with a TLP's last line, its header. Bursts of bad shape,
// of a blocked function or with a failed translation are taken and dropped.
// The last TLP that a translated burst queues carries its epoch, so a TLP that
// ends at a 512-byte cut waits until the strobes of the next beat are known.

`include "fdl_assert.svh"

module fdl_dma_write #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [fdl_pkg::AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [                    7:0] s_axi_awlen_i,
    input  logic [                    2:0] s_axi_awsize_i,
    input  logic [                    1:0] s_axi_awburst_i,
    input  logic [fdl_pkg::AXI_USER_W-1:0] s_axi_awuser_i,
    input  logic                           s_axi_awvalid_i,
    output logic                           s_axi_awready_o,
    input  logic [fdl_pkg::AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [fdl_pkg::AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                           s_axi_wvalid_i,
    output logic                           s_axi_wready_o,
    output logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_bid_o,
    output logic [                    1:0] s_axi_bresp_o,
    output logic                           s_axi_bvalid_o,
    input  logic                           s_axi_bready_i,

    input logic               [7:0] tc_vc_map_i,
    input logic                     link_up_i,
    input fdl_pkg::func_vec_t       func_in_reset_i,
    input fdl_pkg::func_vec_t       func_contained_i,
    input fdl_pkg::func_vec_t       bus_master_i,
    input fdl_pkg::func_vec_t       ats_enable_i,

    output logic               lookup_valid_o,
    output fdl_pkg::atc_req_t  lookup_o,
    input  logic               lookup_ready_i,
    input  logic               result_valid_i,
    input  fdl_pkg::atc_rsp_t  result_i,
    output logic               release_valid_o,
    output fdl_pkg::xlat_tag_t release_o,
    input  logic               release_ready_i,

    output logic                                     dma_wr_line_valid_o,
    output logic               [fdl_pkg::LINE_W-1:0] dma_wr_line_o,
    input  logic                                     dma_wr_line_ready_i,
    output logic                                     dma_wr_hdr_valid_o,
    output fdl_pkg::txq_desc_t                       dma_wr_hdr_o,
    input  logic                                     dma_wr_hdr_ready_i,

    output fdl_pkg::err_event_t err_o,
    input  logic                err_ready_i,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned LineAddrW = AXI_ADDR_W - $clog2(LINE_BYTES);
  localparam int unsigned DwIdxW = DW_IDX_W;
  localparam int unsigned InDepth = 2;
  localparam int unsigned BDepth = 4;
  localparam int unsigned Slots = DMA_WRITE_SLOTS;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned FuncIdxW = (NUM_FUNCTIONS > 1) ? $clog2(NUM_FUNCTIONS) : 1;
  // Slots, three pipeline stages, the B register and the B FIFO
  localparam int unsigned BusyW = $clog2(Slots + BDepth + 5);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } w_t;

  // A beat with its burst context
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [FUNC_W-1:0]     func;
    logic                  vc;
    logic                  ro;
    logic [LineAddrW-1:0]  line;
    logic                  first;
    logic                  last;
    logic                  blocked;
    logic                  bad_shape;
    logic                  counted;
    xlat_tag_t             xlat;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    logic [FUNC_W-1:0]   func;
    logic                counted;
  } b_t;

  // DW of the lowest and highest strobed byte
  function automatic logic [DwIdxW-1:0] lowest_dw(logic [AXI_STRB_W-1:0] bits);
    logic [DwIdxW-1:0] index;
    index = '0;
    for (int i = LINE_DW - 1; i >= 0; i--) begin
      if (bits[4*i+:4] != '0) index = DwIdxW'(i);
    end
    return index;
  endfunction

  function automatic logic [DwIdxW-1:0] highest_dw(logic [AXI_STRB_W-1:0] bits);
    logic [DwIdxW-1:0] index;
    index = '0;
    for (int i = 0; i < LINE_DW; i++) begin
      if (bits[4*i+:4] != '0) index = DwIdxW'(i);
    end
    return index;
  endfunction

  //--------------------------------------------------------------------------
  // AW slots and their lookups

  dma_axi_req_t aw_in, aw_head;
  dma_xlat_t head_xlat;
  dma_axi_req_t slot_req_q[Slots];
  dma_xlat_t slot_xlat_q[Slots];
  logic [Slots-1:0] slot_in_reset_q;
  logic [SlotW-1:0] slot_head_q, slot_tail_q;
  logic [SlotW:0] slot_count_q;
  logic slots_open_q;
  logic aw_accept;
  logic aw_head_valid, aw_pop;
  logic [FUNC_W-1:0] aw_in_func;
  logic aw_in_lookup;

  w_t w_in, w_head;
  logic w_head_valid, w_pop;
  logic [$clog2(InDepth+1)-1:0] w_count_unused;

  assign aw_in = '{
          id: s_axi_awid_i,
          addr: s_axi_awaddr_i,
          len: s_axi_awlen_i,
          size: s_axi_awsize_i,
          burst: s_axi_awburst_i,
          user: s_axi_awuser_i
      };
  assign aw_in_func = s_axi_awuser_i[FUNC_W-1:0];
  assign aw_in_lookup = int'(aw_in_func) < NUM_FUNCTIONS && ats_enable_i[aw_in_func] &&
      !dma_bad_shape(
      aw_in.addr[11:7], aw_in.len, aw_in.size, aw_in.burst
  );

  // Ready stays low in reset, as in the FIFOs
  assign s_axi_awready_o = slots_open_q && slot_count_q != (SlotW + 1)'(Slots);
  assign aw_accept = s_axi_awvalid_i && s_axi_awready_o;

  assign aw_head = slot_req_q[slot_head_q];
  assign head_xlat = slot_xlat_q[slot_head_q];
  assign aw_head_valid = slot_count_q != '0 && (!head_xlat.needed || head_xlat.done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_open_q <= 1'b0;
      slot_head_q <= '0;
      slot_tail_q <= '0;
      slot_count_q <= '0;
      slot_xlat_q <= '{default: '0};
      slot_in_reset_q <= '0;
    end else begin
      slots_open_q <= 1'b1;
      if (aw_accept) begin
        slot_tail_q <= slot_tail_q + 1'b1;
        slot_xlat_q[slot_tail_q] <= '{
            needed: aw_in_lookup,
            done: 1'b0,
            ok: 1'b0,
            page: '0,
            epoch: '0
        };
        slot_in_reset_q[slot_tail_q] <= func_in_reset_i[aw_in_func];
      end
      if (aw_pop) begin
        slot_head_q <= slot_head_q + 1'b1;
      end
      slot_count_q <= slot_count_q + (SlotW + 1)'(aw_accept) - (SlotW + 1)'(aw_pop);

      // A result may arrive while its slot is the head, never after the pop
      if (result_valid_i) begin
        slot_xlat_q[result_i.id[SlotW-1:0]].done  <= 1'b1;
        slot_xlat_q[result_i.id[SlotW-1:0]].ok    <= result_i.ok;
        slot_xlat_q[result_i.id[SlotW-1:0]].page  <= result_i.page;
        slot_xlat_q[result_i.id[SlotW-1:0]].epoch <= result_i.epoch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_accept) begin
      slot_req_q[slot_tail_q] <= aw_in;
    end
  end

  fdl_dma_lookup_queue #(
      .SLOTS(Slots),
      .WRITE(1'b1)
  ) u_lookup_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (aw_accept && aw_in_lookup),
      .push_slot_i   (slot_tail_q),
      .slot_req_i    (slot_req_q),
      .lookup_valid_o(lookup_valid_o),
      .lookup_o      (lookup_o),
      .lookup_ready_i(lookup_ready_i)
  );

  fdl_fifo #(
      .WIDTH($bits(w_t)),
      .DEPTH(InDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s_axi_wvalid_i),
      .in_ready_o (s_axi_wready_o),
      .in_data_i  (w_in),
      .out_valid_o(w_head_valid),
      .out_ready_i(w_pop),
      .out_data_o (w_head),
      .count_o    (w_count_unused)
  );

  assign w_in = '{data: s_axi_wdata_i, strb: s_axi_wstrb_i};

  //--------------------------------------------------------------------------
  // Burst checks at the head AW

  logic [FUNC_W-1:0] head_func;
  logic head_bad_shape;
  logic head_blocked;
  logic [PAGE_W-1:0] head_page;

  assign head_func = aw_head.user[FUNC_W-1:0];
  assign head_bad_shape = dma_bad_shape(
      aw_head.addr[11:7], aw_head.len, aw_head.size, aw_head.burst
  );
  // A write that arrived during its function's reset fails even if the reset has
  // ended by its first beat. It is not counted busy, so that a stream of such writes
  // behind a held W channel never holds the reset up.
  assign head_blocked = int'(head_func) >= NUM_FUNCTIONS || func_in_reset_i[head_func] ||
      func_contained_i[head_func] || !bus_master_i[head_func] || !link_up_i ||
      (head_xlat.needed && !head_xlat.ok) || slot_in_reset_q[slot_head_q];
  assign head_page = (head_xlat.needed && head_xlat.ok) ? head_xlat.page :
      aw_head.addr[AXI_ADDR_W-1:PAGE_SHIFT];

  //--------------------------------------------------------------------------
  // Stage 1: beat with its burst context

  logic advance;
  logic stage1_load;
  logic take;
  logic [7:0] beat_q;
  logic burst_blocked_q;
  logic beat_last;
  beat_t stage1_d;
  logic stage1_valid_q;
  beat_t stage1_q;

  // Stage 1 also fills while the stages behind it wait, so a TLP held at a cut
  // gets to see its next beat
  assign stage1_load = advance || !stage1_valid_q;
  assign take = stage1_load && aw_head_valid && w_head_valid;
  assign beat_last = beat_q == aw_head.len;
  assign w_pop = take;
  assign aw_pop = take && beat_last;

  always_comb begin
    stage1_d.id = aw_head.id;
    stage1_d.func = head_func;
    stage1_d.vc = tc_vc_map_i[aw_head.user[8:6]];
    stage1_d.ro = aw_head.user[9];
    stage1_d.line = {head_page, aw_head.addr[11:7] + beat_q[4:0]};
    stage1_d.first = beat_q == '0;
    stage1_d.last = beat_last;
    stage1_d.blocked = (beat_q == '0) ? head_blocked : burst_blocked_q;
    stage1_d.bad_shape = head_bad_shape;
    stage1_d.counted = !slot_in_reset_q[slot_head_q];
    stage1_d.xlat = '{valid: head_xlat.needed && head_xlat.ok, epoch: head_xlat.epoch};
    stage1_d.data = w_head.data;
    stage1_d.strb = w_head.strb;
  end

  // The function checks are taken once, with the first beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q          <= '0;
      burst_blocked_q <= 1'b0;
      stage1_valid_q  <= 1'b0;
      stage1_q        <= '0;
    end else if (stage1_load) begin
      stage1_valid_q <= take;
      if (take) begin
        beat_q          <= beat_last ? '0 : beat_q + 1'b1;
        burst_blocked_q <= stage1_d.blocked;
        stage1_q        <= stage1_d;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Stage 2: strobe run

  logic  stage2_valid_q;
  beat_t stage2_q;
  logic [DwIdxW-1:0] low_q, high_q;
  logic run_ok_q;
  logic [AXI_STRB_W-1:0] run_starts;
  logic run_ok;

  // One contiguous run, reaching the line end unless last and the line start
  // unless first, so the burst's bytes are one unbroken range
  assign run_starts = stage1_q.strb & ~{stage1_q.strb[AXI_STRB_W-2:0], 1'b0};
  assign run_ok = stage1_q.strb != '0 && $onehot0(
      run_starts
  ) && (stage1_q.first || stage1_q.strb[0]) && (stage1_q.last || stage1_q.strb[AXI_STRB_W-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
      stage2_q       <= '0;
      low_q          <= '0;
      high_q         <= '0;
      run_ok_q       <= 1'b0;
    end else if (advance) begin
      stage2_valid_q <= stage1_valid_q;
      if (stage1_valid_q) begin
        stage2_q <= stage1_q;
        low_q    <= lowest_dw(stage1_q.strb);
        high_q   <= highest_dw(stage1_q.strb);
        run_ok_q <= run_ok;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Stage 3: TLP cut and output registers

  logic burst_failed_q;
  logic tlp_open_q;
  logic [LineAddrW-1:0] tlp_start_line_q;
  logic [DwIdxW-1:0] tlp_start_dw_q;
  logic [3:0] tlp_first_be_q;
  logic [FUNC_W-1:0] tlp_func_q;
  logic tlp_vc_q;
  logic tlp_ro_q;

  logic beat_dropped;
  logic strobe_break;
  logic shape_error;
  logic tlp_starts;
  logic tlp_ends;
  logic close_at_cut;
  logic next_breaks;
  logic cut_wait;
  logic close_normal;
  logic close_broken;
  logic [LineAddrW-1:0] start_line;
  logic [DwIdxW-1:0] start_dw;
  logic [3:0] start_be;
  logic [1:0] end_line;
  logic [DwIdxW-1:0] end_dw;
  logic [3:0] end_be;
  logic [6:0] span_dw;
  tlp_hdr_t tlp_hdr;
  info_mem_t tlp_info;
  logic [3:0] low_be, high_be;

  logic line_out_valid_q;
  logic [LINE_W-1:0] line_out_q;
  logic hdr_out_valid_q;
  txq_desc_t hdr_out_q;
  logic b_out_valid_q;
  b_t b_out_q;
  logic b_push;
  logic b_in_ready;
  logic [$clog2(BDepth+1)-1:0] b_count_unused;
  b_t b_head;

  logic err_pending_q;
  err_event_t err_q;
  logic err_event;

  logic burst_marked_q;
  logic marked_now;
  logic release_event;
  logic release_pending_q;
  xlat_tag_t release_q;

  assign low_be = stage2_q.strb[{low_q, 2'b00}+:4];
  assign high_be = stage2_q.strb[{high_q, 2'b00}+:4];

  assign shape_error = stage2_q.first && stage2_q.bad_shape;
  assign strobe_break = !run_ok_q && !stage2_q.blocked && !stage2_q.bad_shape && !burst_failed_q;
  assign beat_dropped = stage2_q.blocked || stage2_q.bad_shape || burst_failed_q || !run_ok_q;
  assign err_event = stage2_valid_q && (shape_error || strobe_break);

  assign tlp_starts = stage2_q.first || stage2_q.line[1:0] == 2'd0;
  assign tlp_ends = stage2_q.last || stage2_q.line[1:0] == 2'd3;
  assign close_normal = stage2_valid_q && !beat_dropped && tlp_ends;
  assign close_broken = stage2_valid_q && strobe_break && tlp_open_q;

  // A translated TLP that ends at a cut before the last beat is the burst's last
  // queued TLP if the next beat breaks its strobes. That beat sits in stage 1 and
  // belongs to the same burst, so its strobe check decides the mark, and we wait
  // for it when it has not arrived.
  assign close_at_cut = close_normal && !stage2_q.last && stage2_q.xlat.valid;
  assign next_breaks = stage1_valid_q && !run_ok;
  assign cut_wait = close_at_cut && !stage1_valid_q;

  // A TLP broken by bad strobes ends with the previous, full line
  always_comb begin
    if (tlp_starts && !close_broken) begin
      start_line = stage2_q.line;
      start_dw   = low_q;
      start_be   = low_be;
    end else begin
      start_line = tlp_start_line_q;
      start_dw   = tlp_start_dw_q;
      start_be   = tlp_first_be_q;
    end
    if (close_broken) begin
      end_line = stage2_q.line[1:0] - 1'b1;
      end_dw   = '1;
      end_be   = 4'hF;
    end else begin
      end_line = stage2_q.line[1:0];
      end_dw   = high_q;
      end_be   = high_be;
    end
  end

  assign span_dw = {end_line, end_dw} - {start_line[1:0], start_dw};

  always_comb begin
    tlp_info = '0;
    tlp_info.addr_dw = {start_line, start_dw};
    tlp_info.at = stage2_q.xlat.valid ? AT_TRANSLATED : AT_UNTRANSLATED;
    tlp_hdr = '0;
    tlp_hdr.tlp_type = TLP_MWR;
    tlp_hdr.len_dw = LEN_W'(span_dw) + 1'b1;
    tlp_hdr.vc = close_broken ? tlp_vc_q : stage2_q.vc;
    tlp_hdr.ro = close_broken ? tlp_ro_q : stage2_q.ro;
    tlp_hdr.req_id = 16'(close_broken ? tlp_func_q : stage2_q.func);
    tlp_hdr.info = 64'(tlp_info);
    if (span_dw == '0) begin
      tlp_hdr.first_be = start_be & end_be;
      tlp_hdr.last_be  = 4'h0;
    end else begin
      tlp_hdr.first_be = start_be;
      tlp_hdr.last_be  = end_be;
    end
  end

  // The pipeline moves as one. Every output register must be empty or leaving.
  assign b_push = b_out_valid_q && b_in_ready && (!hdr_out_valid_q || dma_wr_hdr_ready_i);
  // The last TLP of a translated burst carries its epoch. A burst that queues
  // no such TLP gives the epoch back instead.
  assign marked_now = stage2_q.xlat.valid &&
      (close_broken || (close_normal && stage2_q.last) || (close_at_cut && next_breaks));
  assign release_event = stage2_valid_q && stage2_q.last && stage2_q.xlat.valid &&
      !marked_now && !burst_marked_q;

  assign advance = (!line_out_valid_q || dma_wr_line_ready_i) &&
      (!hdr_out_valid_q || dma_wr_hdr_ready_i) && (!b_out_valid_q || b_push) &&
      !(err_event && err_pending_q) && !(release_event && release_pending_q) && !cut_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_failed_q   <= 1'b0;
      burst_marked_q   <= 1'b0;
      tlp_open_q       <= 1'b0;
      tlp_start_line_q <= '0;
      tlp_start_dw_q   <= '0;
      tlp_first_be_q   <= '0;
      tlp_func_q       <= '0;
      tlp_vc_q         <= 1'b0;
      tlp_ro_q         <= 1'b0;
    end else if (advance && stage2_valid_q) begin
      if (stage2_q.last) begin
        burst_failed_q <= 1'b0;
      end else if (beat_dropped) begin
        burst_failed_q <= 1'b1;
      end
      if (stage2_q.last) begin
        burst_marked_q <= 1'b0;
      end else if (marked_now) begin
        burst_marked_q <= 1'b1;
      end
      if (beat_dropped) begin
        tlp_open_q <= 1'b0;
      end else if (tlp_starts) begin
        tlp_open_q       <= !tlp_ends;
        tlp_start_line_q <= stage2_q.line;
        tlp_start_dw_q   <= low_q;
        tlp_first_be_q   <= low_be;
        tlp_func_q       <= stage2_q.func;
        tlp_vc_q         <= stage2_q.vc;
        tlp_ro_q         <= stage2_q.ro;
      end else if (tlp_ends) begin
        tlp_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_out_valid_q <= 1'b0;
      line_out_q       <= '0;
      hdr_out_valid_q  <= 1'b0;
      hdr_out_q        <= '0;
      b_out_valid_q    <= 1'b0;
      b_out_q          <= '0;
    end else if (advance) begin
      line_out_valid_q <= stage2_valid_q && !beat_dropped;
      if (stage2_valid_q && !beat_dropped) begin
        line_out_q <= stage2_q.data;
      end
      hdr_out_valid_q <= close_normal || close_broken;
      if (close_normal || close_broken) begin
        hdr_out_q <= '{
            xlat: marked_now ? stage2_q.xlat : '0,
            func: tlp_hdr.req_id[FUNC_W-1:0],
            hdr: tlp_hdr
        };
      end
      b_out_valid_q <= stage2_valid_q && stage2_q.last;
      if (stage2_valid_q && stage2_q.last) begin
        b_out_q <= '{
            id: stage2_q.id,
            resp: (beat_dropped || burst_failed_q) ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
            func: stage2_q.func,
            counted: stage2_q.counted
        };
      end
    end else begin
      if (dma_wr_line_ready_i) begin
        line_out_valid_q <= 1'b0;
      end
      if (dma_wr_hdr_ready_i) begin
        hdr_out_valid_q <= 1'b0;
      end
      if (b_push) begin
        b_out_valid_q <= 1'b0;
      end
    end
  end

  assign dma_wr_line_valid_o = line_out_valid_q;
  assign dma_wr_line_o = line_out_q;
  assign dma_wr_hdr_valid_o = hdr_out_valid_q;
  assign dma_wr_hdr_o = hdr_out_q;

  //--------------------------------------------------------------------------
  // B in AW order

  fdl_fifo #(
      .WIDTH($bits(b_t)),
      .DEPTH(BDepth)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_push),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_out_q),
      .out_valid_o(s_axi_bvalid_o),
      .out_ready_i(s_axi_bready_i),
      .out_data_o (b_head),
      .count_o    (b_count_unused)
  );

  assign s_axi_bid_o   = b_head.id;
  assign s_axi_bresp_o = b_head.resp;

  //--------------------------------------------------------------------------
  // Epoch given back, one held at a time

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q <= 1'b0;
      release_q         <= '0;
    end else begin
      if (release_pending_q && release_ready_i) begin
        release_pending_q <= 1'b0;
      end
      if (advance && release_event) begin
        release_pending_q <= 1'b1;
        release_q         <= '{valid: 1'b1, epoch: stage2_q.xlat.epoch};
      end
    end
  end

  assign release_valid_o = release_pending_q;
  assign release_o = release_q;

  //--------------------------------------------------------------------------
  // Errors, one held at a time

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
      err_q         <= '0;
    end else begin
      if (err_pending_q && err_ready_i) begin
        err_pending_q <= 1'b0;
      end
      if (advance && err_event) begin
        err_pending_q       <= 1'b1;
        err_q               <= '0;
        err_q.valid         <= 1'b1;
        err_q.func_known    <= int'(stage2_q.func) < NUM_FUNCTIONS;
        err_q.func          <= stage2_q.func;
        err_q.code          <= ERR_AXI_SUB_BURST;
        err_q.hdr.tlp_type  <= TLP_MWR;
        err_q.hdr.req_id    <= 16'(stage2_q.func);
        err_q.hdr.info      <= {stage2_q.line, {(64 - LineAddrW) {1'b0}}};
      end
    end
  end

  always_comb begin
    err_o = err_q;
    err_o.valid = err_pending_q;
  end

  //--------------------------------------------------------------------------
  // Writes held per function, from AW until B, except those that arrived during
  // the function's reset

  logic [FUNC_W-1:0] b_push_func;
  logic [0:0] busy_inc_valid, busy_dec_valid;
  logic [FuncIdxW-1:0] busy_inc_func[1], busy_dec_func[1];

  assign b_push_func = b_out_q.func;
  assign busy_inc_valid[0] = aw_accept && int'(aw_in_func) < NUM_FUNCTIONS &&
      !func_in_reset_i[aw_in_func];
  assign busy_inc_func[0] = aw_in_func[FuncIdxW-1:0];
  assign busy_dec_valid[0] = b_push && int'(b_push_func) < NUM_FUNCTIONS && b_out_q.counted;
  assign busy_dec_func[0] = b_push_func[FuncIdxW-1:0];

  fdl_busy_count #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .NUM_INC      (1),
      .NUM_DEC      (1),
      .COUNT_W      (BusyW)
  ) u_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(busy_inc_valid),
      .inc_func_i (busy_inc_func),
      .dec_valid_i(busy_dec_valid),
      .dec_func_i (busy_dec_func),
      .busy_o     (func_busy_o)
  );

  //--------------------------------------------------------------------------
  // Checks

`ifndef SYNTHESIS
  logic [SlotW-1:0] result_offset;
  assign result_offset = result_i.id[SlotW-1:0] - slot_head_q;

  // Some TLP of the burst in stage 2 is already queued
  logic burst_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_queued_q <= 1'b0;
    end else if (advance && stage2_valid_q) begin
      burst_queued_q <= !stage2_q.last && (burst_queued_q || close_normal || close_broken);
    end
  end
`endif

  `FDL_ASSERT(LineHeld,
              dma_wr_line_valid_o && !dma_wr_line_ready_i |=> dma_wr_line_valid_o && $stable
              (dma_wr_line_o))
  `FDL_ASSERT(HdrHeld, dma_wr_hdr_valid_o && !dma_wr_hdr_ready_i |=> dma_wr_hdr_valid_o && $stable
                       (dma_wr_hdr_o))
  `FDL_ASSERT(BHeld, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(b_head))
  // The queues take a header no earlier than its last line
  `FDL_ASSERT(
      HeaderAfterLines,
      dma_wr_hdr_valid_o && dma_wr_hdr_ready_i |-> !dma_wr_line_valid_o || dma_wr_line_ready_i)
  `FDL_ASSERT(TlpWithin512, dma_wr_hdr_valid_o |-> dma_wr_hdr_o.hdr.len_dw <= LEN_W'(128))
  `FDL_ASSERT(BNeverDropped, b_out_valid_q && !b_in_ready |-> !advance)
  `FDL_ASSERT(
      ResultForWaitingSlot,
      result_valid_i |-> int'(result_i.id) < Slots && slot_xlat_q[result_i.id[SlotW-1:0]].needed && !slot_xlat_q[result_i.id[SlotW-1:0]].done && slot_count_q > (SlotW + 1)'(result_offset))
  `FDL_ASSERT(
      MarkOnTranslated,
      dma_wr_hdr_valid_o && dma_wr_hdr_o.xlat.valid |-> dma_wr_hdr_o.hdr.info[1:0] == AT_TRANSLATED)
  // A translated burst that queued a TLP marks its last one and gives nothing back
  `FDL_ASSERT(
      QueuedBurstMarked,
      stage2_valid_q && stage2_q.last && stage2_q.xlat.valid && (burst_queued_q || close_normal || close_broken) |-> burst_marked_q || marked_now)
  `FDL_ASSERT_KNOWN(AwReadyKnown, s_axi_awready_o)
  `FDL_ASSERT_KNOWN(WReadyKnown, s_axi_wready_o)
  `FDL_ASSERT_KNOWN(BValidKnown, s_axi_bvalid_o)
  `FDL_COVER(StrobeBreak, err_event && strobe_break && tlp_open_q)
  `FDL_COVER(LineAndHeader, dma_wr_line_valid_o && dma_wr_hdr_valid_o)
  `FDL_COVER(WaitForTranslation, slot_count_q != '0 && !aw_head_valid)
  `FDL_COVER(ReleaseStall, release_event && release_pending_q)
  `FDL_COVER(MarkAtCut, close_at_cut && next_breaks && !cut_wait)
  `FDL_COVER(WaitAtCut, cut_wait)

endmodule
