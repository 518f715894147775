// DMA bridge alone, against a reference model of AXI splitting and translation

module tb_fdl_dma_bridge;
  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned UsedFunctions = 8;
  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [7:0] TcVcMap = 8'hF0;

  // Write side limits of one function, and the parking block size
  localparam int unsigned FuncEntryLimit = 64;
  localparam int unsigned FuncBlockLimit = 80;
  localparam int unsigned FuncLookupLimit = 16;
  localparam int unsigned BlockBeats = 4;
  localparam int unsigned TableEntries = 128;
  localparam int unsigned ParkBlocks = 128;

  // A function in reset with nothing started is quiet in the bridge within the 40
  // cycles that the function reset proof allows every unit but the tracker and
  // the message port
  localparam int unsigned ResetQuietBound = 40;

  // A function reset ends within the completion timeout plus 512 cycles, and
  // the timeout is 2^(10+6) cycles with DEVCTL at its reset value
  localparam int unsigned ResetEndBound = (1 << 16) + 512;

  // The write pick stops a VC whose DMA lines in the transmit queues and in the
  // pick reach 132
  localparam int unsigned VcLineLimit = 132;

  // A function takes a new read while it holds at most NpOpenShare requests in the
  // non-posted store and all functions hold at most NpOpenTotal, and a function that holds
  // any only while all hold at most NpOpenReserve
  localparam int unsigned NpOpenShare = 16;
  localparam int unsigned NpOpenTotal = 144;
  localparam int unsigned NpOpenReserve = 112;
  // Functions whose requests the share tests keep in the store
  localparam int unsigned NpStepFunctions = 16;

  // One expected memory write or read request
  typedef struct {
    logic [61:0] addr_dw;
    addr_type_e  at;
    int unsigned len_dw;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    int unsigned first_line;
    int unsigned lines;
    xlat_tag_t   xlat;
  } tlp_exp_t;

  // One AXI request and what the model knows about it
  class dma_req;
    bit is_write;
    int unsigned seq;
    logic [AXI_ID_W-1:0] id;
    int unsigned func;
    int unsigned tc;
    bit relaxed;
    longint unsigned page;
    int unsigned start_off;
    int unsigned end_off;
    int unsigned beats;
    logic [2:0] size = AXI_SIZE_FULL;
    logic [1:0] burst = AXI_BURST_INCR;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    int break_beat = -1;
    bit ats;
    bit bad_shape;
    bit looked;
    int lookup_id;
    bit built;
    bit result_done;
    int unsigned result_cycle;
    bit ok;
    longint unsigned xl_page;
    logic [EPOCH_W-1:0] epoch;
    bit may_fail;
    bit blocked_at_accept;
    bit ended;
    bit failed;
    bit marked;
    bit dropped;
    bit w_done;
    tlp_exp_t tlps[$];
    int unsigned tlps_seen;
    int unsigned accept_cycle;
    int unsigned end_cycle;
    // Read split state: pieces cut at acceptance, each with its tag, and
    // whether the bridge sent or cancelled it
    int unsigned cur;
    int unsigned burst_end;
    int unsigned beats_left;
    bit started;
    int unsigned piece_first[$];
    int unsigned piece_last[$];
    int unsigned piece_tag[$];
    int unsigned piece_gen[$];
    bit piece_sent[$];
    bit piece_mrd[$];
    bit piece_cancelled[$];
    bit split_done;
    int unsigned pieces_sent;
    int unsigned pieces_over;
    int unsigned first_sent_cycle;
  endclass

  typedef struct {
    dma_req req;
    int unsigned due;
  } answer_t;

  typedef struct {
    bit fault;
    bit read_ok;
    bit write_ok;
    longint unsigned xl_page;
  } pte_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name;
  string test;

  // DUT ports
  logic [AXI_ID_W-1:0] awid = '0, arid = '0;
  logic [AXI_ADDR_W-1:0] awaddr = '0, araddr = '0;
  logic [7:0] awlen = '0, arlen = '0;
  logic [2:0] awsize = '0, arsize = '0;
  logic [1:0] awburst = '0, arburst = '0;
  logic [AXI_USER_W-1:0] awuser = '0, aruser = '0;
  logic awvalid = 1'b0, arvalid = 1'b0, wvalid = 1'b0, wlast = 1'b0;
  logic awready, arready, wready;
  logic [AXI_DATA_W-1:0] wdata = '0;
  logic [AXI_STRB_W-1:0] wstrb = '0;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;

  logic link_up = 1'b1;
  func_vec_t in_reset = '0, contained = '0, ats_enable = '0;
  func_vec_t edge_reset = '0;
  func_vec_t [NUM_VCS-1:0] posted_stall = '0;
  bar_cfg_t bar_cfg;

  logic line_valid, hdr_valid, rd_valid;
  logic [LINE_W-1:0] wr_line;
  txq_desc_t hdr, rd;
  logic line_ready, hdr_ready, rd_ready;
  logic tag_valid = 1'b0;
  logic [TAG_W-1:0] tag = '0;
  logic [GEN_W-1:0] tag_gen = '0;
  logic tag_alloc;
  dma_tag_req_t tag_req;
  logic tag_sent_valid, tag_cancel_valid;
  logic [TAG_W-1:0] tag_sent, tag_cancel;
  logic [FUNC_W-1:0] tag_sent_func;
  err_event_t err;
  func_vec_t busy;
  logic [9:0] wr_queued[2] = '{10'd0, 10'd0};

  logic lookup_valid[2];
  atc_req_t lookup[2];
  logic lookup_ready[2] = '{1'b0, 1'b0};
  logic result_valid[2] = '{1'b0, 1'b0};
  atc_rsp_t result[2] = '{default: '0};
  xlat_tag_t xlat_release;

  fdl_dma_bridge u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axi_awid_i       (awid),
      .s_axi_awaddr_i     (awaddr),
      .s_axi_awlen_i      (awlen),
      .s_axi_awsize_i     (awsize),
      .s_axi_awburst_i    (awburst),
      .s_axi_awlock_i     (1'b0),
      .s_axi_awcache_i    (4'h3),
      .s_axi_awprot_i     (3'h0),
      .s_axi_awqos_i      (4'h0),
      .s_axi_awuser_i     (awuser),
      .s_axi_awvalid_i    (awvalid),
      .s_axi_awready_o    (awready),
      .s_axi_wdata_i      (wdata),
      .s_axi_wstrb_i      (wstrb),
      .s_axi_wlast_i      (wlast),
      .s_axi_wvalid_i     (wvalid),
      .s_axi_wready_o     (wready),
      .s_axi_bid_o        (bid),
      .s_axi_bresp_o      (bresp),
      .s_axi_bvalid_o     (bvalid),
      .s_axi_bready_i     (bready),
      .s_axi_arid_i       (arid),
      .s_axi_araddr_i     (araddr),
      .s_axi_arlen_i      (arlen),
      .s_axi_arsize_i     (arsize),
      .s_axi_arburst_i    (arburst),
      .s_axi_arlock_i     (1'b0),
      .s_axi_arcache_i    (4'h3),
      .s_axi_arprot_i     (3'h0),
      .s_axi_arqos_i      (4'h0),
      .s_axi_aruser_i     (aruser),
      .s_axi_arvalid_i    (arvalid),
      .s_axi_arready_o    (arready),
      .tc_vc_map_i        (TcVcMap),
      .link_up_i          (link_up),
      .func_in_reset_i    (in_reset | edge_reset),
      .posted_stall_i     (posted_stall),
      .func_contained_i   (contained),
      .bar_cfg_i          (bar_cfg),
      .ats_enable_i       (ats_enable),
      .lookup_valid_o     (lookup_valid),
      .lookup_o           (lookup),
      .lookup_ready_i     (lookup_ready),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .xlat_release_o     (xlat_release),
      .dma_wr_line_valid_o(line_valid),
      .dma_wr_line_o      (wr_line),
      .dma_wr_line_ready_i(line_ready),
      .dma_wr_hdr_valid_o (hdr_valid),
      .dma_wr_hdr_o       (hdr),
      .dma_wr_hdr_ready_i (hdr_ready),
      .dma_wr_queued_i    (wr_queued),
      .dma_rd_valid_o     (rd_valid),
      .dma_rd_o           (rd),
      .dma_rd_ready_i     (rd_ready),
      .np_done_i          (np_done),
      .np_done_func_i     (np_done_func),
      .tag_valid_i        (tag_valid),
      .tag_i              (tag),
      .tag_gen_i          (tag_gen),
      .tag_alloc_o        (tag_alloc),
      .tag_req_o          (tag_req),
      .tag_sent_valid_o   (tag_sent_valid),
      .tag_sent_o         (tag_sent),
      .tag_sent_func_o    (tag_sent_func),
      .tag_cancel_valid_o (tag_cancel_valid),
      .tag_cancel_o       (tag_cancel),
      .err_o              (err),
      .func_busy_o        (busy)
  );

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

  //--------------------------------------------------------------------------
  // Checks and helpers

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit func_blocked(int unsigned func);
    return !link_up || in_reset[func] || edge_reset[func] || contained[func] ||
        !bar_cfg.bus_master[func];
  endfunction

  function automatic longint unsigned key_of(int unsigned func, longint unsigned page);
    return (longint'(func) << 56) | page;
  endfunction

  // Byte enables of one DW for the byte range [first, last]
  function automatic logic [3:0] dw_be(int unsigned dw, int unsigned first, int unsigned last);
    logic [3:0] be;
    for (int b = 0; b < 4; b++) be[b] = (dw * 4 + b >= first) && (dw * 4 + b <= last);
    return be;
  endfunction

  function automatic tlp_exp_t make_tlp(longint unsigned page, int unsigned first,
                                        int unsigned last, bit translated,
                                        logic [EPOCH_W-1:0] epoch, bit mark);
    tlp_exp_t t;
    int unsigned first_dw = first / 4;
    int unsigned last_dw = last / 4;
    t.addr_dw = 62'((page << 10) | longint'(first_dw));
    t.at = translated ? AT_TRANSLATED : AT_UNTRANSLATED;
    t.len_dw = last_dw - first_dw + 1;
    t.first_be = dw_be(first_dw, first, last);
    t.last_be = (t.len_dw == 1) ? 4'h0 : dw_be(last_dw, first, last);
    t.first_line = first / LINE_BYTES;
    t.lines = last / LINE_BYTES - first / LINE_BYTES + 1;
    t.xlat = mark ? '{valid: 1'b1, epoch: epoch} : '0;
    return t;
  endfunction

  //--------------------------------------------------------------------------
  // Model state

  dma_req aw_queue[$], w_queue[$], ar_queue[$];
  dma_req writes[$];
  dma_req reads[$];
  dma_req split_order[$];
  dma_req b_expect[int][$];
  dma_req lookup_expect[2][$];
  dma_req lookup_owner[2][int];
  answer_t answers[2][$];
  pte_t page_table[longint unsigned];
  bit cached[longint unsigned];
  bit held[longint unsigned];
  logic [EPOCH_W-1:0] atc_epoch = '0;
  int unsigned hit_min = 2, hit_max = 5, miss_min = 40, miss_max = 300;
  int unsigned fault_percent = 0;
  bit reset_answers_fail = 1'b1;
  int unsigned lookup_ready_percent = 80;

  logic [LINE_W-1:0] lines_seen[$];
  int unsigned releases_seen[1<<EPOCH_W];
  int unsigned errors_expected = 0, errors_seen = 0;
  int unsigned next_seq = 0;
  int unsigned next_tag = 0;

  // Random handshakes
  int unsigned aw_gap = 10, w_gap = 10, ar_gap = 10, b_stall = 10;
  int unsigned line_ready_percent = 80, hdr_ready_percent = 80, rd_ready_percent = 80;
  int unsigned tag_percent = 80;
  logic line_lucky = 1'b0, hdr_lucky = 1'b0, rd_lucky = 1'b0;
  int unsigned gathered = 0;

  // Line rate
  bit measuring = 1'b0;
  int unsigned w_taken[$];

  //--------------------------------------------------------------------------
  // Request makers

  function automatic dma_req new_write(int unsigned func, logic [AXI_ID_W-1:0] id,
                                       longint unsigned page, int unsigned offset,
                                       int unsigned bytes);
    dma_req w = new();
    w.is_write = 1'b1;
    w.func = func;
    w.id = id;
    w.tc = $urandom % 8;
    w.relaxed = chance(20);
    w.page = page;
    w.start_off = offset;
    w.end_off = offset + bytes;
    w.beats = (w.end_off - 1) / LINE_BYTES - offset / LINE_BYTES + 1;
    for (int beat = 0; beat < w.beats; beat++) begin
      logic [AXI_DATA_W-1:0] data;
      logic [AXI_STRB_W-1:0] strb;
      int unsigned line_base = (offset / LINE_BYTES + beat) * LINE_BYTES;
      for (int b = 0; b < AXI_DATA_W / 32; b++) data[32*b+:32] = $urandom;
      for (int b = 0; b < AXI_STRB_W; b++) begin
        strb[b] = line_base + b >= offset && line_base + b < w.end_off;
      end
      w.data.push_back(data);
      w.strb.push_back(strb);
    end
    return w;
  endfunction

  function automatic dma_req new_read(int unsigned func, logic [AXI_ID_W-1:0] id,
                                      longint unsigned page, int unsigned offset,
                                      int unsigned beats);
    dma_req r = new();
    r.is_write = 1'b0;
    r.func = func;
    r.id = id;
    r.tc = $urandom % 8;
    r.page = page;
    r.start_off = offset;
    r.beats = beats;
    return r;
  endfunction

  // A random request of either kind inside one 4 KB page
  function automatic dma_req random_request(bit is_write, int unsigned func, longint unsigned page);
    int unsigned offset, bytes, beats;
    logic [AXI_ID_W-1:0] id = AXI_ID_W'($urandom % 6);
    if (is_write) begin
      bytes  = 1 + $urandom % 1024;
      offset = $urandom % (4096 - bytes + 1);
      if (chance(30)) begin
        offset = offset & ~32'h7F;
        bytes  = (bytes + 127) & ~32'h7F;
        if (offset + bytes > 4096) bytes = 4096 - offset;
      end
      return new_write(func, id, page, offset, bytes);
    end
    if (chance(10)) begin
      dma_req narrow = new_read(func, id, page, $urandom % 4096, 1);
      narrow.size = 3'($urandom % 7);
      narrow.start_off = narrow.start_off & ~((1 << narrow.size) - 1);
      return narrow;
    end
    beats  = 1 + $urandom % 8;
    offset = ($urandom % (32 - beats + 1)) * LINE_BYTES + (chance(50) ? $urandom % LINE_BYTES : 0);
    return new_read(func, id, page, offset, beats);
  endfunction

  task automatic issue(dma_req req);
    if (req.is_write) begin
      aw_queue.push_back(req);
      w_queue.push_back(req);
    end else begin
      ar_queue.push_back(req);
    end
  endtask

  //--------------------------------------------------------------------------
  // AXI driver

  int unsigned w_beat = 0;
  dma_req aw_current, w_current, ar_current;

  // Reset edge tied to one AW, on a reset vector of its own. Without edge_raise
  // the reset of edge_func runs while edge_hold is set and ends with the AW's
  // acceptance cycle. With it the reset starts edge_delay cycles after the AW is
  // offered and lasts edge_cycles.
  dma_req edge_aw;
  bit edge_raise, edge_hold;
  int unsigned edge_func, edge_delay, edge_cycles;
  int unsigned edge_start = 0, edge_left = 0, edge_raised_cycle = 0;
  bit edge_done;

  always @(posedge clk) begin
    if (rst_n) begin
      if (edge_hold) edge_reset[edge_func] <= 1'b1;
      if (edge_start > 0) begin
        edge_start--;
        if (edge_start == 0) begin
          edge_reset[edge_func] <= 1'b1;
          edge_left = edge_cycles;
          edge_raised_cycle = cycle;
        end
      end else if (edge_left > 0) begin
        edge_left--;
        if (edge_left == 0) begin
          edge_reset[edge_func] <= 1'b0;
          edge_done = 1'b1;
        end
      end

      if (awvalid && awready) begin
        if (aw_current == edge_aw && !edge_raise) begin
          edge_hold = 1'b0;
          edge_reset[edge_func] <= 1'b0;
          edge_done = 1'b1;
        end
        on_aw(aw_current);
        aw_current = null;
        awvalid <= 1'b0;
      end
      if (!awvalid || awready) begin
        if (aw_queue.size() > 0 && !chance(aw_gap)) begin
          aw_current = aw_queue.pop_front();
          if (aw_current == edge_aw && edge_raise) begin
            if (edge_delay == 0) begin
              edge_reset[edge_func] <= 1'b1;
              edge_left = edge_cycles;
              edge_raised_cycle = cycle;
            end else begin
              edge_start = edge_delay;
            end
          end
          awid <= aw_current.id;
          awaddr <= (aw_current.page << PAGE_SHIFT) | longint'(aw_current.start_off);
          awlen <= 8'(aw_current.beats - 1);
          awsize <= aw_current.size;
          awburst <= aw_current.burst;
          awuser <= {aw_current.relaxed, 3'(aw_current.tc), 6'(aw_current.func)};
          awvalid <= 1'b1;
        end
      end

      if (wvalid && wready) begin
        wvalid <= 1'b0;
        if (measuring) w_taken.push_back(cycle);
        w_beat++;
        if (w_beat == w_current.beats) begin
          w_current.w_done = 1'b1;
          w_current = null;
          w_beat = 0;
        end
      end
      if (!wvalid || wready) begin
        if (w_current == null && w_queue.size() > 0) w_current = w_queue.pop_front();
        if (w_current != null && !chance(w_gap)) begin
          wdata  <= w_current.data[w_beat];
          wstrb  <= w_current.strb[w_beat];
          wlast  <= w_beat == w_current.beats - 1;
          wvalid <= 1'b1;
        end
      end

      if (arvalid && arready) begin
        on_ar(ar_current);
        ar_current = null;
        arvalid <= 1'b0;
      end
      if (!arvalid || arready) begin
        if (ar_queue.size() > 0 && !chance(ar_gap)) begin
          ar_current = ar_queue.pop_front();
          arid <= ar_current.id;
          araddr <= (ar_current.page << PAGE_SHIFT) | longint'(ar_current.start_off);
          arlen <= 8'(ar_current.beats - 1);
          arsize <= ar_current.size;
          arburst <= ar_current.burst;
          aruser <= {1'b0, 3'(ar_current.tc), 6'(ar_current.func)};
          arvalid <= 1'b1;
        end
      end

      bready <= !chance(b_stall);
    end
  end

  function automatic void on_accept(dma_req req);
    logic [4:0] first_line = 5'(req.start_off / LINE_BYTES);
    req.seq = next_seq++;
    req.accept_cycle = cycle;
    req.bad_shape = dma_bad_shape(first_line, 8'(req.beats - 1), req.size, req.burst);
    req.ats = ats_enable[req.func] && !req.bad_shape;
    req.blocked_at_accept = func_blocked(req.func);
    if (req.ats && req.is_write) lookup_expect[0].push_back(req);
    if (req.bad_shape) errors_expected++;
  endfunction

  function automatic void on_aw(dma_req w);
    int unsigned open_writes = 1;
    foreach (writes[i]) begin
      if (writes[i].func == w.func && !writes[i].ended) open_writes++;
    end
    // One AW beyond the limit may wait in the input register
    check(open_writes <= FuncEntryLimit + 1, $sformatf(
          "function %0d: AW taken with %0d writes open", w.func, open_writes));
    on_accept(w);
    writes.push_back(w);
    b_expect[int'(w.id)].push_back(w);
  endfunction

  function automatic void on_ar(dma_req r);
    int unsigned mask;
    on_accept(r);
    r.cur = r.start_off;
    mask = (1 << r.size) - 1;
    r.burst_end = (r.size == AXI_SIZE_FULL) ?
        (r.start_off / LINE_BYTES + r.beats) * LINE_BYTES - 1 : r.start_off | mask;
    r.beats_left = r.beats;
    reads.push_back(r);
    split_order.push_back(r);
  endfunction

  //--------------------------------------------------------------------------
  // Translation cache model

  function automatic pte_t pte_of(int unsigned func, longint unsigned page);
    longint unsigned key = key_of(func, page);
    if (!page_table.exists(key)) begin
      pte_t entry;
      entry.fault = chance(fault_percent);
      entry.read_ok = !chance(fault_percent / 2);
      entry.write_ok = !chance(fault_percent / 2);
      entry.xl_page = ({$urandom, $urandom} & 64'h000F_FFFF_FFFF_FFFF) | 64'h0008_0000_0000_0000;
      page_table[key] = entry;
    end
    return page_table[key];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_ready  <= '{1'b0, 1'b0};
      result_valid  <= '{1'b0, 1'b0};
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (lookup_valid[port] && lookup_ready[port]) on_lookup(port, lookup[port]);
        lookup_ready[port] <= chance(lookup_ready_percent);
        result_valid[port] <= 1'b0;
        for (int i = 0; i < answers[port].size(); i++) begin
          automatic answer_t answer = answers[port][i];
          if (answer.due <= cycle && !held.exists(key_of(answer.req.func, answer.req.page))) begin
            result_valid[port] <= 1'b1;
            result[port] <= deliver(port, answer.req);
            answers[port].delete(i);
            break;
          end
        end
      end
    end
  end

  function automatic void on_lookup(int port, atc_req_t request);
    int match;
    dma_req req;
    answer_t answer;
    longint unsigned key;
    if (port == 1) begin
      req = read_for_lookup(request);
      if (req == null) return;
    end else if (lookup_expect[port].size() == 0) begin
      check(0, $sformatf("port %0d: lookup of function %0d page %h with none expected", port,
                         request.func, request.page));
      return;
    end else begin
      // Write lookups may come in any order, since a function at its id limit is
      // passed by the others. The earliest waiting write of that function and page
      // stands for the lookup.
      int unsigned own;
      match = 0;
      foreach (lookup_expect[port][i]) begin
        if (FUNC_W'(lookup_expect[port][i].func) == request.func &&
            PAGE_W'(lookup_expect[port][i].page) == request.page) begin
          match = i;
          break;
        end
      end
      req = lookup_expect[port][match];
      lookup_expect[port].delete(match);
      own = 0;
      foreach (lookup_owner[port][id]) if (lookup_owner[port][id].func == req.func) own++;
      check(own < FuncLookupLimit, $sformatf(
            "function %0d: write lookup with %0d of its lookups outstanding", req.func, own));
    end
    check(request.func == FUNC_W'(req.func) && request.page == PAGE_W'(req.page) &&
              request.write == req.is_write,
          $sformatf("port %0d: lookup %0d/%h/%0d, expected %0d/%h/%0d", port, request.func,
                    request.page, request.write, req.func, req.page, req.is_write));
    check(!lookup_owner[port].exists(int'(request.id)), $sformatf(
          "port %0d: lookup id %0d reused while outstanding", port, request.id));
    lookup_owner[port][int'(request.id)] = req;
    req.lookup_id = int'(request.id);
    req.looked = 1'b1;
    key = key_of(req.func, req.page);
    answer.req = req;
    if (cached.exists(key)) begin
      answer.due = cycle + hit_min + $urandom % (hit_max - hit_min + 1);
    end else begin
      answer.due = cycle + miss_min + $urandom % (miss_max - miss_min + 1);
      cached[key] = 1'b1;
    end
    answers[port].push_back(answer);
  endfunction

  function automatic atc_rsp_t deliver(int port, dma_req req);
    pte_t entry = pte_of(req.func, req.page);
    lookup_owner[port].delete(req.lookup_id);
    req.result_done = 1'b1;
    req.result_cycle = cycle;
    req.ok = !entry.fault && (req.is_write ? entry.write_ok : entry.read_ok) &&
        !(reset_answers_fail && func_blocked(req.func));
    req.xl_page = entry.xl_page;
    req.epoch = atc_epoch;
    return '{id: ATC_ID_W'(req.lookup_id), ok: req.ok, page: PAGE_W'(req.xl_page), epoch: atc_epoch};
  endfunction

  //--------------------------------------------------------------------------
  // Write sinks, shaped like the transmit queues: lines first, the header with
  // or after its last line

  int unsigned hdr_lines;

  // Requests taken by the transmit queues leave their non-posted store one a cycle, oldest
  // first, except those of the functions that a test holds there. The bridge may have at
  // most its share of them in the store for one function, and its total for all.
  int np_stored[$];
  int np_in_store[int];
  bit np_hold[int];
  int np_total_most = 0, np_share_most = 0;
  logic np_done = 1'b0;
  logic [FUNC_W-1:0] np_done_func = '0;

  always @(posedge clk) begin
    int total;
    int found;
    np_done <= 1'b0;
    if (rst_n) begin
      if (rd_valid && rd_ready) begin
        np_stored.push_back(int'(rd.func));
        if (!np_in_store.exists(int'(rd.func))) np_in_store[int'(rd.func)] = 0;
        np_in_store[int'(rd.func)]++;
      end
      found = -1;
      for (int i = 0; i < np_stored.size() && found < 0; i++) begin
        if (!np_hold.exists(np_stored[i])) found = i;
      end
      if (found >= 0) begin
        np_done <= 1'b1;
        np_done_func <= FUNC_W'(np_stored[found]);
        np_in_store[np_stored[found]]--;
        np_stored.delete(found);
      end
      total = 0;
      foreach (np_in_store[func]) begin
        total += np_in_store[func];
        if (np_in_store[func] > np_share_most) np_share_most = np_in_store[func];
        check(np_in_store[func] <= int'(DMA_READ_NP_SHARE), $sformatf(
              "function %0d has %0d requests in the non-posted store", func, np_in_store[func]));
      end
      if (total > np_total_most) np_total_most = total;
      check(total <= int'(DMA_READ_NP_TOTAL), $sformatf(
            "%0d requests in the non-posted store", total));
    end
  end

  always_comb begin
    hdr_lines = hdr_valid ? int'(tlp_num_lines(hdr.hdr)) : MAX_TLP_LINES;
    line_ready = line_lucky && gathered < hdr_lines;
    hdr_ready = hdr_valid && hdr_lucky && gathered + int'(line_valid && line_ready) == hdr_lines;
    rd_ready = rd_lucky;
  end

  always @(posedge clk) begin
    line_lucky <= chance(line_ready_percent);
    hdr_lucky <= chance(hdr_ready_percent);
    rd_lucky <= chance(rd_ready_percent);
    if (rst_n) begin
      if (line_valid && line_ready) begin
        lines_seen.push_back(wr_line);
        gathered++;
      end
      if (hdr_valid && hdr_ready) begin
        on_header(hdr);
        gathered = 0;
      end
      if (rd_valid && rd_ready) on_read_request(rd);
      if (bvalid && bready) on_b(bid, bresp);
      if (xlat_release.valid) releases_seen[xlat_release.epoch]++;
      if (err.valid) errors_seen++;
    end
  end

  // Expected TLPs of a write, once its translation and outcome are known
  function automatic void build_write(dma_req w, bit blocked);
    int unsigned last_byte = w.end_off;
    longint unsigned page = (w.ats && w.ok) ? w.xl_page : w.page;
    bit translated = w.ats && w.ok;
    if (w.built) return;
    w.built = 1'b1;
    w.tlps.delete();
    w.failed = w.bad_shape || (w.ats && !w.ok) || blocked || w.break_beat >= 0;
    if (w.bad_shape || (w.ats && !w.ok) || blocked) return;
    if (w.break_beat >= 0) begin
      last_byte = (w.start_off / LINE_BYTES + w.break_beat) * LINE_BYTES;
      errors_expected++;
    end
    for (int unsigned block = w.start_off / MAX_PAYLOAD_BYTES;
         last_byte > w.start_off && block <= (last_byte - 1) / MAX_PAYLOAD_BYTES; block++) begin
      int unsigned first = (block * MAX_PAYLOAD_BYTES > w.start_off) ?
          block * MAX_PAYLOAD_BYTES : w.start_off;
      int unsigned last = ((block + 1) * MAX_PAYLOAD_BYTES < last_byte) ?
          (block + 1) * MAX_PAYLOAD_BYTES - 1 : last_byte - 1;
      w.tlps.push_back(make_tlp(page, first, last, translated, w.epoch, 1'b0));
    end
    // The last TLP that is queued holds the epoch until it is placed, wherever the
    // strobes broke. Only a write that queues nothing gives the epoch back.
    if (translated && w.tlps.size() > 0) begin
      w.tlps[w.tlps.size()-1].xlat = '{valid: 1'b1, epoch: w.epoch};
      w.marked = 1'b1;
    end
  endfunction

  function automatic bit header_matches(txq_desc_t desc, dma_req w, tlp_exp_t t);
    info_mem_t info = info_mem_t'(desc.hdr.info);
    return desc.hdr.tlp_type == TLP_MWR && desc.func == FUNC_W'(w.func) &&
        desc.hdr.req_id == 16'(w.func) && info.addr_dw == t.addr_dw && info.at == t.at &&
        desc.hdr.len_dw == LEN_W'(t.len_dw) && desc.hdr.first_be == t.first_be &&
        desc.hdr.last_be == t.last_be && desc.hdr.vc == TcVcMap[w.tc] &&
        desc.hdr.ro == w.relaxed && desc.xlat == t.xlat;
  endfunction

  // Expected TLPs of a write that can have them by now, built on first use.
  // A write still waiting for its translation has none yet.
  function automatic bit has_tlps_left(dma_req w);
    if (w.ended || w.dropped) return 0;
    if (w.tlps_seen == 0 && w.tlps.size() == 0) begin
      if (!w.result_done && w.ats) return 0;
      build_write(w, w.blocked_at_accept);
    end
    return w.tlps_seen < w.tlps.size();
  endfunction

  // A write that may still queue TLPs: waiting for its translation, or built
  // with TLPs not yet seen. A write that may fail and has queued nothing does
  // not count, because the bridge may drop it whole.
  function automatic bit may_still_queue(dma_req w);
    if (w.ended || w.dropped) return 0;
    if (w.may_fail && w.tlps_seen == 0) return 0;
    if (w.bad_shape || w.blocked_at_accept) return 0;
    if (w.ats && !w.result_done) return 1;
    return has_tlps_left(w);
  endfunction

  // Writes leave the bridge whole, one at a time. A write without relaxed
  // ordering leaves only after every earlier write of its function and VC.
  function automatic void check_write_order(dma_req w);
    foreach (writes[i]) begin
      dma_req v = writes[i];
      if (v == w) break;
      if (v.func != w.func || TcVcMap[v.tc] != TcVcMap[w.tc]) continue;
      if (!w.relaxed && may_still_queue(v)) begin
        check(0, $sformatf("strict write %0d of function %0d left before earlier write %0d",
                           w.seq, w.func, v.seq));
      end
    end
  endfunction

  function automatic dma_req next_write_for(txq_desc_t desc);
    // A write that has started must finish before another starts
    foreach (writes[i]) begin
      dma_req w = writes[i];
      if (!w.ended && !w.dropped && w.tlps_seen > 0 && w.tlps_seen < w.tlps.size()) return w;
    end
    foreach (writes[i]) begin
      dma_req w = writes[i];
      if (!has_tlps_left(w) || w.tlps_seen != 0) continue;
      if (header_matches(desc, w, w.tlps[0])) begin
        check_write_order(w);
        return w;
      end
    end
    return null;
  endfunction

  dma_req header_writes[$];

  function automatic void on_header(txq_desc_t desc);
    dma_req w = next_write_for(desc);
    tlp_exp_t t;
    int unsigned lines = int'(tlp_num_lines(desc.hdr));
    header_writes.push_back(w);
    if (w == null || w.tlps.size() == 0) begin
      check(0, $sformatf("unexpected write header %p", desc));
      return;
    end
    t = w.tlps[w.tlps_seen];
    check(header_matches(desc, w, t), $sformatf(
          "write %0d TLP %0d: header %p, expected %p", w.seq, w.tlps_seen, desc, t));
    check(lines == t.lines && lines_seen.size() == lines, $sformatf(
          "write %0d TLP %0d: %0d lines gathered for a header of %0d", w.seq, w.tlps_seen,
          lines_seen.size(), t.lines));
    for (int l = 0; l < lines && lines_seen.size() > 0; l++) begin
      check(lines_seen.pop_front() == w.data[t.first_line-w.start_off/LINE_BYTES+l], $sformatf(
            "write %0d TLP %0d: line %0d data differs", w.seq, w.tlps_seen, l));
    end
    w.tlps_seen++;
  endfunction

  function automatic void on_b(logic [AXI_ID_W-1:0] id, logic [1:0] resp);
    dma_req w;
    if (b_expect[int'(id)].size() == 0) begin
      check(0, $sformatf("B for ID %0d with no write outstanding", id));
      return;
    end
    w = b_expect[int'(id)].pop_front();
    check(w.w_done, $sformatf("write %0d (ID %0d): B before its last W beat", w.seq, id));
    if (w.tlps_seen == 0 && w.tlps.size() == 0 && !w.dropped) begin
      build_write(w, w.blocked_at_accept);
    end
    if (w.may_fail && w.tlps_seen == 0 && resp == AXI_RESP_SLVERR && !w.failed) begin
      w.dropped = 1'b1;
    end
    if (w.dropped) begin
      w.failed = 1'b1;
      w.marked = 1'b0;
      w.tlps.delete();
    end
    check(w.tlps_seen == w.tlps.size(), $sformatf(
          "write %0d: B with %0d of %0d TLPs queued", w.seq, w.tlps_seen, w.tlps.size()));
    check(resp == (w.failed ? AXI_RESP_SLVERR : AXI_RESP_OKAY), $sformatf(
          "write %0d (ID %0d): BRESP %0d", w.seq, id, resp));
    w.ended = 1'b1;
    w.end_cycle = cycle;
  endfunction

`include "tb_fdl_dma_read_model.svh"

  //--------------------------------------------------------------------------
  // Function and link state. A request alive while its function is blocked
  // may fail, and a write may then be dropped whole.

  function automatic void mark_may_fail(int func);
    foreach (writes[i]) if (!writes[i].ended && (func < 0 || writes[i].func == func)) writes[i].may_fail = 1;
    foreach (reads[i]) if (!reads[i].ended && (func < 0 || reads[i].func == func)) reads[i].may_fail = 1;
    foreach (aw_queue[i]) if (func < 0 || aw_queue[i].func == func) aw_queue[i].may_fail = 1;
    foreach (ar_queue[i]) if (func < 0 || ar_queue[i].func == func) ar_queue[i].may_fail = 1;
  endfunction

  task automatic set_reset(int unsigned func, bit value);
    @(posedge clk);
    in_reset[func] <= value;
    if (value && !in_reset[func]) reset_start_cycle[func] = cycle;
    mark_may_fail(func);
    @(posedge clk);
    mark_may_fail(func);
  endtask

  task automatic set_link(bit up);
    @(posedge clk);
    link_up <= up;
    mark_may_fail(-1);
    @(posedge clk);
    mark_may_fail(-1);
  endtask

  //--------------------------------------------------------------------------
  // Sequencing

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit all_done();
    foreach (writes[i]) if (!writes[i].ended) return 0;
    foreach (reads[i]) if (!reads[i].ended) return 0;
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        answers[0].size() == 0 && answers[1].size() == 0 && reads_settled() &&
        !awvalid && !arvalid && w_current == null;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned start = cycle;
    while (!all_done() && cycle - start < limit) @(posedge clk);
    check(all_done(), $sformatf("traffic not finished after %0d cycles", limit));
    // Results and releases still in flight
    wait_cycles(40);
  endtask

  task automatic final_checks();
    int unsigned releases_expected[1<<EPOCH_W];
    int unsigned marked = 0, translated = 0, failed_reads = 0, failed_writes = 0;
    foreach (releases_expected[e]) releases_expected[e] = 0;
    foreach (writes[i]) begin
      if (writes[i].ats && writes[i].ok && !writes[i].marked) releases_expected[writes[i].epoch]++;
      if (writes[i].failed) failed_writes++;
      if (writes[i].ats && writes[i].ok) translated++;
    end
    foreach (reads[i]) begin
      if (reads[i].ats && reads[i].ok && !reads[i].marked) releases_expected[reads[i].epoch]++;
      if (reads[i].failed) failed_reads++;
      if (reads[i].ats && reads[i].ok) translated++;
    end
    foreach (releases_expected[e]) begin
      check(releases_seen[e] == releases_expected[e], $sformatf(
            "epoch %0d: %0d releases, expected %0d", e, releases_seen[e], releases_expected[e]));
    end
    check(errors_seen == errors_expected, $sformatf("%0d error events, expected %0d", errors_seen,
                                                    errors_expected));
    check(lookup_expect[0].size() == 0 && lookup_expect[1].size() == 0,
          "lookups expected but never sent");
    check(lines_seen.size() == 0, $sformatf("%0d lines left without a header", lines_seen.size()));
    check(busy == '0, $sformatf("functions still busy: %h", busy));
    read_final_checks();
    $display("%s: %0d writes (%0d failed), %0d reads (%0d failed), %0d translated, %0d checks",
             test_name, writes.size(), failed_writes, reads.size(), failed_reads, translated,
             checks);
  endtask

  //--------------------------------------------------------------------------
  // Tests

  function automatic longint unsigned page_of(int unsigned func, int unsigned index);
    return 64'h0000_0123_4000_0000 >> PAGE_SHIFT | (longint'(func) << 8) | longint'(index);
  endfunction

  task automatic random_traffic(int unsigned count, int unsigned write_percent);
    for (int n = 0; n < count; n++) begin
      int unsigned func = $urandom % UsedFunctions;
      issue(random_request(chance(write_percent), func, page_of(func, $urandom % 12)));
      if (chance(3)) atc_epoch = atc_epoch + 1'b1;
      if (aw_queue.size() + ar_queue.size() > 24) wait_cycles(10);
    end
  endtask

  // Translated and untranslated functions mixed, faults, random delays and readiness
  task automatic test_mixed();
    ats_enable = 64'hAA;
    fault_percent = 8;
    random_traffic(1500, 50);
    drain(100000);
  endtask

  // A read held by a miss holds back only its own requests. Its tags come
  // first in its ARID, and later reads of its ARID and of its function send
  // theirs as soon as their translations allow.
  task automatic test_held_arid();
    dma_req held_read, same_id, same_func, other_id[$];
    longint unsigned held_key;
    ats_enable = 64'h02;
    held_read = new_read(1, 8'd3, page_of(1, 0), 0, 2);
    held_key = key_of(1, page_of(1, 0));
    held[held_key] = 1'b1;
    issue(held_read);
    wait_cycles(20);
    same_id = new_read(2, 8'd3, page_of(2, 0), 256, 2);
    issue(same_id);
    same_func = new_read(1, 8'd7, page_of(1, 1), 512, 1);
    issue(same_func);
    for (int n = 0; n < 12; n++) begin
      dma_req r = new_read(3 + n % 3, 8'(4 + n % 3), page_of(3 + n % 3, 1), 128 * n, 1 + n % 4);
      other_id.push_back(r);
      issue(r);
    end
    wait_cycles(1500);
    foreach (other_id[i]) begin
      check(other_id[i].ended, $sformatf("read %0d of ARID %0d waited behind a miss of ARID 3",
                                         other_id[i].seq, other_id[i].id));
    end
    check(same_id.ended && same_func.ended,
          "a read of the miss's ARID or function waited behind the miss");
    check(held_read.started && held_read.pieces_sent == 0 && !held_read.ended,
          "the held read sent a request or lost its tags");
    check(busy[1], "function 1 not busy with a read held");
    held.delete(held_key);
    drain(20000);
    check(!held_read.failed && held_read.end_cycle > same_id.end_cycle,
          "the held read failed or ended before the reads that passed it");
  endtask

  function automatic dma_req write_of(int unsigned func, int unsigned id, int unsigned tc,
                                      bit relaxed, longint unsigned page, int unsigned bytes);
    dma_req w = new_write(func, 8'(id), page, 0, bytes);
    w.tc = tc;
    w.relaxed = relaxed;
    return w;
  endfunction

  function automatic bit all_beats_taken();
    return w_queue.size() == 0 && w_current == null && !wvalid;
  endfunction

  // A write waiting for its translation keeps W moving. Writes of other
  // functions, of the other VC and relaxed ones pass it, a strict write of its
  // function and VC waits, and a B with its AWID waits behind its own.
  task automatic test_write_miss();
    dma_req held_write, strict_same, relaxed_same, other_vc, other_func, other_untranslated;
    dma_req same_id;
    longint unsigned held_key;
    ats_enable = 64'h06;
    held_write = write_of(1, 1, 0, 1'b0, page_of(1, 0), 1024);
    held_key = key_of(1, page_of(1, 0));
    held[held_key] = 1'b1;
    for (int n = 1; n < 5; n++) cached[key_of(1, page_of(1, n))] = 1'b1;
    cached[key_of(2, page_of(2, 0))] = 1'b1;
    issue(held_write);
    strict_same = write_of(1, 2, 1, 1'b0, page_of(1, 1), 512);
    relaxed_same = write_of(1, 3, 2, 1'b1, page_of(1, 2), 300);
    other_vc = write_of(1, 4, 5, 1'b0, page_of(1, 3), 700);
    other_func = write_of(2, 5, 0, 1'b0, page_of(2, 0), 256);
    other_untranslated = write_of(3, 6, 0, 1'b0, page_of(3, 0), 2048);
    same_id = write_of(3, 1, 0, 1'b0, page_of(3, 1), 128);
    issue(strict_same);
    issue(relaxed_same);
    issue(other_vc);
    issue(other_func);
    issue(other_untranslated);
    issue(same_id);
    wait_cycles(400);
    check(all_beats_taken(), "W held while a write waits for its translation");
    check(!held_write.ended && held_write.tlps_seen == 0, "held write moved before its translation");
    check(!strict_same.ended && strict_same.tlps_seen == 0,
          "strict write of the same function and VC passed the held write");
    check(relaxed_same.ended, "relaxed write of the same function did not pass the held write");
    check(other_vc.ended, "write of the same function on the other VC did not pass the held write");
    check(other_func.ended && other_untranslated.ended, "writes of other functions held");
    check(!same_id.ended && same_id.tlps_seen == same_id.tlps.size() && same_id.tlps_seen > 0,
          "write with the held AWID: TLPs not queued or B not held");
    check(busy[1] && !busy[3], "busy: function 1 must be busy and function 3 must not");
    held.delete(held_key);
    drain(20000);
    check(strict_same.end_cycle > held_write.end_cycle && same_id.end_cycle > held_write.end_cycle,
          "B order per ID or strict order broken");
  endtask

  // Handshakes always ready and fixed hit times, so latencies can be bounded
  task automatic steady_handshakes();
    aw_gap = 0;
    w_gap = 0;
    b_stall = 0;
    line_ready_percent = 100;
    hdr_ready_percent = 100;
    lookup_ready_percent = 100;
    hit_min = 3;
    hit_max = 3;
  endtask

  // Untranslated writes of func, one at a time, must each get their B within
  // bound cycles of being offered
  task automatic writes_pass(int unsigned func, int unsigned count, int unsigned bytes,
                             int unsigned bound);
    int unsigned worst = 0;
    for (int n = 0; n < count; n++) begin
      dma_req w = write_of(func, 40 + n % 4, n % 8, 1'b0, page_of(func, 60 + n), bytes);
      int unsigned offered = cycle;
      issue(w);
      while (!w.ended && cycle - offered < 4 * bound) @(posedge clk);
      check(w.ended && !w.failed, $sformatf("write of function %0d did not pass", func));
      if (cycle - offered > worst) worst = cycle - offered;
    end
    $display("MEASURED %0d-byte writes of function %0d beside a function at its limit: B within %0d cycles",
             bytes, func, worst);
    check(worst <= bound, $sformatf("a write of function %0d took %0d cycles, bound %0d", func,
                                    worst, bound));
  endtask

  // Misses of function 1 on writes of 32 beats take its 80 parking blocks. Its
  // next AW waits in the input register and holds AW for every function, while
  // writes offered before it pass in a few cycles.
  task automatic test_park_full();
    dma_req parked[$], extra, behind;
    int unsigned per_write = 32 / BlockBeats;
    int unsigned fit = FuncBlockLimit / per_write;
    ats_enable = 64'h02;
    steady_handshakes();
    measuring = 1'b1;
    w_taken.delete();
    for (int n = 0; n < fit; n++) begin
      dma_req w = write_of(1, n % 4, 0, 1'b0, page_of(1, n), 4096);
      held[key_of(1, page_of(1, n))] = 1'b1;
      parked.push_back(w);
      issue(w);
    end
    wait_cycles(600);
    $display("MEASURED parking limit: %0d beats of function 1 parked", w_taken.size());
    check(w_taken.size() == fit * 32, $sformatf("%0d beats parked, expected %0d", w_taken.size(),
                                                 fit * 32));
    foreach (parked[i]) check(!parked[i].ended, "a parked write ended before its translation");
    writes_pass(4, 8, 512, 40);

    extra = write_of(1, 5, 0, 1'b0, page_of(1, 20), 4096);
    held[key_of(1, page_of(1, 20))] = 1'b1;
    behind = write_of(4, 6, 0, 1'b0, page_of(4, 0), 512);
    issue(extra);
    issue(behind);
    wait_cycles(300);
    check(extra.accept_cycle != 0 && awvalid && aw_current == behind,
          "the AW over the limit was not held in the input register");
    check(!behind.ended, "an AW passed the AW held at the parking limit");
    check(w_taken.size() >= fit * 32 + 8 * 4 && w_taken.size() <= fit * 32 + 8 * 4 + 3,
          $sformatf("%0d beats taken with the limit reached", w_taken.size()));
    measuring = 1'b0;
    held.delete();
    drain(40000);
    foreach (parked[i]) check(!parked[i].failed, "a parked write failed");
    check(extra.ended && !extra.failed && behind.ended && !behind.failed,
          "writes held at the limit did not finish");
  endtask

  // Misses of function 1 on one-beat writes take its 64 write entries, and
  // writes of function 4 still pass in a few cycles
  task automatic test_entry_limit();
    dma_req parked[$], extra, behind;
    ats_enable = 64'h02;
    steady_handshakes();
    held[key_of(1, page_of(1, 0))] = 1'b1;
    for (int n = 0; n < FuncEntryLimit; n++) begin
      dma_req w = write_of(1, n % 8, n % 8, n % 5 == 0, page_of(1, 0), 128);
      parked.push_back(w);
      issue(w);
    end
    wait_cycles(400);
    check(all_beats_taken(), "W held with function 1 at its entry limit");
    foreach (parked[i]) check(!parked[i].ended, "a parked write ended before its translation");
    writes_pass(4, 16, 128, 30);
    writes_pass(5, 4, 2048, 60);

    extra = write_of(1, 9, 0, 1'b0, page_of(1, 0), 128);
    behind = write_of(4, 9, 0, 1'b0, page_of(4, 1), 128);
    issue(extra);
    issue(behind);
    wait_cycles(200);
    check(awvalid && aw_current == behind && !behind.ended,
          "an AW passed the AW held at the entry limit");
    held.delete();
    drain(40000);
    check(extra.ended && !extra.failed && behind.ended && !behind.failed,
          "writes held at the limit did not finish");
  endtask

  // Misses of function 1, half of them on one page that the cache shares, hold
  // its 16 lookup ids, and a write of function 2 that hits still gets an id and
  // passes in a few cycles
  task automatic test_lookup_limit();
    dma_req parked[$];
    int unsigned own;
    ats_enable = 64'h06;
    steady_handshakes();
    for (int n = 0; n < 24; n++) begin
      int unsigned index = n % 2 == 0 ? 0 : n;
      dma_req w = write_of(1, n % 4, 0, 1'b1, page_of(1, index), 256);
      held[key_of(1, page_of(1, index))] = 1'b1;
      parked.push_back(w);
      issue(w);
    end
    wait_cycles(300);
    own = lookup_owner[0].size();
    $display("MEASURED lookup limit: %0d lookups of function 1 outstanding, %0d waiting", own,
             lookup_expect[0].size());
    check(own == FuncLookupLimit && lookup_expect[0].size() == 24 - FuncLookupLimit, $sformatf(
          "%0d lookups outstanding and %0d waiting, expected %0d and %0d", own,
          lookup_expect[0].size(), FuncLookupLimit, 24 - FuncLookupLimit));
    for (int n = 0; n < 8; n++) begin
      dma_req w = write_of(2, 50 + n % 2, n % 8, 1'b0, page_of(2, n % 2), 512);
      int unsigned offered = cycle;
      cached[key_of(2, page_of(2, n % 2))] = 1'b1;
      issue(w);
      while (!w.ended && cycle - offered < 200) @(posedge clk);
      check(w.ended && !w.failed && cycle - offered <= 40, $sformatf(
            "a write of function 2 that hits took %0d cycles beside function 1 at its id limit",
            cycle - offered));
    end
    held.delete();
    drain(40000);
    foreach (parked[i]) check(!parked[i].failed, "a write of function 1 failed");
  endtask

  // A strict write waits behind a parked miss of its function and VC while 300
  // writes of other functions take and free more entries and blocks than the
  // table and the store hold, so their space must come back out of order
  task automatic test_strict_behind_miss();
    dma_req held_write, strict_same, others[$];
    int unsigned beats = 0;
    ats_enable = 64'h02;
    steady_handshakes();
    held_write = write_of(1, 1, 0, 1'b0, page_of(1, 0), 256);
    held[key_of(1, page_of(1, 0))] = 1'b1;
    cached[key_of(1, page_of(1, 1))] = 1'b1;
    strict_same = write_of(1, 2, 1, 1'b0, page_of(1, 1), 384);
    issue(held_write);
    issue(strict_same);
    for (int n = 0; n < 300; n++) begin
      dma_req w = write_of(2 + n % 3, 8 + n % 5, n % 8, n % 7 == 0, page_of(2 + n % 3, n % 9),
                           64 + 64 * (n % 8));
      others.push_back(w);
      beats += w.beats;
      issue(w);
    end
    while (aw_queue.size() != 0) @(posedge clk);
    wait_cycles(400);
    $display("MEASURED %0d writes of %0d beats passed a parked strict miss", others.size(), beats);
    check(beats > ParkBlocks * BlockBeats && others.size() > TableEntries,
          "the other writes do not cycle the table and the store");
    foreach (others[i]) check(others[i].ended && !others[i].failed, "a write of another function waited");
    check(!held_write.ended && !strict_same.ended && strict_same.tlps_seen == 0,
          "the strict write passed the parked miss of its function and VC");
    held.delete();
    drain(20000);
    check(strict_same.ended && !strict_same.failed && strict_same.end_cycle > held_write.end_cycle,
          "the strict write did not follow the miss");
  endtask

  // A parked write whose translation came back keeps its epoch while a strict
  // miss ahead of it waits, then marks its last TLP with it. A second one fails
  // at a reset of its function and gives its epoch back instead.
  task automatic test_epoch_parked();
    dma_req held_a, parked_a, held_b, parked_b;
    int unsigned marked_before;
    ats_enable = 64'h06;
    steady_handshakes();
    atc_epoch = 2'd1;
    held_a = write_of(1, 1, 0, 1'b0, page_of(1, 0), 256);
    parked_a = write_of(1, 2, 0, 1'b0, page_of(1, 1), 1024);
    held_b = write_of(2, 3, 0, 1'b0, page_of(2, 0), 256);
    parked_b = write_of(2, 4, 0, 1'b0, page_of(2, 1), 1024);
    held[key_of(1, page_of(1, 0))] = 1'b1;
    held[key_of(2, page_of(2, 0))] = 1'b1;
    cached[key_of(1, page_of(1, 1))] = 1'b1;
    cached[key_of(2, page_of(2, 1))] = 1'b1;
    issue(held_a);
    issue(parked_a);
    issue(held_b);
    issue(parked_b);
    wait_cycles(100);
    check(parked_a.result_done && parked_a.ok && parked_b.result_done && parked_b.ok,
          "the parked writes have no translation");
    // An invalidation of their pages moves the cache to the next epoch
    atc_epoch = 2'd2;
    wait_cycles(200);
    check(releases_seen[1] == 0 && parked_a.tlps_seen == 0 && parked_b.tlps_seen == 0,
          "epoch 1 released while its writes are parked");
    set_reset(2, 1'b1);
    wait_cycles(10);
    set_reset(2, 1'b0);
    held.delete();
    drain(20000);
    check(parked_a.ended && !parked_a.failed && parked_a.marked && parked_a.epoch == 2'd1,
          "the parked write did not leave with its epoch");
    check(parked_b.ended && parked_b.failed && releases_seen[1] == 1,
          "the write failed at the reset did not give its epoch back");
  endtask

  // A function reset or a link down with writes parked behind a miss of the
  // same function: all fail, the reset does not wait for them beyond the miss's
  // failure, and the other functions go on
  task automatic test_park_reset(bit link);
    dma_req held_write, parked[$], others[$];
    longint unsigned held_key;
    int unsigned start;
    ats_enable = 64'h02;
    held_write = write_of(1, 1, 0, 1'b0, page_of(1, 0), 1024);
    held_key = key_of(1, page_of(1, 0));
    held[held_key] = 1'b1;
    for (int n = 1; n < 5; n++) cached[key_of(1, page_of(1, n))] = 1'b1;
    issue(held_write);
    for (int n = 1; n < 5; n++) begin
      dma_req w = write_of(1, 2 + n, 1, 1'b0, page_of(1, n), 128 * n);
      parked.push_back(w);
      issue(w);
    end
    for (int n = 0; n < 6; n++) begin
      dma_req w = write_of(3, n % 2 == 0 ? 1 : 9, 0, 1'b0, page_of(3, n), 512);
      others.push_back(w);
      issue(w);
    end
    wait_cycles(300);
    check(all_beats_taken(), "W held by the parked writes");
    foreach (parked[i]) check(!parked[i].ended, "a parked write finished before its turn");
    // The cache fails a reset function's waiting lookups, which the held answer
    // stands for here
    if (link) set_link(1'b0);
    else set_reset(1, 1'b1);
    held.delete(held_key);
    start = cycle;
    while (busy[1] && cycle - start < 200) @(posedge clk);
    $display("MEASURED %s: function 1 busy for %0d cycles after the held answer",
             link ? "link down" : "function reset", cycle - start);
    check(!busy[1], "parked writes keep function 1 busy");
    wait_cycles(50);
    check(held_write.ended && held_write.failed, "held write not failed");
    foreach (parked[i]) check(parked[i].ended && parked[i].failed, "parked write not failed");
    if (link) set_link(1'b1);
    else set_reset(1, 1'b0);
    drain(20000);
    if (!link) foreach (others[i]) check(!others[i].failed, "a write of another function failed");
    random_traffic(100, 50);
    drain(40000);
  endtask

  // Enough misses from writes and reads mixed to keep 32 translations open, with
  // more waiting behind them, while W and untranslated traffic go on
  task automatic test_outstanding();
    dma_req misses[$], plain;
    int unsigned open_lookups;
    ats_enable = 64'h0E;
    for (int n = 0; n < 72; n++) begin
      int unsigned func = 1 + n % 3;
      dma_req req;
      held[key_of(func, page_of(func, 100 + n))] = 1'b1;
      if (n % 2 == 0) req = write_of(func, n % 6, n % 8, 1'b0, page_of(func, 100 + n), 256);
      else req = new_read(func, 8'(n % 6), page_of(func, 100 + n), 0, 2);
      misses.push_back(req);
      issue(req);
    end
    plain = write_of(0, 7, 0, 1'b0, page_of(0, 0), 1024);
    issue(plain);
    wait_cycles(600);
    open_lookups = lookup_owner[0].size() + lookup_owner[1].size();
    $display("MEASURED outstanding lookups: %0d writes, %0d reads", lookup_owner[0].size(),
             lookup_owner[1].size());
    check(lookup_owner[0].size() == 32 && lookup_owner[1].size() == 32,
          $sformatf("%0d lookups outstanding, expected 32 writes and 32 reads", open_lookups));
    check(lookup_expect[0].size() == 4, "write misses beyond the 32 lookup ids not waiting");
    check(open_lookups >= 32, "fewer than 32 translations outstanding");
    check(all_beats_taken() && plain.ended, "W or an untranslated write held by the misses");
    held.delete();
    drain(40000);
  endtask

  task automatic wait_lookups_out(int unsigned count, int unsigned limit);
    int unsigned start = cycle;
    while (lookup_owner[0].size() < count && cycle - start < limit) @(posedge clk);
    check(lookup_owner[0].size() == count, $sformatf("%0d write lookups out, expected %0d",
                                                     lookup_owner[0].size(), count));
  endtask

  // A write of a function in reset that waits for a lookup id behind 32 misses
  // of other functions does not keep its function busy and fails later
  task automatic test_reset_write_behind();
    dma_req victim, untranslated;
    ats_enable = 64'h0E;
    for (int n = 0; n < 32; n++) begin
      int unsigned func = 2 + n % 2;
      held[key_of(func, page_of(func, 100 + n))] = 1'b1;
      issue(write_of(func, n % 4, 0, 1'b0, page_of(func, 100 + n), 128));
    end
    // Lookups are made in any order, so the victim comes only once the ids are out
    wait_lookups_out(32, 500);
    victim = write_of(1, 5, 0, 1'b0, page_of(1, 0), 256);
    issue(victim);
    untranslated = write_of(0, 6, 0, 1'b0, page_of(0, 0), 256);
    issue(untranslated);
    wait_cycles(200);
    check(lookup_owner[0].size() == 32 && !victim.looked, "the write of function 1 got a lookup id");
    check(busy[1], "function 1 not busy with its write waiting");
    check(untranslated.ended, "an untranslated write waited behind the misses");
    set_reset(1, 1'b1);
    wait_cycles(10);
    check(!busy[1], "a write waiting for a lookup id keeps its reset busy");
    set_reset(1, 1'b0);
    wait_cycles(20);
    held.delete();
    drain(40000);
    check(victim.ended && victim.failed, "the write met by the reset did not fail");
  endtask

  // A write of VF 3 waits for a lookup id behind 32 misses of VFs 2 and 4 (16
  // each, their limit) that are not answered, and a reset of VF 3 must not wait
  // for them
  task automatic test_reset_write_behind_vf();
    dma_req victim;
    int unsigned start;
    ats_enable = 64'h1C;
    for (int n = 0; n < 32; n++) begin
      int unsigned func = n % 2 == 0 ? 2 : 4;
      held[key_of(func, page_of(func, 200 + n))] = 1'b1;
      issue(write_of(func, n % 4, 0, 1'b0, page_of(func, 200 + n), 128));
    end
    wait_lookups_out(32, 500);
    victim = write_of(3, 5, 0, 1'b0, page_of(3, 0), 256);
    issue(victim);
    wait_cycles(200);
    check(lookup_owner[0].size() == 32 && !victim.looked, "the write of VF 3 got a lookup id");
    check(busy[3], "VF 3 not busy with its write waiting");

    set_reset(3, 1'b1);
    start = cycle;
    while (busy[3] && cycle - start < 512) @(posedge clk);
    $display("MEASURED VF 3 busy for %0d cycles into its reset", cycle - start);
    check(!busy[3], "a write waiting for a lookup id keeps its reset busy");
    set_reset(3, 1'b0);
    wait_cycles(20);

    held.delete();
    drain(40000);
    check(victim.ended && victim.failed, "the write met by the reset did not fail");
  endtask

  // An AW of function 1 taken before its reset waits in the intake register,
  // held either by function 1's own 64 entries (misses not answered) or by the
  // parking room that misses of functions 2 and 3 hold. Nothing of function 1 has
  // started to leave, so its reset must not wait for the bridge. The intake AW
  // fails when it gets its entry, also after the reset has ended, and the write
  // of function 4 behind it on AW passes.
  task automatic test_reset_intake(bit others);
    dma_req parked[$], extra, behind;
    int unsigned start;
    string holder = others ? "room held by functions 2 and 3" : "own entry limit";
    steady_handshakes();
    if (others) begin
      // 1 KB writes reserve two blocks each, and room runs out past 120 reserved
      ats_enable = 64'h0C;
      for (int n = 0; n < (ParkBlocks - 8) / 2 + 1; n++) begin
        int unsigned func = 2 + n % 2;
        held[key_of(func, page_of(func, n))] = 1'b1;
        parked.push_back(write_of(func, n % 4, 0, 1'b0, page_of(func, n), 1024));
        issue(parked[$]);
      end
      wait_cycles(700);
      check(all_beats_taken(), "W held by the parked writes");
      foreach (parked[i]) check(!parked[i].ended, "a parked write ended before its translation");
    end else begin
      fill_own_entries(parked, FuncEntryLimit);
    end

    extra = write_of(1, 9, 0, 1'b0, page_of(1, 40), 256);
    behind = write_of(4, 9, 0, 1'b0, page_of(4, 1), 128);
    issue(extra);
    issue(behind);
    wait_cycles(100);
    check(extra.accept_cycle != 0 && !extra.ended && awvalid && aw_current == behind,
          "the AW of function 1 is not waiting in the intake register");
    check(busy[1], "function 1 not busy with its AW waiting");

    set_reset(1, 1'b1);
    start = cycle;
    while (busy[1] && cycle - start < 4 * ResetQuietBound) @(posedge clk);
    $display("MEASURED function 1 busy for %0d cycles into its reset with an AW in the intake (%s)",
             cycle - start, holder);
    check(!busy[1] && cycle - start <= ResetQuietBound, $sformatf(
          "an AW waiting in the intake register kept function 1 busy for %0d cycles of its reset",
          cycle - start));
    check(!extra.ended && !behind.ended, "the AW in the intake register moved before room was freed");

    set_reset(1, 1'b0);
    wait_cycles(20);
    check(!extra.ended, "the AW in the intake register moved before room was freed");
    held.delete();
    drain(40000);
    check(extra.ended && extra.failed, "the AW met by the reset in the intake register did not fail");
    check(behind.ended && !behind.failed, "the write behind the intake register failed");
    foreach (parked[i]) begin
      check(parked[i].ended && parked[i].failed == (parked[i].func == 1),
            $sformatf("parked write %0d of function %0d: failed %0d", parked[i].seq,
                      parked[i].func, parked[i].failed));
    end
  endtask

  // Function 1 fills its 64 entries with writes held by a miss, so that its
  // next AW waits in the intake register
  task automatic fill_own_entries(ref dma_req parked[$], input int unsigned count);
    ats_enable = 64'h02;
    held[key_of(1, page_of(1, 0))] = 1'b1;
    for (int n = 0; n < count; n++) begin
      parked.push_back(write_of(1, n % 8, n % 8, n % 5 == 0, page_of(1, 0), 128));
      issue(parked[$]);
    end
    wait_cycles(700);
    check(all_beats_taken(), "W held by the parked writes");
    foreach (parked[i]) check(!parked[i].ended, "a parked write ended before its translation");
  endtask

  // One AW of function 1 at a reset edge. With raise clear the reset runs first
  // and its last cycle is the AW's acceptance cycle. With raise set the reset
  // starts delay cycles after the AW is offered, so with delay 0 its first cycle
  // is the acceptance cycle, and with delay 1 the AW was accepted the cycle
  // before and takes its entry in the reset's first cycle. With waiting set the
  // function holds its 64 entries and the AW gets its entry only after the reset.
  // The write must fail with nothing queued in every case.
  task automatic reset_edge_case(bit raise, int unsigned delay, int unsigned length, bit waiting);
    dma_req parked[$], target, behind, after;
    string name = $sformatf("%s reset of %0d cycles, delay %0d, %s", raise ? "short" : "ending",
                            length, delay, waiting ? "at the entry limit" : "entry free");
    if (waiting) fill_own_entries(parked, FuncEntryLimit);
    else ats_enable = '0;
    edge_func = 1;
    if (!raise) begin
      edge_hold = 1'b1;
      wait_cycles(10);
    end
    while (awvalid || aw_queue.size() != 0) @(posedge clk);
    wait_cycles(2);
    check(awready, "the intake register is not empty");

    target = write_of(1, 9, 0, 1'b0, page_of(1, 40), 256);
    behind = write_of(4, 9, 0, 1'b0, page_of(4, 1), 128);
    edge_raise = raise;
    edge_delay = delay;
    edge_cycles = length;
    edge_done = 1'b0;
    edge_aw = target;
    issue(target);
    issue(behind);
    while (!edge_done || target.accept_cycle == 0) @(posedge clk);
    edge_aw = null;
    // The model leaves a write met after acceptance open either way, and the
    // checks below hold it to failing
    target.may_fail = 1'b1;
    foreach (parked[i]) parked[i].may_fail = 1'b1;
    if (raise) begin
      check(target.accept_cycle + delay == edge_raised_cycle + 1, $sformatf(
            "%s: AW taken in cycle %0d, reset from cycle %0d", name, target.accept_cycle,
            edge_raised_cycle + 1));
    end
    check(target.blocked_at_accept == (delay == 0), $sformatf(
          "%s: the AW was not accepted where the reset edge was placed", name));

    if (waiting) begin
      wait_cycles(30);
      check(!edge_reset[1] && !target.ended && awvalid && aw_current == behind, $sformatf(
            "%s: the AW is not waiting in the intake register after the reset", name));
      held.delete();
    end
    drain(40000);
    check(target.ended && target.failed && target.tlps_seen == 0, $sformatf(
          "%s: the AW met by the reset left with %0d TLPs and BRESP OKAY", name, target.tlps_seen));
    check(behind.ended && !behind.failed, $sformatf("%s: the write behind failed", name));
    foreach (parked[i]) begin
      check(parked[i].ended && parked[i].failed, $sformatf(
            "%s: parked write %0d did not fail", name, parked[i].seq));
    end

    after = write_of(1, 9, 0, 1'b0, page_of(1, 41), 256);
    issue(after);
    drain(20000);
    check(after.ended && !after.failed, $sformatf("%s: a write after the reset failed", name));
  endtask

  // AWs of function 1 accepted in the last cycle of its reset
  task automatic test_reset_edge_last();
    steady_handshakes();
    reset_edge_case(1'b0, 0, 0, 1'b1);
    reset_edge_case(1'b0, 0, 0, 1'b0);
  endtask

  // AWs of function 1 met by short resets at their acceptance or their entry take
  task automatic test_reset_edge_first();
    steady_handshakes();
    reset_edge_case(1'b1, 0, 3, 1'b1);
    for (int length = 1; length <= 4; length++) reset_edge_case(1'b1, 0, length, 1'b0);
    for (int length = 1; length <= 2; length++) reset_edge_case(1'b1, 1, length, 1'b0);
  endtask

  // Function 1 is one write below its entry limit, or 8 blocks below its block
  // limit, and two AWs of it come in consecutive cycles. The first takes the
  // last room, so the second must wait in the intake register, holding AW, until
  // a write of function 1 is freed.
  task automatic test_limit_pair(bit blocks);
    dma_req parked[$], first, second, behind;
    int unsigned held_blocks = 0, first_end = '1;
    string kind = blocks ? "block" : "entry";
    ats_enable = 64'h02;
    steady_handshakes();
    held[key_of(1, page_of(1, 0))] = 1'b1;
    if (blocks) begin
      for (int n = 0; n < 8; n++) parked.push_back(write_of(1, n % 4, 0, 1'b0, page_of(1, 0), 4096));
      parked.push_back(write_of(1, 4, 0, 1'b0, page_of(1, 0), 128));
      first = write_of(1, 5, 0, 1'b0, page_of(1, 0), 4096);
      second = write_of(1, 6, 0, 1'b0, page_of(1, 0), 4096);
    end else begin
      for (int n = 0; n < FuncEntryLimit - 1; n++) begin
        parked.push_back(write_of(1, n % 8, n % 8, n % 5 == 0, page_of(1, 0), 128));
      end
      first = write_of(1, 5, 0, 1'b0, page_of(1, 0), 128);
      second = write_of(1, 6, 0, 1'b0, page_of(1, 0), 128);
    end
    foreach (parked[i]) begin
      issue(parked[i]);
      held_blocks += (parked[i].beats + BlockBeats - 1) / BlockBeats;
    end
    wait_cycles(700);
    check(all_beats_taken(), "W held by the parked writes");
    foreach (parked[i]) check(!parked[i].ended, "a parked write ended before its translation");

    // With the first AW in, the second goes over the limit
    held_blocks += (first.beats + BlockBeats - 1) / BlockBeats;
    if (blocks) begin
      check(held_blocks + (second.beats + BlockBeats - 1) / BlockBeats > FuncBlockLimit &&
                held_blocks <= FuncBlockLimit, "the setup does not reach the block limit");
    end else begin
      check(parked.size() + 1 == FuncEntryLimit, "the setup does not reach the entry limit");
    end

    behind = write_of(4, 7, 0, 1'b0, page_of(4, 1), 128);
    issue(first);
    issue(second);
    issue(behind);
    wait_cycles(100);
    check(first.accept_cycle != 0 && second.accept_cycle == first.accept_cycle + 1, $sformatf(
          "%s limit: AWs taken in cycles %0d and %0d, not consecutive", kind, first.accept_cycle,
          second.accept_cycle));
    check(awvalid && aw_current == behind && behind.accept_cycle == 0, $sformatf(
          "%s limit: the second AW did not wait in the intake register", kind));
    held.delete();
    drain(40000);
    // Entries come back after the B, and blocks as the parked lines are read out,
    // which can only follow the first answer for function 1
    foreach (parked[i]) begin
      int unsigned freed = blocks ? parked[i].result_cycle : parked[i].end_cycle;
      if (freed < first_end) first_end = freed;
    end
    check(behind.accept_cycle > first_end, $sformatf(
          "%s limit: AW moved on in cycle %0d, before function 1 could free room in %0d",
          kind, behind.accept_cycle, first_end));
    foreach (parked[i]) check(parked[i].ended && !parked[i].failed, "a parked write failed");
    check(first.ended && !first.failed && second.ended && !second.failed &&
              behind.ended && !behind.failed, "writes held at the limit did not finish");
  endtask

  // Strict writes of one function to one address, mixed with writes of two other
  // functions and unsupported bursts on the same AWIDs, while the write port and
  // B are held. The pick FIFO fills and the arbiters grant with no room for
  // hundreds of cycles. Every strict write must leave in AW order, which the data
  // at the one address shows, and every AWID must get its B responses in AW order.
  int unsigned grants_without_room = 0, b_grants_held = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_write.u_table.u_pick.pick_any && !u_dut.u_write.u_table.u_pick.pick_read)
      grants_without_room++;
    if (rst_n && u_dut.u_write.u_table.u_retire.b_any && u_dut.u_write.u_table.u_retire.b_valid_q &&
        !bready)
      b_grants_held++;
  end

  task automatic test_pick_full_order();
    ats_enable = '0;
    aw_gap = 0;
    w_gap = 0;
    line_ready_percent = 0;
    hdr_ready_percent = 0;
    b_stall = 100;
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 40; n++) begin
        int unsigned func = n % 3 == 2 ? 3 + n % 2 : 1;
        dma_req w = write_of(func, n % 4, 0, 1'b0, page_of(func, 0), 128);
        if (n % 7 == 3) w.burst = 2'b00;
        issue(w);
      end
      wait_cycles(300);
      line_ready_percent = 30;
      hdr_ready_percent = 30;
      wait_cycles(400);
      b_stall = 60;
      wait_cycles(200);
      line_ready_percent = 0;
      hdr_ready_percent = 0;
      b_stall = 100;
    end
    line_ready_percent = 80;
    hdr_ready_percent = 80;
    b_stall = 10;
    drain(40000);
    $display("MEASURED %0d pick grants without FIFO room, %0d B grants with the B register held",
             grants_without_room, b_grants_held);
    check(grants_without_room > 100 && b_grants_held > 100,
          "the pick FIFO or the B register was not held full under grants");
  endtask

  // Function 1 holds 64 entries and function 4 the other 64, each behind a miss
  // of its own with strict unsupported bursts after it, so the table is full.
  // A strict AW of function 4 waits in the intake register while the link goes
  // down and up. It gets its entry only in the new link session and must fail.
  task automatic test_intake_link_full();
    dma_req parked[$], waiting, behind, after;
    ats_enable = 64'h12;
    steady_handshakes();
    for (int f = 1; f <= 4; f += 3) begin
      held[key_of(f, page_of(f, 0))] = 1'b1;
      parked.push_back(write_of(f, f, 0, 1'b0, page_of(f, 0), 128));
      issue(parked[$]);
      for (int n = 1; n < FuncEntryLimit; n++) begin
        dma_req w = write_of(f, f, 0, 1'b0, page_of(f, 1), 128);
        w.burst = 2'b00;
        parked.push_back(w);
        issue(w);
      end
    end
    wait_cycles(700);
    check(all_beats_taken(), "W held by the parked writes");
    foreach (parked[i]) check(!parked[i].ended, "a write of the full table ended");
    check(parked.size() == TableEntries, "the setup does not fill the table");

    waiting = write_of(4, 4, 0, 1'b0, page_of(4, 2), 256);
    behind = write_of(5, 9, 0, 1'b0, page_of(5, 1), 128);
    issue(waiting);
    issue(behind);
    wait_cycles(100);
    check(waiting.accept_cycle != 0 && !waiting.ended && awvalid && aw_current == behind,
          "the AW of function 4 is not waiting in the intake register");

    set_link(1'b0);
    wait_cycles(10);
    set_link(1'b1);
    wait_cycles(20);
    check(!waiting.ended && awvalid && aw_current == behind,
          "the AW left the intake register before room was freed");
    held.delete();
    drain(40000);
    check(waiting.ended && waiting.failed && waiting.tlps_seen == 0,
          "the AW that waited in the intake register through the link down did not fail");
    foreach (parked[i]) check(parked[i].ended && parked[i].failed, "a parked write did not fail");
    check(behind.ended && !behind.failed, "the write accepted after link up failed");

    after = write_of(4, 4, 0, 1'b0, page_of(4, 3), 256);
    issue(after);
    drain(20000);
    check(after.ended && !after.failed, "a write issued after link up failed");
  endtask

  // A write parked with a translation from before a link down, behind a strict
  // miss of its function and VC that is answered only after link up
  task automatic test_link_stale();
    dma_req held_write, parked, later;
    longint unsigned held_key;
    ats_enable = 64'h02;
    held_key = key_of(1, page_of(1, 0));
    held[held_key] = 1'b1;
    cached[key_of(1, page_of(1, 1))] = 1'b1;
    held_write = write_of(1, 1, 0, 1'b0, page_of(1, 0), 256);
    parked = write_of(1, 2, 0, 1'b0, page_of(1, 1), 256);
    issue(held_write);
    issue(parked);
    wait_cycles(100);
    check(all_beats_taken(), "W held by the parked write");
    check(!parked.ended, "the parked write passed the strict miss");

    set_link(1'b0);
    wait_cycles(10);
    set_link(1'b1);
    wait_cycles(10);
    held.delete(held_key);
    drain(20000);
    check(held_write.ended && held_write.failed, "the write waiting through the link down did not fail");
    check(parked.ended && parked.failed, "a write parked across a link down left after link up");

    later = write_of(1, 3, 0, 1'b0, page_of(1, 1), 256);
    issue(later);
    drain(20000);
    check(later.ended && !later.failed, "a write issued after link up failed");
  endtask

  // Short writes of three functions on two AWIDs wrap the write table several
  // times while a miss holds some of them, so order pointers name freed and
  // reused entries
  task automatic test_table_wrap();
    dma_req held_write;
    longint unsigned held_key;
    ats_enable = 64'h02;
    held_key = key_of(1, page_of(1, 0));
    held[held_key] = 1'b1;
    held_write = write_of(1, 0, 0, 1'b0, page_of(1, 0), 128);
    issue(held_write);
    for (int n = 0; n < 200; n++) begin
      issue(write_of(n % 3 == 1 ? 0 : n % 3, n % 2, n % 2, n % 5 == 0, page_of(0, n % 8), 64));
    end
    wait_cycles(300);
    check(!held_write.ended, "the held write ended before its answer");
    held.delete(held_key);
    for (int n = 0; n < 300; n++) begin
      int unsigned func = n % 3;
      if (func == 1) cached[key_of(1, page_of(1, n % 4))] = 1'b1;
      issue(write_of(func, n % 2, n % 2, n % 7 == 0, page_of(func, n % 4), 64 + 64 * (n % 3)));
    end
    drain(40000);
    check(held_write.ended && !held_write.failed, "the held write failed");
  endtask

  // A read of a function behind another function's miss on its ARID is sent at
  // once. A read that arrives during its function's reset takes a failed tag in
  // acceptance order and does not keep the function busy.
  task automatic test_reset_read_behind();
    dma_req held_read, victim, arrival;
    longint unsigned held_key;
    ats_enable = 64'h04;
    held_key = key_of(2, page_of(2, 0));
    held[held_key] = 1'b1;
    held_read = new_read(2, 8'd3, page_of(2, 0), 0, 2);
    issue(held_read);
    wait_cycles(20);
    victim = new_read(1, 8'd3, page_of(1, 0), 0, 2);
    issue(victim);
    wait_cycles(40);
    check(victim.ended && !victim.failed, "a read waited behind another function's miss");
    set_reset(1, 1'b1);
    arrival = new_read(1, 8'd3, page_of(1, 1), 0, 1);
    issue(arrival);
    wait_cycles(30);
    check(!busy[1], "a read that arrived during the reset keeps function 1 busy");
    check(arrival.ended && arrival.failed, "a read that arrived during the reset did not fail");
    set_reset(1, 1'b0);
    wait_cycles(20);
    held.delete(held_key);
    drain(20000);
    check(!held_read.failed, "the held read failed");
  endtask

  // Faults, unsupported bursts and broken strobes
  task automatic test_faults();
    dma_req req;
    ats_enable = 64'h06;
    for (int n = 0; n < 6; n++) begin
      longint unsigned page = page_of(1 + n % 2, 40 + n);
      page_table[key_of(1 + n % 2, page)] = '{fault: n < 2, read_ok: n != 2, write_ok: n != 3,
                                            xl_page: 64'h0009_0000_0000_0000 | page};
      issue(new_write(1 + n % 2, 8'(n), page, 64 * n, 700));
      issue(new_read(1 + n % 2, 8'(n), page, 128 * n, 3));
    end
    req = new_write(3, 8'd9, page_of(3, 0), 0, 256);
    req.burst = 2'b00;
    issue(req);
    req = new_read(3, 8'd9, page_of(3, 0), 0, 2);
    req.burst = 2'b10;
    issue(req);
    req = new_read(3, 8'd9, page_of(3, 0), 0, 2);
    req.size = 3'd5;
    issue(req);
    req = new_read(1, 8'd9, page_of(1, 60), 3968, 2);
    issue(req);
    // Broken strobes: inside an open TLP, at a 512-byte cut, and on a translated write
    for (int n = 0; n < 3; n++) begin
      int unsigned beat = (n == 0) ? 2 : (n == 1) ? 4 : 1;
      req = new_write(n == 2 ? 1 : 3, 8'(10 + n), page_of(n == 2 ? 1 : 3, 1 + n), 0, 1024);
      req.break_beat = beat;
      req.strb[beat] = {{64{1'b1}}, {32{1'b0}}, {32{1'b1}}};
      issue(req);
    end
    req = new_write(1, 8'd13, page_of(1, 7), 0, 1024);
    req.break_beat = 4;
    req.strb[4] = {{64{1'b1}}, {32{1'b0}}, {32{1'b1}}};
    issue(req);
    drain(40000);
  endtask

  // Translated writes whose strobes break exactly at a 512-byte cut, against
  // breaks elsewhere, unbroken writes that end one line past a cut, and the same
  // shapes untranslated. W has gaps, so the beat after a cut often comes late.
  task automatic test_strobe_cut();
    ats_enable = 64'h0E;
    w_gap = 30;
    for (int n = 0; n < 300; n++) begin
      dma_req req;
      int unsigned func = $urandom % 4;
      int unsigned start_line = $urandom % 8;
      int unsigned first_cut = (start_line / 4 + 1) * 4;
      int unsigned end_line = first_cut + $urandom % 9;
      int unsigned head = chance(30) ? $urandom % LINE_BYTES : 0;
      int unsigned tail = chance(30) ? 1 + $urandom % LINE_BYTES : LINE_BYTES;
      int unsigned offset = start_line * LINE_BYTES + head;
      int unsigned kind = $urandom % 100;
      req = new_write(func, 8'($urandom % 4), page_of(func, $urandom % 6), offset,
                      end_line * LINE_BYTES + tail - offset);
      if (kind < 70) begin
        // A cut inside the burst, the first or a later one
        int unsigned cut = first_cut + 4 * ($urandom % ((end_line - first_cut) / 4 + 1));
        req.break_beat = int'(cut - start_line);
      end else if (kind < 85) begin
        req.break_beat = int'($urandom % req.beats);
      end
      if (req.break_beat >= 0) begin
        req.strb[req.break_beat] = {{64{1'b1}}, {32{1'b0}}, {32{1'b1}}};
      end
      issue(req);
      if (chance(10)) atc_epoch = atc_epoch + 1'b1;
      if (aw_queue.size() > 16) wait_cycles(20);
    end
    drain(100000);
  endtask

  // Function reset during a held read, during a split and during a held write
  task automatic test_func_reset();
    dma_req held_read, long_read, held_write, other[$];
    longint unsigned read_key, write_key;
    ats_enable = 64'h06;
    reset_answers_fail = 1'b0;
    tag_percent = 10;
    read_key = key_of(1, page_of(1, 0));
    write_key = key_of(1, page_of(1, 2));
    held[read_key] = 1'b1;
    held[write_key] = 1'b1;
    // A 4 KB read of function 2, split slowly, is cut by the reset
    long_read = new_read(2, 8'd6, page_of(2, 0), 0, 32);
    issue(long_read);
    issue(new_read(2, 8'd6, page_of(2, 1), 0, 32));
    held_read = new_read(1, 8'd3, page_of(1, 0), 0, 2);
    issue(held_read);
    held_write = new_write(1, 8'd1, page_of(1, 2), 0, 512);
    issue(held_write);
    for (int n = 0; n < 8; n++) begin
      dma_req r = new_read(3, 8'(4 + n % 2), page_of(3, n), 0, 4);
      other.push_back(r);
      issue(r);
    end
    while (!(long_read.started && long_read.piece_tag.size() > 4)) @(posedge clk);
    check(!long_read.ended, "read ended before the reset could cut it");
    set_reset(2, 1'b1);
    set_reset(1, 1'b1);
    tag_percent = 80;
    wait_cycles(200);
    check(held_read.ended && held_read.failed, "held read of a reset function not failed at once");
    check(long_read.ended && long_read.failed, "read split during the reset did not fail");
    // The late answers are ok, so both translations must be given back
    held.delete(read_key);
    held.delete(write_key);
    wait_cycles(600);
    check(held_write.ended && held_write.failed, "held write of a reset function not failed");
    set_reset(1, 1'b0);
    set_reset(2, 1'b0);
    foreach (other[i]) check(!other[i].failed, "a read of another function failed");
    // Traffic right after the reset ends
    random_traffic(100, 50);
    drain(40000);
  endtask

  // VC 0 sits at its line limit, as when the peer holds its posted credits. VF 4
  // resets with parked writes of VC 0 that can no longer leave, and each must get
  // SLVERR within the reset's bound while writes of function 2 on VC 0 stay
  // parked and VC 1 keeps moving.
  task automatic test_reset_closed_vc();
    dma_req victims[$], held_others[$], open_vc[$];
    int unsigned start, worst = 0;
    bit all_answered;
    ats_enable = '0;
    wr_queued[0] = 10'(VcLineLimit);

    for (int n = 0; n < 32; n++) begin
      int unsigned bytes = n % 4 == 3 ? 2048 : 128 << (n % 4);
      victims.push_back(write_of(4, n % 8, n % 4, n % 5 == 0, page_of(4, n), bytes));
      issue(victims[$]);
    end
    for (int n = 0; n < 4; n++) begin
      held_others.push_back(write_of(2, 10 + n % 2, n % 4, 1'b0, page_of(2, n), 512));
      issue(held_others[$]);
      open_vc.push_back(write_of(5, 12 + n % 2, 4 + n % 4, 1'b0, page_of(5, n), 512));
      issue(open_vc[$]);
    end

    start = cycle;
    while (!all_beats_taken() && cycle - start < 2000) @(posedge clk);
    wait_cycles(100);
    check(all_beats_taken(), "W held with VC 0 closed");
    foreach (victims[i]) check(!victims[i].ended, "a write of VF 4 left through a closed VC");
    foreach (held_others[i]) check(!held_others[i].ended, "a write of function 2 left through a closed VC");
    foreach (open_vc[i]) check(open_vc[i].ended && !open_vc[i].failed, "a write of VC 1 waited on VC 0");
    check(busy[4], "VF 4 not busy with its writes parked");

    set_reset(4, 1'b1);
    start = cycle;
    while (busy[4] && cycle - start < 4 * ResetQuietBound) @(posedge clk);
    $display("MEASURED VF 4 busy for %0d cycles into its reset with VC 0 closed", cycle - start);
    check(!busy[4] && cycle - start <= ResetQuietBound, $sformatf(
          "VF 4 busy for %0d cycles of its reset with VC 0 closed", cycle - start));

    do begin
      @(posedge clk);
      all_answered = 1'b1;
      foreach (victims[i]) if (!victims[i].ended) all_answered = 1'b0;
      check(!busy[4], "VF 4 busy again during its reset");
    end while (!all_answered && cycle - start < ResetEndBound);
    foreach (victims[i]) begin
      check(victims[i].ended && victims[i].failed, $sformatf(
            "write %0d of VF 4 on closed VC 0 not answered SLVERR within %0d cycles of the reset",
            victims[i].seq, ResetEndBound));
      if (victims[i].ended && victims[i].end_cycle - start > worst) worst = victims[i].end_cycle - start;
    end
    $display("MEASURED SLVERR for %0d writes of VF 4 on closed VC 0 within %0d cycles of its reset",
             victims.size(), worst);
    foreach (held_others[i]) check(!held_others[i].ended, "a write of function 2 left through a closed VC");

    set_reset(4, 1'b0);
    wr_queued[0] = '0;
    drain(40000);
    foreach (held_others[i]) check(!held_others[i].failed, "a write of function 2 failed");
    random_traffic(100, 50);
    drain(40000);
  endtask

  // Queue model for the pick's VC gate. Each header adds its lines to the count of
  // its VC, and the count drains at drain_percent lines a cycle, VC 0 first.
  bit queue_model = 1'b0;
  int unsigned drain_percent = 40;
  int unsigned model_queued[2] = '{0, 0};
  bit counting = 1'b0;
  int unsigned lines_by_func[int unsigned];
  int unsigned lines_counted = 0;

  always @(posedge clk) begin
    if (rst_n && queue_model) begin
      if (hdr_valid && hdr_ready) begin
        model_queued[hdr.hdr.vc] += int'(tlp_num_lines(hdr.hdr));
        if (counting) begin
          if (!lines_by_func.exists(32'(hdr.func))) lines_by_func[32'(hdr.func)] = 0;
          lines_by_func[32'(hdr.func)] += int'(tlp_num_lines(hdr.hdr));
          lines_counted += int'(tlp_num_lines(hdr.hdr));
        end
      end
      if (chance(drain_percent)) begin
        if (model_queued[0] > 0) model_queued[0]--;
        else if (model_queued[1] > 0) model_queued[1]--;
      end
      for (int vc = 0; vc < 2; vc++) begin
        wr_queued[vc] <= 10'(model_queued[vc] > 1023 ? 1023 : model_queued[vc]);
      end
    end
  end

  // One-beat writes of one function, offered one at a time while offering is set
  bit offering = 1'b0;
  dma_req offered[$];

  task automatic offer_writes(int unsigned func);
    for (int unsigned n = 0; offering; n++) begin
      dma_req w = write_of(func, func, 0, 1'b0, page_of(func, n % 8), 128);
      offered.push_back(w);
      issue(w);
      while (!w.ended) @(posedge clk);
      // Room for the entry to be freed before the next AW
      wait_cycles(4);
    end
  endtask

  // Functions 1 to 8 each park twelve strict 512-byte writes on VC 0 while VC 0 is
  // closed, one AW of each in turn, and VF 9 parks one write among their first ones. VF 9
  // is then reset, so that write fails at the pick and frees its entry, and VF 9 goes on
  // offering one-beat writes, one at a time, which take the lowest free entry and fail
  // too. The queue model then lets VC 0 drain at the link's pace. All eight functions
  // have writes waiting throughout, so in the first 64 writes each must queue its share
  // of the lines, less one write for where the count stops.
  task automatic test_reset_pick_share();
    localparam int unsigned Funcs = 8;
    localparam int unsigned Depth = 12;
    localparam int unsigned Target = 9;
    localparam int unsigned WriteLines = 4;
    localparam int unsigned CountedLines = 64 * WriteLines;
    dma_req parked;
    int unsigned start;
    int unsigned share;
    ats_enable = '0;
    steady_handshakes();
    wr_queued[0] = 10'(VcLineLimit);
    model_queued[0] = VcLineLimit;

    for (int unsigned n = 0; n < Depth; n++) begin
      for (int unsigned f = 1; f <= Funcs; f++) begin
        if (n == 0 && f == 5) begin
          parked = write_of(Target, Target, 0, 1'b0, page_of(Target, 8), 512);
          issue(parked);
        end
        issue(write_of(f, f, 0, 1'b0, page_of(f, n), 512));
      end
    end
    start = cycle;
    while (!all_beats_taken() && cycle - start < 2000) @(posedge clk);
    wait_cycles(20);
    foreach (writes[i]) check(!writes[i].ended, "a write left through closed VC 0");

    set_reset(Target, 1'b1);
    offering = 1'b1;
    fork
      offer_writes(Target);
    join_none
    wait_cycles(40);

    lines_by_func.delete();
    lines_counted = 0;
    counting = 1'b1;
    queue_model = 1'b1;
    start = cycle;
    while (lines_counted < CountedLines && cycle - start < 20000) @(posedge clk);
    counting = 1'b0;
    offering = 1'b0;

    share = lines_counted / Funcs;
    for (int unsigned f = 1; f <= Funcs; f++) begin
      int unsigned lines = lines_by_func.exists(f) ? lines_by_func[f] : 0;
      $display("function %0d: %0d lines of the first %0d queued during the reset of VF %0d", f,
               lines, lines_counted, Target);
      check(lines + WriteLines >= share, $sformatf(
            "function %0d queued %0d lines of %0d during the reset of VF %0d, share %0d", f, lines,
            lines_counted, Target, share));
    end
    $display("MEASURED %0d writes of VF %0d offered in its reset while %0d lines were counted",
             offered.size(), Target, lines_counted);
    check(lines_counted >= CountedLines && offered.size() >= 16, $sformatf(
          "%0d lines counted with %0d writes of VF %0d offered", lines_counted, offered.size(),
          Target));

    wait fork;
    // An update of the model may still land at this edge
    queue_model = 1'b0;
    @(posedge clk);
    wr_queued = '{10'd0, 10'd0};
    drain(40000);
    check(parked.failed, "the parked write of VF 9 succeeded after its reset");
    foreach (offered[i]) begin
      check(offered[i].failed, "a write of VF 9 offered during its reset succeeded");
    end
    set_reset(Target, 1'b0);
    random_traffic(100, 50);
    drain(40000);
  endtask

  // Writes that arrive during a reset fail even when the reset ends before their
  // first beat, and they do not keep the function busy meanwhile
  task automatic test_reset_arrivals();
    dma_req held_write, arrivals[$];
    longint unsigned held_key;
    ats_enable = 64'h04;
    held_key = key_of(2, page_of(2, 0));
    held[held_key] = 1'b1;
    held_write = new_write(2, 8'd2, page_of(2, 0), 0, 1024);
    issue(held_write);
    wait_cycles(100);
    set_reset(1, 1'b1);
    for (int n = 0; n < 4; n++) begin
      dma_req w = new_write(1, 8'(4 + n), page_of(1, n), 256 * n, 512);
      arrivals.push_back(w);
      issue(w);
    end
    while (aw_queue.size() != 0 || awvalid) @(posedge clk);
    wait_cycles(50);
    check(!busy[1], "writes that arrived during the reset keep function 1 busy");
    set_reset(1, 1'b0);
    held.delete(held_key);
    drain(20000);
    foreach (arrivals[i]) check(arrivals[i].failed, "a write that arrived during the reset succeeded");
    random_traffic(100, 50);
    drain(20000);
  endtask

  // Link down: held and new requests fail, held translations are given back
  task automatic test_link_down();
    dma_req held_read;
    longint unsigned read_key;
    ats_enable = 64'h0F;
    reset_answers_fail = 1'b0;
    random_traffic(200, 50);
    drain(40000);
    read_key = key_of(2, page_of(2, 5));
    held[read_key] = 1'b1;
    held_read = new_read(2, 8'd1, page_of(2, 5), 0, 4);
    issue(held_read);
    wait_cycles(100);
    set_link(1'b0);
    random_traffic(40, 50);
    wait_cycles(400);
    check(held_read.ended && held_read.failed, "held read not failed at link down");
    held.delete(read_key);
    drain(40000);
    foreach (writes[i]) begin
      if (writes[i].blocked_at_accept) check(writes[i].failed, "write accepted while down did not fail");
    end
    set_link(1'b1);
    random_traffic(200, 50);
    drain(40000);
  endtask

  // Link downs of one to eight cycles in a stream of writes. A write whose first
  // line had not been taken by the queues when the link went down must fail and
  // queue nothing, wherever it was in the bridge, even though the link is up
  // again long before its turn. The lines taken in the first cycle of the link
  // down were cut before it, so their write has started and is finished.
  task automatic test_write_link_blip();
    ats_enable = 64'hAA;
    hdr_ready_percent = 100;
    line_ready_percent = 100;
    for (int round = 0; round < 16; round++) begin
      dma_req barred[$];
      dma_req started[$];
      int unsigned headers_at_down;
      int unsigned headers_after;
      bit lines_open;
      fork
        random_traffic(40, 100);
      join_none
      wait_cycles(30 + 3 * round);

      @(posedge clk);
      link_up <= 1'b0;
      #1;
      foreach (writes[i]) begin
        if (!writes[i].ended && writes[i].tlps_seen == 0) barred.push_back(writes[i]);
      end
      headers_at_down = header_writes.size();
      mark_may_fail(-1);
      @(posedge clk);
      #1;
      headers_after = header_writes.size();
      lines_open = lines_seen.size() > 0;
      repeat (round % 8) @(posedge clk);
      link_up <= 1'b1;

      wait fork;
      drain(40000);
      for (int h = headers_at_down; h < headers_after; h++) started.push_back(header_writes[h]);
      if (lines_open && header_writes.size() > headers_after) begin
        started.push_back(header_writes[headers_after]);
      end
      foreach (barred[i]) begin
        if (barred[i] inside {started}) continue;
        check(barred[i].ended && barred[i].failed && barred[i].tlps_seen == 0, $sformatf(
              "round %0d: write %0d of function %0d had no line taken at the link down and queued %0d TLPs, failed %0d",
              round, barred[i].seq, barred[i].func, barred[i].tlps_seen, barred[i].failed));
      end
    end
  endtask

  // W acceptance with sinks always ready, untranslated and translated with hits
  task automatic measure_writes(int unsigned func, int unsigned bytes, int unsigned count);
    dma_req first;
    int unsigned beats, window;
    string kind;
    w_taken.delete();
    measuring = 1'b1;
    for (int n = 0; n < count; n++) begin
      dma_req w = new_write(func, 8'(n % 4), page_of(func, n % 4),
                            bytes == 4096 ? 0 : (n * 512) % 4096, bytes);
      if (n == 0) first = w;
      issue(w);
    end
    drain(20000);
    measuring = 1'b0;
    beats = w_taken.size();
    window = (beats == 0) ? 0 : w_taken[beats-1] - w_taken[0] + 1;
    kind = first.ats ? "translated" : "untranslated";
    $display("MEASURED W acceptance, %0d-byte writes of function %0d (%s): %0d beats in %0d cycles",
             bytes, func, kind, beats, window);
    check(beats == count * ((bytes + LINE_BYTES - 1) / LINE_BYTES) && window == beats, $sformatf(
          "W took %0d beats in %0d cycles, below one a cycle", beats, window));
  endtask

  // Read requests with a tag always offered: one 256-byte read split a cycle
  int unsigned tag_taken[$];

  always @(posedge clk) if (measuring && tag_alloc) tag_taken.push_back(cycle);

  task automatic measure_reads(int unsigned func, int unsigned count);
    int unsigned window;
    tag_taken.delete();
    measuring = 1'b1;
    for (int n = 0; n < count; n++) issue(new_read(func, 8'(n % 8), page_of(func, n % 4), 256 * (n % 16), 2));
    drain(20000);
    measuring = 1'b0;
    window = (tag_taken.size() == 0) ? 0 : tag_taken[tag_taken.size()-1] - tag_taken[0] + 1;
    $display("MEASURED read split, 256-byte reads of function %0d: %0d requests in %0d cycles",
             func, tag_taken.size(), window);
    check(tag_taken.size() == count && window == count, $sformatf(
          "%0d read requests took %0d cycles, below one a cycle", tag_taken.size(), window));
  endtask

`include "tb_fdl_dma_read_tests.svh"

  task automatic test_line_rate();
    ats_enable = 64'h02;
    aw_gap = 0;
    w_gap = 0;
    b_stall = 0;
    line_ready_percent = 100;
    hdr_ready_percent = 100;
    lookup_ready_percent = 100;
    hit_min = 3;
    hit_max = 3;
    miss_min = 3;
    miss_max = 3;
    measure_writes(0, 64, 256);
    measure_writes(0, 512, 64);
    measure_writes(0, 4096, 16);
    measure_writes(1, 512, 64);
    measure_writes(1, 4096, 16);
    ar_gap = 0;
    tag_percent = 100;
    rd_ready_percent = 100;
    measure_reads(0, 64);
    measure_reads(1, 64);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "dma_bridge";
    if (!$value$plusargs("test=%s", test)) test = "mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bar_cfg = '0;
    bar_cfg.bus_master = '1;
    foreach (releases_seen[e]) releases_seen[e] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test)
      "mixed": test_mixed();
      "held_arid": test_held_arid();
      "write_miss": test_write_miss();
      "park_full": test_park_full();
      "entry_limit": test_entry_limit();
      "lookup_limit": test_lookup_limit();
      "strict_behind_miss": test_strict_behind_miss();
      "epoch_parked": test_epoch_parked();
      "park_reset": test_park_reset(1'b0);
      "park_link_down": test_park_reset(1'b1);
      "outstanding": test_outstanding();
      "reset_read_behind": test_reset_read_behind();
      "reset_write_behind": test_reset_write_behind();
      "link_stale": test_link_stale();
      "reset_write_behind_vf": test_reset_write_behind_vf();
      "reset_intake": test_reset_intake(1'b0);
      "reset_intake_others": test_reset_intake(1'b1);
      "reset_edge_last": test_reset_edge_last();
      "reset_edge_first": test_reset_edge_first();
      "entry_limit_pair": test_limit_pair(1'b0);
      "block_limit_pair": test_limit_pair(1'b1);
      "pick_full_order": test_pick_full_order();
      "intake_link_full": test_intake_link_full();
      "table_wrap": test_table_wrap();
      "faults": test_faults();
      "strobe_cut": test_strobe_cut();
      "func_reset": test_func_reset();
      "reset_closed_vc": test_reset_closed_vc();
      "reset_pick_share": test_reset_pick_share();
      "reset_arrivals": test_reset_arrivals();
      "link_down": test_link_down();
      "line_rate": test_line_rate();
      "read_pass_miss": test_read_pass_miss();
      "read_limits": test_read_limits();
      "read_reset_waiting": test_read_reset_waiting(1'b0);
      "read_link_down_waiting": test_read_reset_waiting(1'b1);
      "read_ats_enable": test_read_ats_enable();
      "read_link_blip": test_read_link_blip();
      "write_link_blip": test_write_link_blip();
      "read_link_queued": test_read_link_queued();
      "read_link_twice": test_read_link_twice();
      "read_reset_port": test_read_reset_port();
      "read_marked_at_limit": test_read_marked_at_limit();
      "read_np_share": test_read_np_share();
      "read_np_reset_held": test_read_np_reset(0);
      "read_np_reset_other": test_read_np_reset(1);
      "read_np_link_down": test_read_np_reset(2);
      "read_np_stall": test_read_np_stall();
      "read_np_total": test_read_np_total();
      "read_np_reserve": test_read_np_reserve();
      default: check(0, $sformatf("unknown test %s", test));
    endcase
    final_checks();
    if (errors != 0) $fatal(1, "TEST FAILED: %s, %0d errors", test_name, errors);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
