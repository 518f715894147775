  //--------------------------------------------------------------------------
  // Tag source and read pieces
  //
  // Reads are cut into pieces when they are accepted, and every piece takes a
  // tag then, in acceptance order over all ARIDs. A tag stays with its piece
  // until the piece is cancelled, or sent and its request seen.

  dma_req tag_read[int unsigned];
  int unsigned reset_start_cycle[int unsigned];
  int unsigned tag_piece[int unsigned];
  logic link_seen_up = 1'b0;
  int unsigned link_down_cycle = 0;

  // A read accepted before the last link down sends nothing after it
  always @(posedge clk) begin
    if (link_seen_up && !link_up) link_down_cycle <= cycle;
    link_seen_up <= link_up;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
    end else begin
      if (tag_alloc) begin
        check(tag_valid, "tag taken while none offered");
        on_tag(tag_req, tag, tag_gen);
      end
      if (tag_sent_valid) on_sent(int'(tag_sent), int'(tag_sent_func));
      if (tag_cancel_valid) on_cancel(int'(tag_cancel));
      if (tag_alloc || !tag_valid) begin
        automatic int unsigned candidate = next_tag % NUM_TAGS;
        for (int n = 0; n < NUM_TAGS && tag_read.exists(candidate); n++) begin
          next_tag++;
          candidate = next_tag % NUM_TAGS;
        end
        tag_valid <= chance(tag_percent) && !tag_read.exists(candidate);
        tag <= TAG_W'(candidate);
        tag_gen <= GEN_W'($urandom);
        next_tag++;
      end
    end
  end

  function automatic bit read_may_fail(dma_req r);
    return r.bad_shape || r.blocked_at_accept || r.may_fail || func_blocked(r.func) ||
        (r.ats && r.result_done && !r.ok);
  endfunction

  function automatic void on_tag(dma_tag_req_t request, logic [TAG_W-1:0] tag_value,
                                 logic [GEN_W-1:0] gen_value);
    dma_req r;
    int unsigned chunk_end, len_dw, lines;
    bit last;
    if (split_order.size() == 0) begin
      check(0, $sformatf("tag request %p with no accepted read waiting", request));
      return;
    end
    r = split_order[0];
    check(request.arid == r.id && request.func == FUNC_W'(r.func), $sformatf(
          "tag for ID %0d function %0d, but read %0d (ID %0d function %0d) is the oldest unsplit",
          request.arid, request.func, r.seq, r.id, r.func));
    if (request.failed) begin
      check(!r.started, $sformatf("read %0d failed after its first piece", r.seq));
      check(r.bad_shape || r.blocked_at_accept || r.may_fail || func_blocked(r.func), $sformatf(
            "read %0d failed at acceptance without cause", r.seq));
      check(request.last && int'(request.beats_m1) == r.beats - 1, $sformatf(
            "read %0d: failed tag covers %0d beats of %0d", r.seq, request.beats_m1 + 1, r.beats));
      r.failed = 1'b1;
      r.split_done = 1'b1;
      r.ended = 1'b1;
      r.end_cycle = cycle;
      void'(split_order.pop_front());
      return;
    end
    check(!r.bad_shape && !r.blocked_at_accept, $sformatf(
          "read %0d took a piece although it must fail at acceptance", r.seq));
    chunk_end = ((r.cur | 'hFF) < r.burst_end) ? (r.cur | 'hFF) : r.burst_end;
    last = chunk_end == r.burst_end;
    len_dw = chunk_end / 4 - r.cur / 4 + 1;
    lines = (r.size == AXI_SIZE_FULL) ? chunk_end / LINE_BYTES - r.cur / LINE_BYTES + 1 : 1;
    check(int'(request.len_dw) == len_dw && int'(request.beats_m1) == lines - 1 &&
              request.last == last, $sformatf(
          "read %0d: tag request %p, expected %0d DWs, %0d lines, last %0d", r.seq, request,
          len_dw, lines, last));
    check(!tag_read.exists(int'(tag_value)), $sformatf("tag %0d taken twice", tag_value));
    tag_read[int'(tag_value)] = r;
    tag_piece[int'(tag_value)] = r.piece_tag.size();
    r.piece_first.push_back(r.cur);
    r.piece_last.push_back(chunk_end);
    r.piece_tag.push_back(int'(tag_value));
    r.piece_gen.push_back(int'(gen_value));
    r.piece_sent.push_back(1'b0);
    r.piece_mrd.push_back(1'b0);
    r.piece_cancelled.push_back(1'b0);
    r.started = 1'b1;
    r.cur = chunk_end + 1;
    r.beats_left -= lines;
    if (last) begin
      r.split_done = 1'b1;
      void'(split_order.pop_front());
    end
  endfunction

  // A piece is over once it is cancelled, or sent with its request seen
  function automatic void piece_over(dma_req r, int unsigned k);
    bit all_over;
    if (!(r.piece_cancelled[k] || (r.piece_sent[k] && r.piece_mrd[k]))) return;
    tag_read.delete(r.piece_tag[k]);
    tag_piece.delete(r.piece_tag[k]);
    all_over = r.split_done;
    foreach (r.piece_tag[j]) begin
      if (!(r.piece_cancelled[j] || (r.piece_sent[j] && r.piece_mrd[j]))) all_over = 1'b0;
    end
    if (all_over) begin
      r.ended = 1'b1;
      r.end_cycle = cycle;
    end
  endfunction

  function automatic void on_sent(int unsigned tag_value, int unsigned func);
    dma_req r;
    int unsigned k;
    bit translated;
    if (!tag_read.exists(tag_value)) begin
      check(0, $sformatf("sent strobe for tag %0d that no piece holds", tag_value));
      return;
    end
    r = tag_read[tag_value];
    k = tag_piece[tag_value];
    check(!r.piece_sent[k] && !r.piece_cancelled[k], $sformatf(
          "read %0d piece %0d sent twice or after its cancel", r.seq, k));
    check(func == r.func, $sformatf("read %0d: sent strobe names function %0d", r.seq, func));
    for (int j = 0; j < k; j++) begin
      check(r.piece_sent[j], $sformatf("read %0d: piece %0d sent before piece %0d", r.seq, k, j));
    end
    translated = r.ats && r.result_done && r.ok;
    check(!r.ats || translated, $sformatf("read %0d sent a piece without its translation", r.seq));
    check(link_down_cycle == 0 || r.accept_cycle > link_down_cycle ||
              cycle <= link_down_cycle + 2, $sformatf(
          "read %0d, accepted before the link down at cycle %0d, sent a piece after it", r.seq,
          link_down_cycle));
    check(!reset_start_cycle.exists(r.func) || r.accept_cycle >= reset_start_cycle[r.func] ||
              cycle <= reset_start_cycle[r.func] + 2, $sformatf(
          "read %0d, accepted before the reset of function %0d at cycle %0d, sent a piece after it",
          r.seq, r.func, reset_start_cycle[r.func]));
    if (r.pieces_sent == 0) r.first_sent_cycle = cycle;
    r.pieces_sent++;
    r.piece_sent[k] = 1'b1;
    if (translated && r.piece_last[k] == r.burst_end) r.marked = 1'b1;
    piece_over(r, k);
  endfunction

  function automatic void on_cancel(int unsigned tag_value);
    dma_req r;
    int unsigned k;
    if (!tag_read.exists(tag_value)) begin
      check(0, $sformatf("cancel for tag %0d that no piece holds", tag_value));
      return;
    end
    r = tag_read[tag_value];
    k = tag_piece[tag_value];
    check(!r.piece_sent[k] && !r.piece_cancelled[k], $sformatf(
          "read %0d piece %0d cancelled after it was sent or cancelled", r.seq, k));
    check(read_may_fail(r), $sformatf("read %0d piece %0d cancelled without cause", r.seq, k));
    r.piece_cancelled[k] = 1'b1;
    r.failed = 1'b1;
    piece_over(r, k);
  endfunction

  function automatic void on_read_request(txq_desc_t desc);
    dma_req r;
    int unsigned k;
    bit translated;
    tlp_exp_t t;
    info_mem_t info = info_mem_t'(desc.hdr.info);
    if (!tag_read.exists(int'(desc.hdr.tag))) begin
      check(0, $sformatf("read request %p with a tag that no piece holds", desc));
      return;
    end
    r = tag_read[int'(desc.hdr.tag)];
    k = tag_piece[int'(desc.hdr.tag)];
    check(!r.piece_mrd[k] && !r.piece_cancelled[k], $sformatf(
          "read %0d piece %0d: a second request, or one after its cancel", r.seq, k));
    translated = r.ats && r.result_done && r.ok;
    t = make_tlp(translated ? r.xl_page : r.page, r.piece_first[k], r.piece_last[k], translated,
                 r.epoch, translated && r.piece_last[k] == r.burst_end);
    check(desc.hdr.tlp_type == TLP_MRD && info.addr_dw == t.addr_dw && info.at == t.at &&
              desc.hdr.len_dw == LEN_W'(t.len_dw) && desc.hdr.first_be == t.first_be &&
              desc.hdr.last_be == t.last_be && desc.xlat == t.xlat &&
              desc.hdr.gen == GEN_W'(r.piece_gen[k]) && desc.func == FUNC_W'(r.func) &&
              desc.hdr.req_id == 16'(r.func) && desc.hdr.vc == TcVcMap[r.tc],
          $sformatf("read %0d piece %0d: request %p, expected %p", r.seq, k, desc, t));
    r.piece_mrd[k] = 1'b1;
    piece_over(r, k);
  endfunction

  // The lookup of a read: the oldest split read of that function and page
  // that has not looked up yet
  function automatic dma_req read_for_lookup(atc_req_t request);
    foreach (reads[i]) begin
      if (reads[i].ats && !reads[i].looked && reads[i].started &&
          FUNC_W'(reads[i].func) == request.func && PAGE_W'(reads[i].page) == request.page) begin
        check(!request.write, "read lookup marked as a write");
        return reads[i];
      end
    end
    check(0, $sformatf("read lookup of function %0d page %h matches no waiting read",
                       request.func, request.page));
    return null;
  endfunction

  function automatic bit reads_settled();
    return split_order.size() == 0 && tag_read.size() == 0;
  endfunction

  function automatic int unsigned reads_waiting(int unsigned func);
    int unsigned count = 0;
    foreach (reads[i]) begin
      if (reads[i].func == func && reads[i].started && reads[i].pieces_sent == 0 &&
          !reads[i].ended) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned lookups_out(int unsigned func);
    int unsigned count = 0;
    dma_req owners[int] = lookup_owner[1];
    foreach (owners[id]) if (owners[id].func == func) count++;
    return count;
  endfunction

  function automatic void read_final_checks();
    foreach (reads[i]) begin
      check(reads[i].ended, $sformatf("read %0d never ended", reads[i].seq));
      if (reads[i].pieces_sent != 0 && reads[i].ats) begin
        check(reads[i].looked, $sformatf("read %0d sent translated without a lookup",
                                         reads[i].seq));
      end
    end
    check(reads_settled(), $sformatf("%0d read tags still held", tag_read.size()));
  endfunction
