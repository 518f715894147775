// Chunk streamer toward the packer
//
// Picked posted and completion TLPs are cut into a header chunk and one chunk per payload
// line and leave two chunks a cycle, so a pair may end one TLP and start the next. Both
// lines of a pair are read in one cycle, which works because consecutive lines of a TLP
// never share a bank. Purged TLPs, and every TLP that a link down finds here, are dropped
// with their lines freed, and a dropped non-posted TLP is reported by its tag. The translation
// tag of a TLP rides on its last chunk, and a dropped TLP gives its tag back here, at most
// two a cycle, so a drop that finds both release slots taken waits a cycle.

`include "fdl_assert.svh"

module fdl_tx_stream
  import fdl_pkg::*;
  import fdl_txq_pkg::*;
#(
    localparam int unsigned DescDepth = DESC_DEPTH,
    localparam int unsigned CountW = $clog2(DescDepth + 1),
    localparam int unsigned NumPDone = 3,
    localparam int unsigned NumFuncDone = 4,
    localparam int unsigned NumFrees = MAX_TLP_LINES
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       link_down_i,
    // Headers read from the stores
    input  logic                       pc_in_valid_i,
    input  pc_desc_t                   pc_in_i,
    input  logic                       pc_in_cut_i,
    output logic       [   CountW-1:0] pc_count_o,
    input  logic                       np_in_valid_i,
    input  np_desc_t                   np_in_i,
    output logic       [   CountW-1:0] np_count_o,
    // Payload reads and frees
    output logic       [PAY_BANKS-1:0] read_next_o,
    output logic                       rd_valid_o       [          2],
    output pay_ptr_t                   rd_ptr_o         [          2],
    input  logic       [   LINE_W-1:0] rd_data_i        [          2],
    output logic                       free_valid_o     [   NumFrees],
    output pay_ptr_t                   free_ptr_o       [   NumFrees],
    // Packer
    output logic       [          1:0] p_valid_o,
    output tx_chunk_t  [          1:0] p_chunk_o,
    input  logic                       p_ready_i,
    output logic                       np_valid_o,
    output tx_np_tlp_t                 np_tlp_o,
    input  logic                       np_ready_i,
    output logic                       np_purge_valid_o,
    output logic       [    TAG_W-1:0] np_purge_tag_o,
    output xlat_tag_t                  xlat_release_o   [          2],
    // Bookkeeping for the queues
    output logic                       p_done_valid_o   [   NumPDone],
    output logic       [     FV_W-1:0] p_done_fv_o      [   NumPDone],
    output logic                       func_done_valid_o[NumFuncDone],
    output logic       [   FUNC_W-1:0] func_done_o      [NumFuncDone],
    output logic                       drop_link_down_o
);

  localparam int unsigned PosW = 3;
  localparam int unsigned PayBankW = $clog2(PAY_BANKS);
  localparam int unsigned LineIdxW = $clog2(MAX_TLP_LINES);

  typedef struct packed {
    logic                valid;
    logic                is_hdr;
    logic [DW_IDX_W-1:0] start_dw;
    logic [DW_IDX_W:0]   dw_count;
    logic                sop;
    logic                eop;
    logic                posted;
    logic [FV_W-1:0]     fv;
  } chunk_meta_t;

  typedef struct packed {
    chunk_meta_t [1:0] meta;
    tlp_hdr_t    [1:0] hdr;
    xlat_tag_t   [1:0] xlat;
  } pend_t;

  // Descriptor queues. A TLP cut by the link down counts as dropped by it.
  logic pc_in_ready, pc_out_valid, pc_pop;
  pc_desc_t pc_head;
  logic pc_head_cut;
  logic np_in_ready, np_out_valid, np_pop;
  np_desc_t np_head;

  // Descriptors queued here when the link went down, still to be dropped
  logic [CountW-1:0] pc_stale_d, pc_stale_q, np_stale_d, np_stale_q;
  logic pc_head_stale, np_head_stale;

  // Current TLP, when part of it has gone out, and whether a link down met it
  logic cur_cut_d, cur_cut_q;
  logic cur_valid_d, cur_valid_q;
  pc_desc_t cur_d, cur_q;
  logic [PosW-1:0] pos_d, pos_q;

  // Read stage and output stage
  pend_t pend_d, pend_q;
  logic out_valid_d, out_valid_q;
  logic [1:0] out_chunk_valid_d, out_chunk_valid_q;
  tx_chunk_t [1:0] out_chunk_d, out_chunk_q;
  chunk_meta_t [1:0] out_meta_q;

  logic capture, accept, issue;
  // The first-line banks matter only while a TLP waits at the queue head
  /* verilator lint_off UNUSEDSIGNAL */
  pc_desc_t first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic first_valid, first_drop;
  logic [PosW-1:0] first_pos, first_total;

  // Chunk count and the payload reads of the next pair, worked out as the TLP is loaded
  logic [PosW-1:0] total_d, total_q, head_total;
  logic cur_from_head;
  logic [1:0] read_en_d, read_en_q;
  pay_ptr_t [1:0] read_ptr_d, read_ptr_q;
  logic second_ok;

  // Translation tags given back by drops
  logic out_drop, first_release_ok, np_release_ok;
  xlat_tag_t [1:0] out_release;
  xlat_tag_t first_release, np_release;
  logic [1:0] out_release_count;

  // The head of the posted and completion queue is registered, because its fields start the
  // bank choice for the next cycle's reads, which runs on through the payload allocator.
  fdl_fifo #(
      .WIDTH          ($bits(pc_desc_t) + 1),
      .DEPTH          (DescDepth),
      .REGISTERED_HEAD(1'b1)
  ) u_pc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pc_in_valid_i),
      .in_ready_o (pc_in_ready),
      .in_data_i  ({pc_in_cut_i, pc_in_i}),
      .out_valid_o(pc_out_valid),
      .out_ready_i(pc_pop),
      .out_data_o ({pc_head_cut, pc_head}),
      .count_o    (pc_count_o)
  );

  fdl_fifo #(
      .WIDTH($bits(np_desc_t)),
      .DEPTH(DescDepth)
  ) u_np_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (np_in_valid_i),
      .in_ready_o (np_in_ready),
      .in_data_i  (np_in_i),
      .out_valid_o(np_out_valid),
      .out_ready_i(np_pop),
      .out_data_o (np_head),
      .count_o    (np_count_o)
  );

  // Stale descriptors. In a link down every queued descriptor becomes stale, and afterwards
  // the pops take them off first.
  always_comb begin
    if (link_down_i) begin
      pc_stale_d = pc_count_o + CountW'(pc_in_valid_i) - CountW'(pc_pop);
      np_stale_d = np_count_o + CountW'(np_in_valid_i) - CountW'(np_pop);
    end else begin
      pc_stale_d = pc_stale_q - CountW'(pc_pop && pc_stale_q != '0);
      np_stale_d = np_stale_q - CountW'(np_pop && np_stale_q != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_stale_q <= '0;
      np_stale_q <= '0;
    end else begin
      pc_stale_q <= pc_stale_d;
      np_stale_q <= np_stale_d;
    end
  end

  assign pc_head_stale = pc_stale_q != '0;
  assign np_head_stale = np_stale_q != '0;

  // Chunk k of a TLP: the header, then payload line k-1
  function automatic chunk_meta_t chunk_of(tlp_hdr_t hdr, logic [FV_W-1:0] fv,
                                           logic [PosW-1:0] pos);
    chunk_meta_t meta;
    logic [2:0] lines;
    logic [DW_IDX_W-1:0] start;
    logic [DW_IDX_W-1:0] last_dw;
    lines = tlp_num_lines(hdr);
    start = tlp_start_dw(hdr);
    last_dw = start + hdr.len_dw[DW_IDX_W-1:0] - 1'b1;
    meta = '0;
    meta.valid = 1'b1;
    meta.posted = tlp_class(hdr.tlp_type) == CLASS_P;
    meta.fv = fv;
    if (pos == '0) begin
      meta.is_hdr = 1'b1;
      meta.dw_count = (DW_IDX_W + 1)'(TLP_HDR_DW);
      meta.sop = 1'b1;
      meta.eop = (lines == '0);
    end else begin
      meta.start_dw = (pos == 3'd1) ? start : '0;
      meta.eop = (pos == lines);
      if (pos == 3'd1 && lines == 3'd1) begin
        meta.dw_count = (DW_IDX_W + 1)'(hdr.len_dw);
      end else if (pos == 3'd1) begin
        meta.dw_count = (DW_IDX_W + 1)'(LINE_DW) - (DW_IDX_W + 1)'(start);
      end else if (pos == lines) begin
        meta.dw_count = (DW_IDX_W + 1)'(last_dw) + 1'b1;
      end else begin
        meta.dw_count = (DW_IDX_W + 1)'(LINE_DW);
      end
    end
    return meta;
  endfunction

  // The link down is taken from a register, which keeps the port off the line frees, and
  // the drain lasts a cycle longer than the link down. The packer takes nothing while the
  // link is down, so the late start loses nothing. The extra cycle drains the pair that the
  // read stage moved into the output stage meanwhile, which after a one-cycle link down
  // could be the middle of a TLP and would otherwise reach the packer in the next session.
  logic link_down_q, link_down_late_q, drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_down_q      <= 1'b0;
      link_down_late_q <= 1'b0;
    end else begin
      link_down_q      <= link_down_i;
      link_down_late_q <= link_down_q;
    end
  end

  assign drain = link_down_q || link_down_late_q;

  // Output stage: taken by the packer, or drained unseen during link down
  assign accept = out_valid_q && (p_ready_i || drain);
  assign capture = !out_valid_q || accept;
  assign issue = !pend_q.meta[0].valid || capture;

  // The TLP being cut comes from a register, so the banks it reads are known a cycle early.
  // The next TLP may only add its header to a pair.
  assign first = cur_q;
  assign first_valid = cur_valid_q;
  assign first_pos = pos_q;
  assign first_total = total_q;
  assign first_drop = first.purge || drain || cur_cut_q;
  assign second_ok = pc_out_valid && !pc_head.purge && !pc_head_cut && !pc_head_stale && !drain;

  // Banks that the reads of the next cycle may use, so that the store sets no write aside in
  // them. A pair that may still wait keeps its own banks, and otherwise the next pair comes
  // from the rest of this TLP or from the first lines of the TLP at the queue head, whose
  // banks were noted as it entered the queue. The banks of this TLP are worked out with its
  // reads a cycle ahead. A drop that waits for a release slot counts as waiting, because the
  // link may come back up before it goes and the pair is then read.
  logic [PAY_BANKS-1:0] pair_banks_d, pair_banks_q, after_banks_d, after_banks_q;
  logic more_pairs_d, more_pairs_q, pair_may_wait, continuing;

  assign pair_may_wait = (pend_q.meta[0].valid && out_valid_q) || first_drop;
  assign continuing = more_pairs_q && !first_drop;

  always_comb begin
    read_next_o = pair_may_wait ? pair_banks_q : '0;
    if (continuing) begin
      read_next_o |= after_banks_q;
    end else if (pc_out_valid) begin
      read_next_o |= pc_head.first_banks;
    end
  end

  assign head_total = tlp_num_lines(pc_head.entry.hdr) + 1'b1;

  always_comb begin
    logic [PosW-1:0] pos;
    total_d = cur_from_head ? head_total : total_q;
    pair_banks_d = '0;
    after_banks_d = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      pos = pos_d + PosW'(slot);
      read_en_d[slot] = cur_valid_d && !cur_d.purge && !cur_cut_d && pos != '0 && pos < total_d;
      read_ptr_d[slot] = cur_d.entry.line[LineIdxW'(pos-1'b1)];
      if (read_en_d[slot]) begin
        pair_banks_d[read_ptr_d[slot][PAY_PTR_W-1-:PayBankW]] = 1'b1;
      end
      pos = pos_d + PosW'(slot + 2);
      if (cur_valid_d && pos < total_d) begin
        after_banks_d[cur_d.entry.line[LineIdxW'(pos-1'b1)][PAY_PTR_W-1-:PayBankW]] = 1'b1;
      end
    end
    more_pairs_d = cur_valid_d && (total_d - pos_d > 3'd2);
  end

  // Chunk engine
  always_comb begin
    logic [PosW-1:0] pos;
    logic load_next;
    pos = '0;
    load_next = 1'b0;
    cur_valid_d = cur_valid_q;
    cur_d = cur_q;
    cur_cut_d = cur_cut_q || link_down_i;
    cur_from_head = 1'b0;
    pos_d = pos_q;
    pend_d = pend_q;
    pc_pop = 1'b0;
    rd_valid_o = '{default: 1'b0};
    rd_ptr_o = '{default: '0};
    free_valid_o = '{default: 1'b0};
    free_ptr_o = '{default: '0};
    p_done_valid_o[2] = 1'b0;
    p_done_fv_o[2] = first.fv;
    func_done_valid_o[2] = 1'b0;
    func_done_o[2] = first.fv[FV_W-1:1];
    drop_link_down_o = 1'b0;

    if (capture) begin
      pend_d = '0;
    end

    if (!first_valid) begin
      load_next = 1'b1;
    end else if (first_drop) begin
      // Drop the rest of the TLP at once, once its tag has a release slot
      if (first_release_ok) begin
        for (int unsigned line = 0; line < MAX_TLP_LINES; line++) begin
          if (PosW'(line + 1) >= first_pos && PosW'(line + 1) < first_total) begin
            free_valid_o[line] = 1'b1;
            free_ptr_o[line]   = first.entry.line[line];
          end
        end
        p_done_valid_o[2] = (first_pos == '0) && tlp_class(first.entry.hdr.tlp_type) == CLASS_P;
        func_done_valid_o[2] = 1'b1;
        drop_link_down_o = drain || cur_cut_q;
        load_next = 1'b1;
      end
    end else if (issue) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        pos = first_pos + PosW'(slot);
        if (pos < first_total) begin
          pend_d.meta[slot] = chunk_of(first.entry.hdr, first.fv, pos);
          pend_d.hdr[slot]  = first.entry.hdr;
          pend_d.xlat[slot] = (pos == first_total - 1'b1) ? first.entry.xlat : '0;
          if (read_en_q[slot]) begin
            rd_valid_o[slot] = 1'b1;
            rd_ptr_o[slot] = read_ptr_q[slot];
            free_valid_o[slot] = 1'b1;
            free_ptr_o[slot] = read_ptr_q[slot];
          end
        end
      end
      if (first_total - first_pos > 3'd2) begin
        pos_d = first_pos + 3'd2;
      end else if (first_total - first_pos == 3'd1 && second_ok) begin
        pend_d.meta[1] = chunk_of(pc_head.entry.hdr, pc_head.fv, '0);
        pend_d.hdr[1] = pc_head.entry.hdr;
        pend_d.xlat[1] = (tlp_num_lines(pc_head.entry.hdr) == '0) ? pc_head.entry.xlat : '0;
        cur_valid_d = (head_total != 3'd1);
        cur_d = pc_head;
        cur_cut_d = link_down_i;
        cur_from_head = 1'b1;
        pos_d = 3'd1;
        pc_pop = 1'b1;
      end else begin
        load_next = 1'b1;
      end
    end

    if (load_next) begin
      cur_valid_d = pc_out_valid;
      cur_d = pc_head;
      cur_cut_d = pc_head_cut || pc_head_stale || link_down_i;
      cur_from_head = 1'b1;
      pos_d = '0;
      pc_pop = pc_out_valid;
    end
  end

  // Output stage fill
  always_comb begin
    out_valid_d = out_valid_q;
    out_chunk_valid_d = out_chunk_valid_q;
    out_chunk_d = out_chunk_q;
    if (capture) begin
      out_valid_d = pend_q.meta[0].valid;
      for (int unsigned slot = 0; slot < 2; slot++) begin
        out_chunk_valid_d[slot] = pend_q.meta[slot].valid;
        out_chunk_d[slot].data = pend_q.meta[slot].is_hdr ? LINE_W'(pend_q.hdr[slot]) :
            rd_data_i[slot];
        out_chunk_d[slot].start_dw = pend_q.meta[slot].start_dw;
        out_chunk_d[slot].dw_count = pend_q.meta[slot].dw_count;
        out_chunk_d[slot].sop = pend_q.meta[slot].sop;
        out_chunk_d[slot].eop = pend_q.meta[slot].eop;
        out_chunk_d[slot].xlat = pend_q.xlat[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_cut_q <= 1'b0;
      pos_q <= '0;
      total_q <= '0;
      read_en_q <= '0;
      pair_banks_q <= '0;
      after_banks_q <= '0;
      more_pairs_q <= 1'b0;
      pend_q <= '0;
      out_valid_q <= 1'b0;
      out_chunk_valid_q <= '0;
      out_meta_q <= '0;
    end else begin
      cur_valid_q <= cur_valid_d;
      cur_cut_q <= cur_valid_d && cur_cut_d;
      pos_q <= pos_d;
      total_q <= total_d;
      read_en_q <= read_en_d;
      pair_banks_q <= pair_banks_d;
      after_banks_q <= after_banks_d;
      more_pairs_q <= more_pairs_d;
      pend_q <= pend_d;
      out_valid_q <= out_valid_d;
      out_chunk_valid_q <= out_chunk_valid_d;
      if (capture) begin
        out_meta_q <= pend_q.meta;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q <= cur_d;
    read_ptr_q <= read_ptr_d;
    out_chunk_q <= out_chunk_d;
  end

  assign p_valid_o = out_chunk_valid_q & {2{!drain}};
  assign p_chunk_o = out_chunk_q;

  // Starts and ends leaving the output stage
  for (genvar slot = 0; slot < 2; slot++) begin : gen_done
    assign p_done_valid_o[slot] = accept && out_meta_q[slot].valid && out_meta_q[slot].sop &&
        out_meta_q[slot].posted;
    assign p_done_fv_o[slot] = out_meta_q[slot].fv;
    assign func_done_valid_o[slot] = accept && out_meta_q[slot].valid && out_meta_q[slot].eop;
    assign func_done_o[slot] = out_meta_q[slot].fv[FV_W-1:1];
  end

  // Tag releases. Chunks drained at link down go first, since the output stage never
  // waits, then the TLP dropped by the chunk engine, then the non-posted lane.
  assign out_drop = accept && drain;

  always_comb begin
    out_release = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (out_drop && out_chunk_valid_q[slot]) begin
        out_release[slot] = out_chunk_q[slot].xlat;
      end
    end
  end

  assign out_release_count = 2'(out_release[0].valid) + 2'(out_release[1].valid);
  assign first_release_ok = !first.entry.xlat.valid || out_release_count < 2'd2;
  assign first_release = (first_valid && first_drop && first_release_ok) ? first.entry.xlat : '0;
  assign np_release_ok = !np_head.tlp.xlat.valid ||
      (out_release_count + 2'(first_release.valid)) < 2'd2;
  assign np_release = np_purge_valid_o ? np_head.tlp.xlat : '0;

  always_comb begin
    xlat_tag_t [3:0] candidates;
    int unsigned filled;
    candidates = {np_release, first_release, out_release[1], out_release[0]};
    xlat_release_o = '{default: '0};
    filled = 0;
    for (int unsigned source = 0; source < 4; source++) begin
      if (candidates[source].valid && filled < 2) begin
        xlat_release_o[filled] = candidates[source];
        filled++;
      end
    end
  end

  // Non-posted lane
  assign np_valid_o = np_out_valid && !np_head.purge && !np_head_stale && !drain;
  assign np_tlp_o = np_head.tlp;
  assign np_purge_valid_o = np_out_valid && (np_head.purge || np_head_stale || drain) &&
      np_release_ok;
  assign np_purge_tag_o = np_head.tlp.hdr.tag;
  assign np_pop = np_purge_valid_o || (np_valid_o && np_ready_i);
  assign func_done_valid_o[3] = np_pop;
  assign func_done_o[3] = np_head.fv[FV_W-1:1];

  // Handshakes and stream shape
  `FDL_ASSERT(ChunksInOrder, p_valid_o[1] |-> p_valid_o[0])
  `FDL_ASSERT(ChunksHeld,
              p_valid_o[0] && !p_ready_i && !link_down_i |=> link_down_i || (p_valid_o == $past
              (p_valid_o) && p_chunk_o == $past(p_chunk_o)))
  `FDL_ASSERT(
      NpHeld,
      np_valid_o && !np_ready_i && !link_down_i |=> link_down_i || (np_valid_o && np_tlp_o == $past
      (np_tlp_o)))
  `FDL_ASSERT(DescNoOverflow, pc_in_valid_i |-> pc_in_ready)
  `FDL_ASSERT(NpDescNoOverflow, np_in_valid_i |-> np_in_ready)
  `FDL_ASSERT(NpLaneIsNp, np_valid_o |-> tlp_class(np_tlp_o.hdr.tlp_type) == CLASS_NP)
  `FDL_ASSERT_KNOWN(ValidKnown, {p_valid_o, np_valid_o, np_purge_valid_o})
  `FDL_ASSERT(FirstRead, first_valid && !first_drop |-> read_en_q[0] == (first_pos != '0))
  `FDL_ASSERT(SecondRead,
              first_valid && !first_drop |-> read_en_q[1] == (first_pos + 1'b1 < first_total))
  `FDL_ASSERT(TagOnLastChunk, p_valid_o[0] && p_chunk_o[0].xlat.valid |-> p_chunk_o[0].eop)
  `FDL_ASSERT(TagOnLastChunk1, p_valid_o[1] && p_chunk_o[1].xlat.valid |-> p_chunk_o[1].eop)
  `FDL_ASSERT(ReleasesFit,
              int'(out_release_count) + int'(first_release.valid) + int'(np_release.valid) <= 2)
  `FDL_COVER(TwoReleases, xlat_release_o[0].valid && xlat_release_o[1].valid)
  `FDL_COVER(TwoStarts, p_valid_o == 2'b11 && p_chunk_o[0].sop && p_chunk_o[1].sop)
  `FDL_COVER(Straddle, p_valid_o == 2'b11 && p_chunk_o[0].eop && p_chunk_o[1].sop)
  `FDL_COVER(CutPairDrained, link_down_late_q && !link_down_q && out_valid_q && !out_meta_q[0].sop)
  `FDL_ASSERT(NothingTakenWhileDown,
              link_down_i |-> !(p_valid_o[0] && p_ready_i) && !(np_valid_o && np_ready_i))

  // A function reset purge drops only TLPs that have not started. Once the header of a
  // TLP has gone, only a link down may cut it off.
  `FDL_ASSERT(PurgeOnlyUnstarted, first_valid && first.purge |-> first_pos == '0)
  `FDL_ASSERT(StartedNeedsLinkDown,
              first_valid && first_drop && first_pos != '0 |-> drain || cur_cut_q)
  `FDL_ASSERT(StaleQueued, pc_stale_q <= pc_count_o && np_stale_q <= np_count_o)
  `FDL_COVER(StaleDescDropped, pc_pop && pc_head_stale && !drain)

endmodule
