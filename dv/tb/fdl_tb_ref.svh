// Transaction-level reference model of a back-to-back pair

class fdl_tb_page;
  fdl_tb_txn writers[$];
  fdl_tb_txn reader;
  // A read that ended with SLVERR while its AR may still be held on the far m_axi
  fdl_tb_txn ended_reader;
  bit retired;
endclass

class fdl_tb_txn_list;
  fdl_tb_txn items[$];

  // Landed writes can no longer be passed, so they are dropped from the front
  function void prune();
    while (items.size() > 0 && (items[0].landed || items[0].aborted)) void'(items.pop_front());
  endfunction
endclass

class fdl_tb_image;
  byte unsigned data[longint unsigned];
  bit unknown[longint unsigned];

  function bit get(longint unsigned addr, output byte unsigned value);
    if (unknown.exists(addr)) begin
      value = 0;
      return 0;
    end
    value = data.exists(addr) ? data[addr] : init_byte(addr);
    return 1;
  endfunction

  function void put(longint unsigned addr, byte unsigned value);
    data[addr] = value;
    if (unknown.exists(addr)) unknown.delete(addr);
  endfunction

  function void forget(longint unsigned addr);
    unknown[addr] = 1;
  endfunction
endclass

class fdl_tb_ref;
  fdl_tb_cfg_model cfg[2];
  fdl_tb_image image[2];
  fdl_tb_page pages[longint unsigned];
  longint unsigned pool[int][$];
  // Pages freed in the current time step, by pool key
  longint unsigned returning[int][$];
  longint unsigned returning_time = 0;
  fdl_tb_txn_list order_list[int];
  fdl_tb_txn_list func_list[int];
  fdl_tb_txn all_txns[$];
  fdl_tb_ats_host ats;
  fdl_tb_err_model err[2];

  // Headers seen on the wire, by sending side: memory requests by address,
  // completions with an error status and the last completion of each tag
  tlp_hdr_t req_hdr[2][longint unsigned];
  tlp_hdr_t bad_cpl_hdr[2][$];
  // Read requests whose far AR was accepted after a link down ended them, by
  // completer side. No completion may ever be sent for them.
  tlp_hdr_t abandoned[2][$];
  int unsigned late_ars;
  tlp_hdr_t last_cpl[2][int];
  // Completions seen on the wire, by sending side and by the requester, tag and generation
  // that they echo
  int unsigned cpl_count[2][longint unsigned];
  int unsigned cpl_total[2];

  // TC to VC as seen on the wire, learned and then held to
  int tc_vc[2][8];
  // Requests are expected to succeed only while this is set
  bit link_up[2];
  bit disrupted;
  // Functions whose reset is in progress, by side
  bit unsure[2][NUM_FUNCTIONS];
  // A request that must miss may end OKAY only after the host has answered its
  // translation. The agent gives each response to the oldest request of its ID, so a
  // later request's response sent ahead of the miss lands on the miss and fails here.
  bit answer_before_response;

  int unsigned writes_landed;
  int unsigned reads_checked;
  int unsigned bytes_checked;
  int unsigned slverr_seen;

  function new();
    for (int s = 0; s < 2; s++) begin
      cfg[s]   = new();
      image[s] = new();
      err[s]   = new();
      for (int t = 0; t < 8; t++) tc_vc[s][t] = -1;
    end
  endfunction

  // TC to VC map of each side (the register's reset value unless a test
  // changes it)
  logic [7:0] tc_vc_map[2] = '{8'hF0, 8'hF0};

  static function int order_key(int side, int func, int tc);
    return side * 4096 + func * 8 + tc;
  endfunction

  function fdl_tb_txn_list get_list(ref fdl_tb_txn_list lists[int], input int key);
    if (!lists.exists(key)) lists[key] = new();
    return lists[key];
  endfunction

  // Page pools of every enabled BAR of the target side
  function void build_pools(int target);
    int key;
    longint unsigned base;
    longint unsigned count;
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      if (!cfg[target].mem_enable(f)) continue;
      key = target * 64 + f;
      if (pool.exists(key)) continue;
      base  = cfg[target].bar_base(f) >> 12;
      count = longint'(1) << (cfg[target].bar_log2(f) - 12);
      for (longint unsigned p = 0; p < count; p++) begin
        pool[key].push_back(base + p);
        pages[base+p] = new();
      end
    end
  endfunction

  // A page freed at a clock edge joins its pool only after that time step, in page order.
  // Several processes free and take pages at the same edge, and the simulators run them
  // in different orders, so a page taken at once would give each simulator its own traffic.
  function void settle_pools();
    if (returning.size() == 0 || $time == returning_time) return;
    foreach (returning[key]) begin
      returning[key].sort();
      for (int i = 0; i < returning[key].size(); i++) pool[key].push_back(returning[key][i]);
    end
    returning.delete();
  endfunction

  function longint alloc_page(int target, int func, fdl_tb_rng rng);
    int key;
    int index;
    longint unsigned page;
    settle_pools();
    key = target * 64 + func;
    if (!pool.exists(key) || pool[key].size() == 0) return -1;
    index = rng.range(0, pool[key].size() - 1);
    page  = pool[key][index];
    pool[key].delete(index);
    return longint'(page);
  endfunction

  function int free_pages(int target, int func);
    int key;
    settle_pools();
    key = target * 64 + func;
    return pool.exists(key) ? pool[key].size() : 0;
  endfunction

  function void try_release(longint unsigned page_num, int target_side);
    fdl_tb_page page;
    int key;
    int func;
    page = pages[page_num];
    if (page.retired || page.writers.size() != 0 || page.reader != null) return;
    func = cfg[target_side].decode(page_num << 12);
    if (func < 0) return;
    key = target_side * 64 + func;
    settle_pools();
    for (int i = 0; i < pool[key].size(); i++) if (pool[key][i] == page_num) return;
    if (returning.exists(key)) begin
      for (int i = 0; i < returning[key].size(); i++) if (returning[key][i] == page_num) return;
    end
    returning[key].push_back(page_num);
    returning_time = $time;
  endfunction

  // A DMA request of a translated function is checked for link up only when its
  // translation is back, and that can be after the link has come up. Accepted while the
  // link is down, it may end either way, and it lands in full when it ends OKAY.
  function bit checked_after_translation(fdl_tb_txn txn);
    return txn.side == DEV && cfg[DEV].ats_enable[txn.func];
  endfunction

  // Returns the page of a request that was built but never registered
  function void unclaim(fdl_tb_txn txn);
    longint unsigned page_num;
    page_num = txn.addr >> 12;
    if (pages.exists(page_num)) try_release(page_num, 1 - txn.side);
  endfunction

  // Sets the target and the expected response, then claims the page
  function void register(fdl_tb_txn txn);
    fdl_tb_page page;
    bit legal;
    bit settled;
    longint unsigned page_num;
    txn.target_side = 1 - txn.side;
    txn.target_func = cfg[txn.target_side].decode(txn.addr);
    legal = txn.burst == AXI_BURST_INCR && !(txn.beats > 1 && txn.size != AXI_SIZE_FULL) &&
        ((txn.addr & 4095) + longint'(txn.nbytes) <= 4096) && strobes_contiguous(txn);
    // A requester whose reset is in progress may still be served until the design applies it
    settled = !unsure[txn.side][txn.func];
    txn.expect_slverr = txn.expect_slverr || !legal ||
        (settled && !cfg[txn.side].bus_master(txn.func));
    if (txn.side == DEV && cfg[DEV].ats_enable[txn.func]) translate(txn);
    if (!txn.is_write && txn.target_func < 0) txn.expect_slverr = 1;
    // A contained requester fails at once; a contained completer answers UR or drops
    if (err[txn.side].contained[txn.func]) txn.expect_slverr = 1;
    if (txn.target_func >= 0 && err[txn.target_side].contained[txn.target_func]) begin
      txn.target_dropped = 1;
      if (!txn.is_write) txn.expect_slverr = 1;
    end
    // Around a reset or link down the link state is not known to the cycle
    if (disrupted || unsure[txn.side][txn.func] ||
        (txn.target_func >= 0 && unsure[txn.target_side][txn.target_func])) begin
      txn.slverr_ok = 1;
      txn.landing_optional = 1;
    end else if (!link_up[txn.side]) begin
      if (checked_after_translation(txn)) txn.slverr_ok = 1;
      else txn.expect_slverr = 1;
    end
    if (txn.is_write) txn.far_init();
    all_txns.push_back(txn);
    page_num = txn.addr >> 12;
    if (!pages.exists(page_num)) pages[page_num] = new();
    page = pages[page_num];
    if (txn.is_write) begin
      if (!txn.expect_slverr && txn.target_func >= 0 && !txn.target_dropped)
        page.writers.push_back(txn);
    end else begin
      if (page.reader != null) tb_error($sformatf("two reads on page %0h", page_num));
      page.reader = txn;
    end
    if (txn.landing_optional) page.retired = 1;
    if (txn.alt_map != null) claim_alt(txn);
  endfunction

  // The page table decides the landing page and whether the request fails.
  // While a retired mapping of the page waits for its invalidation, either
  // mapping may be used.
  function void translate(fdl_tb_txn txn);
    fdl_tb_xlat_map entry;
    txn.translated = 1;
    entry = ats.lookup(txn.func, txn.axi_addr);
    txn.xmap = entry;
    if (ats.will_fail(txn.func, txn.axi_addr, txn.is_write)) txn.expect_slverr = 1;
    if (txn.expect_slverr || !ats.retired_maps.exists(txn.func)) return;

    // Built before a remap of its page, so it lands on either page
    if (entry != null && entry.translate(txn.axi_addr) != txn.addr) begin
      for (int m = 0; m < ats.retired_maps[txn.func].size(); m++) begin
        fdl_tb_xlat_map old;
        old = ats.retired_maps[txn.func][m];
        if (!old.holds(txn.axi_addr) || old.translate(txn.axi_addr) != txn.addr ||
            !ats.use_ok(old, longint'(cycle), 0))
          continue;
        txn.xmap = old;
        set_alt(txn, entry);
        return;
      end
      // Accepted after the invalidation completed, so only the new page is right
      txn.addr = entry.translate(txn.axi_addr);
      return;
    end
    if (txn.fresh_only) return;
    for (int m = 0; m < ats.retired_maps[txn.func].size(); m++) begin
      fdl_tb_xlat_map old;
      old = ats.retired_maps[txn.func][m];
      if (!old.holds(txn.axi_addr) || !ats.use_ok(old, longint'(cycle), 0)) continue;
      set_alt(txn, old);
    end
  endfunction

  function void set_alt(fdl_tb_txn txn, fdl_tb_xlat_map entry);
    txn.alt_map  = entry;
    txn.alt_addr = entry.translate(txn.axi_addr);
  endfunction

  // The second landing page holds the request too, and neither page is reused
  function void claim_alt(fdl_tb_txn txn);
    fdl_tb_page page;
    longint unsigned page_num;
    page_num = txn.alt_addr >> 12;
    if (!pages.exists(page_num)) pages[page_num] = new();
    page = pages[page_num];
    if (txn.is_write) begin
      if (!txn.expect_slverr && txn.target_func >= 0) page.writers.push_back(txn);
    end else if (page.reader == null) begin
      page.reader = txn;
    end
    page.retired = 1;
    pages[txn.addr>>12].retired = 1;
  endfunction

  // Requests in flight through a remapped entry may land on either page
  function void remap_inflight(fdl_tb_xlat_map old, fdl_tb_xlat_map moved);
    retire_page(old.translated >> 12);
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if (txn.xmap != old || !unfinished(txn)) continue;
      if (txn.alt_map != null) begin
        tb_error({"test remapped a page twice under one request: ", txn.describe()});
        continue;
      end
      set_alt(txn, moved);
      claim_alt(txn);
    end
  endfunction

  function bit unfinished(fdl_tb_txn txn);
    if (txn.aborted) return 0;
    if (!txn.resp_done) return 1;
    return txn.is_write && !txn.landed && !txn.landing_optional && !txn.expect_slverr;
  endfunction

  // Entries that no unfinished request holds with two landing pages
  function bit remap_safe(fdl_tb_xlat_map entry);
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if ((txn.xmap == entry || txn.alt_map == entry) && txn.alt_map != null && unfinished(txn))
        return 0;
    end
    return 1;
  endfunction

  function void retire_page(longint unsigned page_num);
    if (!pages.exists(page_num)) pages[page_num] = new();
    pages[page_num].retired = 1;
    settle_pools();
    foreach (returning[key]) begin
      for (int i = 0; i < returning[key].size(); i++) begin
        if (returning[key][i] == page_num) begin
          returning[key].delete(i);
          return;
        end
      end
    end
    foreach (pool[key]) begin
      for (int i = 0; i < pool[key].size(); i++) begin
        if (pool[key][i] == page_num) begin
          pool[key].delete(i);
          return;
        end
      end
    end
  endfunction

  function bit take_page(int target, int func, longint unsigned page_num);
    int key;
    settle_pools();
    key = target * 64 + func;
    if (!pool.exists(key)) return 0;
    for (int i = 0; i < pool[key].size(); i++) begin
      if (pool[key][i] == page_num) begin
        pool[key].delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // A TLP on a dead translation is legal only when a request of the function
  // owns that page through a live mapping
  function bit live_use(int func, longint unsigned addr);
    fdl_tb_page page;
    if (!pages.exists(addr >> 12)) return 0;
    page = pages[addr>>12];
    foreach (page.writers[i]) begin
      if (page.writers[i].func == func && live_map(page.writers[i], addr)) return 1;
    end
    return page.reader != null && page.reader.func == func && live_map(page.reader, addr);
  endfunction

  function bit live_map(fdl_tb_txn txn, longint unsigned addr);
    if (txn.xmap != null && !txn.xmap.dead && txn.xmap.holds_translated(addr)) return 1;
    return txn.alt_map != null && !txn.alt_map.dead && txn.alt_map.holds_translated(addr);
  endfunction

  // Which mapping the far address shows, and whether the request could use it
  function void check_landing(fdl_tb_txn txn, longint unsigned far_addr);
    int which;
    fdl_tb_xlat_map entry;
    if (!txn.translated) return;
    which = txn.page_of(far_addr);
    entry = (which != 0) ? txn.alt_map : txn.xmap;
    check_count++;
    if (!ats.use_ok(entry, txn.t_addr, txn.fresh_only && which == 0)) begin
      tb_error($sformatf("%s landed at %0h through %s, which it may no longer use", txn.describe(),
                         far_addr, entry == null ? "no mapping" : entry.describe()));
    end
    if (txn.landed_on >= 0 && txn.landed_on != which)
      tb_error({"one request landed through two translations: ", txn.describe()});
    txn.landed_on = which;
  endfunction

  function bit strobes_contiguous(fdl_tb_txn txn);
    logic [AXI_STRB_W-1:0] strb;
    bit started;
    bit ended;
    if (txn.strb_override.size() == 0) return 1;
    started = 0;
    ended   = 0;
    foreach (txn.strb_override[beat]) begin
      strb = txn.strb_override[beat];
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (strb[b]) begin
          if (ended) return 0;
          started = 1;
        end else if (started) begin
          ended = 1;
        end
      end
      // A burst must keep every byte from its first enabled byte to its last
      if (beat != txn.strb_override.size() - 1 && started && !strb[AXI_STRB_W-1]) ended = 1;
    end
    return 1;
  endfunction

  function bit same_vc(int side, int tc_a, int tc_b);
    return tc_vc_map[side][tc_a] == tc_vc_map[side][tc_b];
  endfunction

  // Requester port
  function void on_aw(fdl_tb_txn txn);
    fdl_tb_txn_list list;
    txn.t_addr = longint'(cycle);
    txn.addr_done = 1;
    if (txn.translated) ats.translated_dma++;
    if (txn.side == DEV) ats.note_dma(txn);
    if (!txn.expect_slverr && txn.target_func >= 0 && !txn.landing_optional &&
        !txn.target_dropped) begin
      list = get_list(order_list, order_key(txn.side, txn.func, txn.tc));
      list.items.push_back(txn);
      list = get_list(func_list, txn.side * 64 + txn.func);
      list.items.push_back(txn);
    end
  endfunction

  function void on_b(fdl_tb_txn txn, logic [1:0] resp);
    txn.resp_done = 1;
    txn.resp = resp;
    txn.t_resp = longint'(cycle);
    if (resp == AXI_RESP_OKAY) begin
      tb_check(!txn.expect_slverr, {"OKAY where SLVERR is expected: ", txn.describe()});
      check_answered(txn);
      for (int i = 0; i < txn.nbytes; i++) begin
        if (txn.alt_map != null) image[txn.target_side].forget(txn.alt_addr + longint'(i));
        if (txn.landing_optional || txn.alt_map != null)
          image[txn.target_side].forget(txn.addr + longint'(i));
        else if (txn.target_func >= 0 && !txn.target_dropped)
          image[txn.target_side].put(txn.addr + longint'(i), txn.wdata[i]);
      end
    end else begin
      slverr_seen++;
      tb_check(resp == AXI_RESP_SLVERR, {"B response neither OKAY nor SLVERR: ", txn.describe()});
      tb_check(txn.expect_slverr || txn.slverr_ok, {"unexpected SLVERR: ", txn.describe()});
      if (!txn.expect_slverr) write_failed(txn);
    end
    try_land(txn);
  endfunction

  // A memory request taken on msg_tx. A write has no response, so it counts as answered
  // here and must land in full. A read takes the data that its completion must carry.
  function void on_msg_taken(fdl_tb_txn txn);
    if (txn.is_write) begin
      txn.t_addr = longint'(cycle);
      txn.addr_done = 1;
      on_b(txn, AXI_RESP_OKAY);
    end else begin
      on_ar(txn);
    end
  endfunction

  // The completion of a memory read sent through the message port, as msg_rx shows it.
  // It carries the DWs the read asked for, from its first DW on, and ends the read.
  function void on_msg_read_cpl(fdl_tb_txn txn, tlp_hdr_t req, tlp_hdr_t hdr,
                                logic [MSG_DATA_W-1:0] data);
    info_cpl_t cpl;
    int offset;
    int bad_dw;
    cpl = info_cpl_t'(hdr.info);
    check_count++;
    if (hdr.tlp_type != TLP_CPLD || cpl.status != CPL_SC || hdr.len_dw != req.len_dw ||
        hdr.req_id != req.req_id || hdr.gen != req.gen || int'(cpl.completer) != txn.target_func ||
        int'(cpl.byte_count) != 4 * txn.msg_len_dw || cpl.lower_addr != 7'(txn.addr)) begin
      tb_error($sformatf(
               "completion type %02h status %0d len %0d requester %0h completer %0d byte count %0d lower address %0h for %s",
               hdr.tlp_type, cpl.status, hdr.len_dw, hdr.req_id, cpl.completer, cpl.byte_count,
               cpl.lower_addr, txn.describe()));
    end else begin
      offset = int'(txn.addr - txn.line_base());
      bad_dw = -1;
      for (int b = 0; b < 4 * txn.msg_len_dw; b++) begin
        if (!txn.exp_known[offset+b]) continue;
        bytes_checked++;
        if (data[8*b+:8] != txn.exp_data[offset+b] && bad_dw < 0) bad_dw = b / 4;
      end
      if (bad_dw >= 0) begin
        tb_error($sformatf(
                 "DW %0d of the completion on msg_rx is %08h, expected %02h%02h%02h%02h: %s",
                 bad_dw, data[32*bad_dw+:32], txn.exp_data[offset+4*bad_dw+3],
                 txn.exp_data[offset+4*bad_dw+2], txn.exp_data[offset+4*bad_dw+1],
                 txn.exp_data[offset+4*bad_dw], txn.describe()));
      end
    end
    if (txn.t_first_r < 0) check_completion_order(txn);
    txn.t_first_r = longint'(cycle);
    read_done(txn);
  endfunction

  // A write that failed on the way may still have sent some TLPs
  function void write_failed(fdl_tb_txn txn);
    txn.landing_optional = 1;
    for (int i = 0; i < txn.nbytes; i++) image[txn.target_side].forget(txn.addr + longint'(i));
    if (txn.alt_map != null) begin
      for (int i = 0; i < txn.nbytes; i++)
        image[txn.target_side].forget(txn.alt_addr + longint'(i));
    end
    pages[txn.addr>>12].retired = 1;
  endfunction

  function void on_ar(fdl_tb_txn txn);
    byte unsigned value;
    longint unsigned base;
    int span;
    txn.t_addr = longint'(cycle);
    txn.addr_done = 1;
    if (txn.translated) ats.translated_dma++;
    if (txn.side == DEV) ats.note_dma(txn);
    base = txn.line_base();
    span = txn.beats * 128;
    txn.exp_data = new[span];
    txn.exp_known = new[span];
    for (int i = 0; i < span; i++) begin
      if (base + longint'(i) < txn.addr) continue;
      txn.exp_known[i] = image[txn.target_side].get(base + longint'(i), value);
      txn.exp_data[i]  = value;
    end
    if (txn.alt_map == null) return;
    base = txn.alt_addr & ~64'd127;
    txn.alt_exp_data = new[span];
    txn.alt_exp_known = new[span];
    for (int i = 0; i < span; i++) begin
      if (base + longint'(i) < txn.alt_addr) continue;
      txn.alt_exp_known[i] = image[txn.target_side].get(base + longint'(i), value);
      txn.alt_exp_data[i]  = value;
    end
  endfunction

  // Read data of one beat against the expected data of one landing page
  function bit beat_matches(fdl_tb_txn txn, int beat, logic [AXI_DATA_W-1:0] data, bit alt);
    for (int b = 0; b < 128; b++) begin
      if (alt ? !txn.alt_exp_known[beat*128+b] : !txn.exp_known[beat*128+b]) continue;
      if (data[8*b+:8] != (alt ? txn.alt_exp_data[beat*128+b] : txn.exp_data[beat*128+b]))
        return 0;
    end
    return 1;
  endfunction

  function void on_r(fdl_tb_txn txn, logic [AXI_DATA_W-1:0] data, logic [1:0] resp, logic last);
    int beat;
    beat = txn.beats_seen;
    tb_check(beat < txn.beats, {"R beat beyond the burst: ", txn.describe()});
    if (beat >= txn.beats) return;
    txn.beats_seen++;
    tb_check(last == (txn.beats_seen == txn.beats), $sformatf(
             "RLAST wrong on beat %0d: %s", beat, txn.describe()));
    if (resp == AXI_RESP_OKAY) begin
      tb_check(!txn.expect_slverr, {"OKAY where SLVERR is expected: ", txn.describe()});
      if (txn.must_err_beat.size() > beat) begin
        tb_check(!txn.must_err_beat[beat], $sformatf(
                 "beat %0d OKAY, SLVERR expected: %s", beat, txn.describe()));
      end
      if (txn.alt_map != null && txn.landed_on == 1) begin
        bytes_checked += 128;
        if (!beat_matches(txn, beat, data, 1)) begin
          tb_error($sformatf("read data of beat %0d differs from the page at %0h: %s", beat,
                             txn.alt_addr, txn.describe()));
        end
      end else begin
        for (int b = 0; b < 128; b++) begin
          if (!txn.exp_known[beat*128+b]) continue;
          bytes_checked++;
          if (data[8*b+:8] != txn.exp_data[beat*128+b]) begin
            tb_error($sformatf(
                     "read data byte %0h is %02h, expected %02h: %s",
                     txn.line_base() + 64'(beat * 128 + b),
                     data[8*b+:8],
                     txn.exp_data[beat*128+b],
                     txn.describe()
                     ));
            break;
          end
        end
      end
      if (txn.t_first_r < 0) begin
        check_completion_order(txn);
        check_answered(txn);
      end
    end else begin
      slverr_seen++;
      tb_check(resp == AXI_RESP_SLVERR, {"R response neither OKAY nor SLVERR: ", txn.describe()});
      tb_check(txn.expect_slverr || txn.slverr_ok || (txn.must_err_beat.size() > beat), {
               "unexpected SLVERR: ", txn.describe()});
      txn.slverr_beats++;
    end
    if (txn.t_first_r < 0) txn.t_first_r = longint'(cycle);
    if (txn.beats_seen == txn.beats) read_done(txn);
  endfunction

  // A read's response is SLVERR when any of its beats was, as for the single B of a write.
  // It must be set here, because the field starts unknown and Verilator draws it at random.
  function void read_done(fdl_tb_txn txn);
    txn.resp_done = 1;
    txn.resp = txn.slverr_beats > 0 ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    txn.t_resp = longint'(cycle);
    reads_checked++;
    if (txn.slverr_beats > 0 && txn.slverr_ok && pages[txn.addr>>12].retired) begin
      pages[txn.addr>>12].ended_reader = txn;
      if (txn.alt_map != null) pages[txn.alt_addr>>12].ended_reader = txn;
    end
    if (pages[txn.addr>>12].reader == txn) pages[txn.addr>>12].reader = null;
    if (txn.alt_map != null && pages[txn.alt_addr>>12].reader == txn)
      pages[txn.alt_addr>>12].reader = null;
    try_release(txn.addr >> 12, txn.target_side);
  endfunction

  function void check_answered(fdl_tb_txn txn);
    longint unsigned key;
    if (!answer_before_response || !txn.expect_miss || !txn.translated) return;
    key = fdl_tb_ats_host::key(txn.func, 12, txn.axi_addr & ~64'hFFF);
    check_count++;
    if (!ats.requests_per_page.exists(key) || ats.answer_pending(txn.func, txn.axi_addr)) begin
      tb_error({"response before the translation of its miss was answered, out of ID order: ",
                txn.describe()});
    end
  endfunction

  // Waits for the host's answer to its own translation request
  function bit waits_for_translation(fdl_tb_txn txn);
    return txn.translated && ats.answer_pending(txn.func, txn.axi_addr);
  endfunction

  // Earlier DMA requests whose TLPs must be sent before any of txn's. A read waits for
  // nothing but its own translation, and a relaxed write for nothing else either. A
  // strict write waits for every earlier write of its function and VC.
  function void send_blockers(fdl_tb_txn txn, ref fdl_tb_txn blockers[$]);
    blockers.delete();
    if (!txn.is_write || txn.relaxed) return;
    foreach (all_txns[i]) begin
      fdl_tb_txn earlier;
      earlier = all_txns[i];
      if (earlier == txn || !earlier.is_write || !earlier.addr_done || earlier.side != txn.side ||
          earlier.func != txn.func || !same_vc(txn.side, earlier.tc, txn.tc) ||
          earlier.t_addr > txn.t_addr || earlier.aborted || earlier.expect_slverr)
        continue;
      if (earlier.t_addr == txn.t_addr && earlier.uid > txn.uid) continue;
      if (earlier.tlps_on_wire < earlier.blocks) blockers.push_back(earlier);
    end
  endfunction

  // Earlier requests of the same port, direction and ID still waiting for their
  // responses, which come first
  function void response_blockers(fdl_tb_txn txn, ref fdl_tb_txn blockers[$]);
    blockers.delete();
    foreach (all_txns[i]) begin
      fdl_tb_txn earlier;
      earlier = all_txns[i];
      if (earlier == txn || earlier.is_write != txn.is_write || earlier.side != txn.side ||
          earlier.axi_id != txn.axi_id || !earlier.addr_done || earlier.resp_done ||
          earlier.aborted || earlier.t_addr > txn.t_addr)
        continue;
      if (earlier.t_addr == txn.t_addr && earlier.uid > txn.uid) continue;
      blockers.push_back(earlier);
    end
  endfunction

  // A read's completion never passes a write that its completer queued
  // before it started reading the memory
  function void check_completion_order(fdl_tb_txn txn);
    fdl_tb_txn_list list;
    int writer_side;
    if (!txn.far_ar_seen || txn.target_func < 0) return;
    writer_side = txn.target_side;
    for (int tc = 0; tc < 8; tc++) begin
      if (!same_vc(writer_side, tc, txn.tc)) continue;
      if (!order_list.exists(order_key(writer_side, txn.target_func, tc))) continue;
      list = order_list[order_key(writer_side, txn.target_func, tc)];
      list.prune();
      foreach (list.items[i]) begin
        fdl_tb_txn write;
        write = list.items[i];
        if (write.landing_optional || !write.resp_done || write.t_resp >= txn.t_far_ar) continue;
        check_count++;
        if (!write.landed) begin
          tb_error($sformatf(
                   "read data returned before an earlier write of its completer landed: %s after %s",
                   txn.describe(),
                   write.describe()
                   ));
        end
      end
    end
  endfunction

  // Far port
  function fdl_tb_page far_page(int target, longint unsigned addr, string what);
    longint unsigned page_num;
    page_num = addr >> 12;
    if (!pages.exists(page_num)) begin
      tb_error($sformatf(
               "%s at %s memory address %0h outside every test page", what, side_name(target), addr
               ));
      return null;
    end
    return pages[page_num];
  endfunction

  function void on_far_aw(int target, longint unsigned addr, int len, logic [AXI_USER_W-1:0] user,
                          logic [1:0] burst, logic [2:0] size);
    fdl_tb_page page;
    fdl_tb_txn write;
    int block;
    page = far_page(target, addr, "write");
    if (page == null) return;
    tb_check(burst == AXI_BURST_INCR && size == AXI_SIZE_FULL, $sformatf(
             "far write burst %0d size %0d", burst, size));
    write = null;
    foreach (page.writers[i]) begin
      fdl_tb_txn candidate;
      longint unsigned norm_addr;
      candidate = page.writers[i];
      norm_addr = candidate.norm(addr);
      if ((norm_addr | 127) < candidate.addr || (norm_addr & ~64'd127) >= candidate.end_addr())
        continue;
      block = candidate.block_of(norm_addr < candidate.addr ? candidate.addr : norm_addr);
      if (candidate.block_aw[block] == 0) begin
        write = candidate;
        check_landing(write, addr);
        break;
      end
    end
    if (write == null) begin
      tb_error($sformatf(
               "write burst at %s address %0h matches no pending DMA write", side_name(target), addr
               ));
      return;
    end
    tb_check(int'(user[5:0]) == write.target_func && user[9:6] == 0, $sformatf(
             "far AWUSER %0h, function %0d expected: %s", user, write.target_func, write.describe()
             ));
    // The ports do not show where a message-port write falls among the DMA writes of
    // its function and VC, so only DMA writes are held to their order
    if (!write.relaxed && !write.landing_optional && !write.from_msg_port)
      check_write_order(write, block);
    write.block_aw[block]++;
  endfunction

  function void check_write_order(fdl_tb_txn write, int block);
    fdl_tb_txn_list list;
    for (int b = 0; b < block; b++) begin
      tb_check(write.block_aw[b] > 0, $sformatf(
               "TLP %0d of a strict write passed TLP %0d: %s", block, b, write.describe()));
    end
    for (int tc = 0; tc < 8; tc++) begin
      if (!same_vc(write.side, tc, write.tc)) continue;
      if (!order_list.exists(order_key(write.side, write.func, tc))) continue;
      list = order_list[order_key(write.side, write.func, tc)];
      list.prune();
      foreach (list.items[i]) begin
        fdl_tb_txn earlier;
        earlier = list.items[i];
        if (earlier == write || earlier.t_addr >= write.t_addr || earlier.landing_optional)
          continue;
        check_count++;
        if (!earlier.all_blocks_issued()) begin
          tb_error($sformatf(
                   "strict write passed an earlier write: %s before %s",
                   write.describe(),
                   earlier.describe()
                   ));
        end
      end
    end
  endfunction

  function void on_far_w(int target, longint unsigned beat_addr, logic [AXI_DATA_W-1:0] data,
                         logic [AXI_STRB_W-1:0] strb);
    fdl_tb_page page;
    longint unsigned byte_addr;
    fdl_tb_txn write;
    int offset;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (!strb[b]) continue;
      byte_addr = (beat_addr & ~64'd127) + longint'(b);
      page = far_page(target, byte_addr, "write data");
      if (page == null) return;
      write = null;
      foreach (page.writers[i]) begin
        longint unsigned norm_addr;
        norm_addr = page.writers[i].norm(byte_addr);
        if (norm_addr < page.writers[i].addr || norm_addr >= page.writers[i].end_addr()) continue;
        if (page.writers[i].far_seen[norm_addr-page.writers[i].addr]) continue;
        write = page.writers[i];
        break;
      end
      if (write == null) begin
        tb_error(
            $sformatf(
            "byte written at %s address %0h twice or by no DMA write", side_name(target), byte_addr
            ));
        return;
      end
      offset = int'(write.norm(byte_addr) - write.addr);
      write.far_seen[offset] = 1;
      write.far_bytes++;
      bytes_checked++;
      if (data[8*b+:8] != write.wdata[offset]) begin
        tb_error($sformatf(
                 "byte at %s address %0h written as %02h, expected %02h: %s",
                 side_name(
                     target
                 ),
                 byte_addr,
                 data[8*b+:8],
                 write.wdata[offset],
                 write.describe()
                 ));
      end
    end
  endfunction

  function void on_far_b(int target, longint unsigned aw_addr);
    fdl_tb_page page;
    int block;
    page = far_page(target, aw_addr, "write response");
    if (page == null) return;
    foreach (page.writers[i]) begin
      fdl_tb_txn write;
      longint unsigned norm_addr;
      write = page.writers[i];
      norm_addr = write.norm(aw_addr);
      if ((norm_addr | 127) < write.addr || (norm_addr & ~64'd127) >= write.end_addr()) continue;
      block = write.block_of(norm_addr < write.addr ? write.addr : norm_addr);
      if (write.block_b[block] < write.block_aw[block]) begin
        write.block_b[block]++;
        try_land(write);
        return;
      end
    end
    tb_error($sformatf(
             "write response at %s address %0h matches no write burst", side_name(target), aw_addr
             ));
  endfunction

  function void try_land(fdl_tb_txn write);
    if (!write.is_write) return;
    if (write.landed) begin
      if (write.resp_done) retire_writer(write);
      return;
    end
    if (write.expect_slverr || write.target_func < 0 || write.target_dropped) begin
      if (write.resp_done) try_release(write.addr >> 12, write.target_side);
      return;
    end
    if (write.far_bytes != write.nbytes) return;
    foreach (write.block_aw[b])
    if (write.block_aw[b] == 0 || write.block_b[b] != write.block_aw[b]) return;
    write.landed   = 1;
    write.t_landed = longint'(cycle);
    writes_landed++;
    if (write.resp_done) retire_writer(write);
  endfunction

  // A write that has landed and has its B no longer holds its page
  function void retire_writer(fdl_tb_txn write);
    drop_writer(write.addr >> 12, write);
    if (write.alt_map != null) drop_writer(write.alt_addr >> 12, write);
    try_release(write.addr >> 12, write.target_side);
  endfunction

  function void drop_writer(longint unsigned page_num, fdl_tb_txn write);
    fdl_tb_page page;
    page = pages[page_num];
    foreach (page.writers[i]) begin
      if (page.writers[i] == write) begin
        page.writers.delete(i);
        break;
      end
    end
  endfunction

  function void on_far_ar(int target, longint unsigned addr, int len, logic [AXI_USER_W-1:0] user,
                          logic [1:0] burst, logic [2:0] size);
    fdl_tb_page page;
    fdl_tb_txn read;
    fdl_tb_txn_list list;
    page = far_page(target, addr, "read");
    if (page == null) return;
    read = page.reader;
    tb_check(burst == AXI_BURST_INCR && size == AXI_SIZE_FULL, $sformatf(
             "far read burst %0d size %0d", burst, size));
    if (read == null && page.ended_reader != null) begin
      late_far_ar(page.ended_reader, user);
      return;
    end
    if (read == null) begin
      tb_error($sformatf("read burst at %s address %0h matches no DMA read", side_name(target), addr
               ));
      return;
    end
    tb_check(int'(user[5:0]) == read.target_func && user[9:6] == 0, $sformatf(
             "far ARUSER %0h, function %0d expected: %s", user, read.target_func, read.describe()));
    check_landing(read, addr);
    tb_check(!read.target_dropped || read.slverr_ok, {
             "read reached the memory of a contained function: ", read.describe()});
    if (!read.far_ar_seen) begin
      read.far_ar_seen = 1;
      read.t_far_ar = longint'(cycle);
    end
    if (read.slverr_ok) return;
    for (int tc = 0; tc < 8; tc++) begin
      if (!same_vc(read.side, tc, read.tc)) continue;
      if (!order_list.exists(order_key(read.side, read.func, tc))) continue;
      list = order_list[order_key(read.side, read.func, tc)];
      list.prune();
      foreach (list.items[i]) begin
        fdl_tb_txn write;
        write = list.items[i];
        if (write.landing_optional || !write.resp_done || write.t_resp >= read.t_addr) continue;
        check_count++;
        if (!write.landed) begin
          tb_error($sformatf(
                   "read reached memory before an earlier write landed: %s after %s",
                   read.describe(),
                   write.describe()
                   ));
        end
      end
    end
  endfunction

  // The AR of a read that already ended stays on m_axi until it is accepted. Its data
  // is discarded, and after a link down no completion may be sent for it.
  function void late_far_ar(fdl_tb_txn read, logic [AXI_USER_W-1:0] user);
    late_ars++;
    tb_check(int'(user[5:0]) == read.target_func && user[9:6] == 0, $sformatf(
             "far ARUSER %0h, function %0d expected: %s", user, read.target_func, read.describe()));
    tb_check(read.tlps_on_wire > 0, {"far read for a request never sent: ", read.describe()});
    $display("cycle %0d: far AR accepted after its read ended: %s", cycle, read.describe());
    if (!read.far_ar_seen) begin
      read.far_ar_seen = 1;
      read.t_far_ar = longint'(cycle);
    end
    if (!read.link_cut) return;
    foreach (read.mrd_hdrs[i]) abandoned[read.target_side].push_back(read.mrd_hdrs[i]);
  endfunction

  // A completion from side for a read abandoned at a link down, until the tag is used again
  function void check_abandoned(int from_side, tlp_hdr_t hdr);
    if (hdr.tlp_type == TLP_MRD) begin
      for (int i = abandoned[1-from_side].size() - 1; i >= 0; i--)
      if (abandoned[1-from_side][i].tag == hdr.tag) abandoned[1-from_side].delete(i);
    end
    if (hdr.tlp_type != TLP_CPL && hdr.tlp_type != TLP_CPLD) return;
    for (int i = 0; i < abandoned[from_side].size(); i++) begin
      tlp_hdr_t read_hdr;
      read_hdr = abandoned[from_side][i];
      check_count++;
      if (read_hdr.tag == hdr.tag && read_hdr.gen == hdr.gen && read_hdr.req_id == hdr.req_id)
        tb_error($sformatf(
                 "%s sent a completion (tag %0d, gen %0d) for a read abandoned at a link down",
                 side_name(from_side), hdr.tag, hdr.gen));
    end
  endfunction

  // A request and its completions share the requester, tag and generation
  static function longint unsigned request_key(tlp_hdr_t hdr);
    return {34'd0, hdr.req_id, hdr.tag, hdr.gen};
  endfunction

  // Completions that side sent for the request whose header is hdr
  function int unsigned completions_for(int side, tlp_hdr_t hdr);
    longint unsigned key;
    key = request_key(hdr);
    return cpl_count[side].exists(key) ? cpl_count[side][key] : 0;
  endfunction

  // DEVSTS of a function as the open requests show it. Bit 0 may stay set for up to 1,028
  // cycles after the last request ends, so a test may rely on it only while one is open.
  function logic [31:0] devsts(int side, int func);
    bit pending;
    pending = 0;
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if (txn.aborted) continue;
      if (!((txn.side == side && txn.func == func) ||
            (txn.target_side == side && txn.target_func == func)))
        continue;
      if (!txn.resp_done) pending = 1;
    end
    return {30'd0, cfg[side].in_reset[func], pending};
  endfunction

  // Wire monitor
  function void on_wire_tlp(int from_side, tlp_hdr_t hdr);
    info_mem_t mem;
    info_cpl_t cpl;
    longint unsigned addr;
    fdl_tb_page page;
    int block;
    if (hdr.tlp_type == TLP_MWR || hdr.tlp_type == TLP_MRD) begin
      mem = info_mem_t'(hdr.info);
      req_hdr[from_side][{mem.addr_dw, 2'b00}] = hdr;
    end
    if (hdr.tlp_type == TLP_CPL || hdr.tlp_type == TLP_CPLD) begin
      cpl = info_cpl_t'(hdr.info);
      if (cpl.status != CPL_SC) bad_cpl_hdr[from_side].push_back(hdr);
      last_cpl[from_side][int'(hdr.tag)] = hdr;
      cpl_count[from_side][request_key(hdr)] = completions_for(from_side, hdr) + 1;
      cpl_total[from_side]++;
    end
    check_abandoned(from_side, hdr);
    if (from_side == HOST) ats.on_host_wire(hdr);
    if (from_side == DEV) begin
      fdl_tb_xlat_map dead;
      dead = ats.on_wire(hdr);
      mem  = info_mem_t'(hdr.info);
      addr = {mem.addr_dw, 2'b00};
      if (dead != null && !live_use(int'(req_function(hdr.req_id)), addr)) begin
        tb_error($sformatf("%s at %0h of func %0d after the invalidation completion of %s",
                           hdr.tlp_type == TLP_MWR ? "MWr" : "MRd", addr, req_function(hdr.req_id),
                           dead.describe()));
      end
    end
    if (hdr.tlp_type != TLP_MWR && hdr.tlp_type != TLP_MRD) return;
    mem  = info_mem_t'(hdr.info);
    addr = {mem.addr_dw, 2'b00};
    if (!pages.exists(addr >> 12)) return;
    page = pages[addr>>12];
    if (hdr.tlp_type == TLP_MWR) begin
      foreach (page.writers[i]) begin
        fdl_tb_txn write;
        longint unsigned norm_addr;
        write = page.writers[i];
        norm_addr = write.norm(addr);
        if (write.side != from_side || norm_addr < (write.addr & ~64'd3) ||
            norm_addr >= write.end_addr())
          continue;
        block = write.block_of(norm_addr < write.addr ? write.addr : norm_addr);
        if (block != write.tlps_on_wire) continue;
        write.tlps_on_wire++;
        note_wire(write);
        tb_check(mem.at == (write.translated ? AT_TRANSLATED : AT_UNTRANSLATED), $sformatf(
                 "MWr address type %0d for %s", mem.at, write.describe()));
        learn_vc(write, hdr.vc);
        tb_check(int'(hdr.req_id) == write.func, $sformatf(
                 "MWr requester %0h for %s", hdr.req_id, write.describe()));
        tb_check(hdr.ro == write.relaxed, {"MWr relaxed bit wrong: ", write.describe()});
        return;
      end
    end else if (page.reader != null && page.reader.side == from_side) begin
      page.reader.tlps_on_wire++;
      page.reader.mrd_hdrs.push_back(hdr);
      note_wire(page.reader);
      tb_check(mem.at == (page.reader.translated ? AT_TRANSLATED : AT_UNTRANSLATED), $sformatf(
               "MRd address type %0d for %s", mem.at, page.reader.describe()));
      learn_vc(page.reader, hdr.vc);
      tb_check(int'(hdr.req_id) == page.reader.func, $sformatf(
               "MRd requester %0h for %s", hdr.req_id, page.reader.describe()));
    end
  endfunction

  function void note_wire(fdl_tb_txn txn);
    if (txn.t_wire_first < 0) txn.t_wire_first = longint'(cycle);
    txn.t_wire_last = longint'(cycle);
  endfunction

  function void learn_vc(fdl_tb_txn txn, logic vc);
    tc_vc[txn.side][txn.tc] = int'(tc_vc_map[txn.side][txn.tc]);
    tb_check(tc_vc_map[txn.side][txn.tc] == vc, $sformatf(
             "TC %0d of %s sent on VC %0d", txn.tc, side_name(txn.side), vc));
  endfunction

  // Oldest write of some function that is queued, has waited margin cycles
  // and whose next TLP fits the dedicated credits the monitor reports
  function fdl_tb_txn waiting_write(int side, longint now, int margin, ref int vc, ref int lines);
    fdl_tb_txn_list list;
    fdl_tb_txn write;
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      if (!func_list.exists(side * 64 + f)) continue;
      list = func_list[side*64+f];
      while (list.items.size() > 0 && (list.items[0].tlps_on_wire >= list.items[0].blocks ||
                                       list.items[0].aborted || list.items[0].landing_optional))
      void'(list.items.pop_front());
      if (list.items.size() == 0) continue;
      write = list.items[0];
      if (!write.resp_done || now - write.t_resp < longint'(margin)) continue;
      if (tc_vc[side][write.tc] < 0) continue;
      vc = tc_vc[side][write.tc];
      lines = write.block_lines(write.tlps_on_wire);
      return write;
    end
    return null;
  endfunction

  // Everything in flight may fail from here on
  function void disrupt();
    disrupted = 1;
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if (txn.aborted) continue;
      if (txn.is_write ? (txn.landed && txn.resp_done) : txn.resp_done) continue;
      txn.slverr_ok = 1;
      txn.link_cut  = 1;
      if (txn.is_write && !txn.landing_optional) write_failed(txn);
      else pages[txn.addr>>12].retired = 1;
    end
  endfunction

  // Requests of a function, or to it, may fail once its reset starts
  function void func_disrupt(int side, int func);
    unsure[side][func] = 1;
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if (txn.aborted) continue;
      if (!((txn.side == side && txn.func == func) ||
            (txn.target_side == side && txn.target_func == func)))
        continue;
      if (txn.is_write ? (txn.landed && txn.resp_done) : txn.resp_done) continue;
      txn.slverr_ok = 1;
      if (txn.is_write && !txn.landing_optional) write_failed(txn);
      else pages[txn.addr>>12].retired = 1;
    end
  endfunction

  function void abort_side(int side);
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if (txn.side != side || txn.resp_done || txn.aborted) continue;
      txn.aborted = 1;
      if (txn.is_write) write_failed(txn);
      pages[txn.addr>>12].retired = 1;
    end
  endfunction

  function int outstanding(int side);
    int count;
    count = 0;
    foreach (all_txns[i]) begin
      if (all_txns[i].side == side && !all_txns[i].resp_done && !all_txns[i].aborted) count++;
    end
    return count;
  endfunction

  function bit quiet();
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if (txn.aborted) continue;
      if (!txn.resp_done) return 0;
      if (txn.is_write && !txn.landed && !txn.landing_optional && !txn.expect_slverr &&
          txn.target_func >= 0 && !txn.target_dropped && txn.resp == AXI_RESP_OKAY)
        return 0;
    end
    return 1;
  endfunction

  function void final_check();
    foreach (all_txns[i]) begin
      fdl_tb_txn txn;
      txn = all_txns[i];
      if (txn.aborted) continue;
      tb_check(txn.resp_done, {"no response: ", txn.describe()});
      if (txn.is_write && txn.resp_done && txn.resp == AXI_RESP_OKAY && !txn.expect_slverr &&
          !txn.landing_optional && txn.target_func >= 0 && !txn.target_dropped)
        tb_check(
            txn.landed, $sformatf(
            "write never landed (%0d of %0d bytes): %s", txn.far_bytes, txn.nbytes, txn.describe()
            ));
    end
  endfunction
endclass
