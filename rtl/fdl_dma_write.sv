// DMA write path: AXI AW and W into posted TLPs, B in AW order per ID
//
// AWs enter the write table and are looked up there, and every W beat is parked
// at once, so a write waiting for its translation never holds W. A
// write that may leave is read out of the parking RAM through three stages:
// line address and burst, strobe run, and the TLP cut that loads the line and,
// with a TLP's last line, its header. Failing writes send one empty beat.
// The last TLP that a translated burst queues carries its epoch, so a TLP that
// ends at a 512-byte cut waits until the strobes of the next beat are known.

`include "fdl_assert.svh"

module fdl_dma_write #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned QueuedW = fdl_dma_pkg::DMA_QUEUED_W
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
    input  logic               [        QueuedW-1:0] dma_wr_queued_i[2],

    output fdl_pkg::err_event_t err_o,
    input  logic                err_ready_i,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned LineAddrW = AXI_ADDR_W - $clog2(LINE_BYTES);
  localparam int unsigned DwIdxW = DW_IDX_W;
  // Three beats let W run a beat a cycle while its AW waits in the table's
  // input register
  localparam int unsigned InDepth = 3;
  localparam int unsigned EntryW = $clog2(DMA_WRITE_ENTRIES);
  localparam int unsigned ParkW = $clog2(DMA_PARK_LINES);

  typedef dma_beat_t beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } w_t;

  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic [1:0]        resp;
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
  // Write table and parking

  dma_axi_req_t aw_in;
  w_t w_in, w_head;
  logic w_head_valid, w_head_ready;
  logic [$clog2(InDepth+1)-1:0] w_count_unused;
  logic w_accept;
  logic park_we;
  logic [ParkW-1:0] park_waddr;
  logic reserve;
  logic [FUNC_W-1:0] reserve_func;
  logic [$clog2(DMA_PARK_BURST_BLOCKS+1)-1:0] reserve_blocks;
  logic park_room;
  logic [2**FUNC_W-1:0] park_func_room;
  logic fill;
  logic [EntryW-1:0] fill_entry;
  logic [4:0] fill_beat;
  logic [EntryW-1:0] first_entry;
  logic [DMA_BLOCK_W-1:0] first_block;
  logic [DMA_BLOCK_W-1:0] link_block;
  logic [DMA_BLOCK_W-1:0] link_next;
  logic release_block_valid;
  logic [DMA_BLOCK_W-1:0] release_block;
  logic [FUNC_W-1:0] release_func;
  logic pick_valid, pick_ready;
  dma_write_pick_t pick;
  logic beat_valid;
  logic beat_lost;
  dma_beat_t beat;
  logic stage1_load;
  logic done_valid;
  logic [EntryW-1:0] done_entry;
  logic [1:0] done_resp;

  assign aw_in = '{
          id: s_axi_awid_i,
          addr: s_axi_awaddr_i,
          len: s_axi_awlen_i,
          size: s_axi_awsize_i,
          burst: s_axi_awburst_i,
          user: s_axi_awuser_i
      };
  assign w_in = '{data: s_axi_wdata_i, strb: s_axi_wstrb_i};
  assign w_accept = w_head_valid && w_head_ready;

  // A beat may come with its AW or before it, so W has a short FIFO of its own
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
      .out_ready_i(w_head_ready),
      .out_data_o (w_head),
      .count_o    (w_count_unused)
  );

  fdl_dma_write_table #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queued_lines_i (dma_wr_queued_i),
      .aw_valid_i     (s_axi_awvalid_i),
      .aw_ready_o     (s_axi_awready_o),
      .aw_i           (aw_in),
      .w_valid_i      (w_head_valid),
      .w_ready_o      (w_head_ready),
      .tc_vc_map_i    (tc_vc_map_i),
      .link_up_i      (link_up_i),
      .func_in_reset_i(func_in_reset_i),
      .ats_enable_i   (ats_enable_i),
      .reserve_o       (reserve),
      .reserve_func_o  (reserve_func),
      .reserve_blocks_o(reserve_blocks),
      .park_room_i     (park_room),
      .park_func_room_i(park_func_room),
      .fill_o          (fill),
      .fill_entry_o    (fill_entry),
      .fill_beat_o     (fill_beat),
      .first_entry_o   (first_entry),
      .first_block_i   (first_block),
      .lookup_valid_o (lookup_valid_o),
      .lookup_o       (lookup_o),
      .lookup_ready_i (lookup_ready_i),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .pick_valid_o   (pick_valid),
      .pick_o         (pick),
      .pick_ready_i   (pick_ready),
      .done_valid_i   (done_valid),
      .done_entry_i   (done_entry),
      .done_resp_i    (done_resp),
      .b_id_o         (s_axi_bid_o),
      .b_resp_o       (s_axi_bresp_o),
      .b_valid_o      (s_axi_bvalid_o),
      .b_ready_i      (s_axi_bready_i),
      .func_busy_o    (func_busy_o)
  );

  fdl_dma_park_lines u_park_lines (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reserve_i       (reserve),
      .reserve_func_i  (reserve_func),
      .reserve_blocks_i(reserve_blocks),
      .room_o          (park_room),
      .func_room_o     (park_func_room),
      .fill_i          (fill),
      .fill_entry_i    (fill_entry),
      .fill_beat_i     (fill_beat),
      .park_we_o       (park_we),
      .park_waddr_o    (park_waddr),
      .first_entry_i   (first_entry),
      .first_block_o   (first_block),
      .link_block_i    (link_block),
      .link_next_o     (link_next),
      .release_i       (release_block_valid),
      .release_block_i (release_block),
      .release_func_i  (release_func)
  );

  fdl_dma_park #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_park (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .w_accept_i      (w_accept),
      .w_data_i        (w_head.data),
      .w_strb_i        (w_head.strb),
      .park_we_i       (park_we),
      .park_waddr_i    (park_waddr),
      .pick_valid_i    (pick_valid),
      .pick_i          (pick),
      .pick_ready_o    (pick_ready),
      .link_block_o    (link_block),
      .link_next_i     (link_next),
      .release_o       (release_block_valid),
      .release_block_o (release_block),
      .release_func_o  (release_func),
      .link_up_i       (link_up_i),
      .func_in_reset_i (func_in_reset_i),
      .func_contained_i(func_contained_i),
      .bus_master_i    (bus_master_i),
      .beat_valid_o    (beat_valid),
      .beat_o          (beat),
      .beat_lost_o     (beat_lost),
      .beat_ready_i    (stage1_load)
  );

  //--------------------------------------------------------------------------
  // Stage 1: beat with its burst context

  logic advance;
  logic stage1_valid_q;
  beat_t stage1_q;

  // Stage 1 also fills while the stages behind it wait, so a TLP held at a cut
  // gets to see its next beat
  assign stage1_load = advance || !stage1_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_q       <= '0;
    end else if (stage1_load) begin
      stage1_valid_q <= beat_valid;
      if (beat_valid) begin
        stage1_q <= beat;
        stage1_q.blocked <= beat.blocked || beat_lost;
      end
    end else if (!link_up_i && stage1_q.first) begin
      stage1_q.blocked <= 1'b1;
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
        stage2_q.blocked <= stage1_q.blocked || (!link_up_i && stage1_q.first);
        low_q    <= lowest_dw(stage1_q.strb);
        high_q   <= highest_dw(stage1_q.strb);
        run_ok_q <= run_ok;
      end
    end else if (!link_up_i && stage2_q.first) begin
      stage2_q.blocked <= 1'b1;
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
  // A write whose first beat reaches the cut while the link is down fails whole
  assign beat_dropped = stage2_q.blocked || stage2_q.bad_shape || burst_failed_q || !run_ok_q ||
      (stage2_q.first && !link_up_i);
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
  assign b_push = b_out_valid_q && (!hdr_out_valid_q || dma_wr_hdr_ready_i);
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
            entry: stage2_q.entry,
            resp: (beat_dropped || burst_failed_q) ? AXI_RESP_SLVERR : AXI_RESP_OKAY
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
  // Write done, B from the table

  assign done_valid = b_push;
  assign done_entry = b_out_q.entry;
  assign done_resp  = b_out_q.resp;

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
  // Checks

`ifndef SYNTHESIS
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
  // The queues take a header no earlier than its last line
  `FDL_ASSERT(
      HeaderAfterLines,
      dma_wr_hdr_valid_o && dma_wr_hdr_ready_i |-> !dma_wr_line_valid_o || dma_wr_line_ready_i)
  `FDL_ASSERT(TlpWithin512, dma_wr_hdr_valid_o |-> dma_wr_hdr_o.hdr.len_dw <= LEN_W'(128))
  // The reader never interleaves two bursts
  `FDL_ASSERT(BurstInOneRun,
              stage2_valid_q && !stage2_q.last && stage1_valid_q |-> !stage1_q.first && stage1_q.entry == stage2_q.entry)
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
  `FDL_COVER(ReleaseStall, release_event && release_pending_q)
  `FDL_COVER(MarkAtCut, close_at_cut && next_breaks && !cut_wait)
  `FDL_COVER(WaitAtCut, cut_wait)

endmodule
