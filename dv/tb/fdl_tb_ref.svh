// Transaction-level reference model of a back-to-back pair

class fdl_tb_page;
  fdl_tb_txn writers[$];
  fdl_tb_txn reader;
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
  fdl_tb_txn_list order_list[int];
  fdl_tb_txn_list func_list[int];
  fdl_tb_txn all_txns[$];

  // TC to VC as seen on the wire, learned and then held to
  int tc_vc[2][8];
  // Requests are expected to succeed only while this is set
  bit link_up[2];
  bit disrupted;
  // Functions whose reset is in progress, by side
  bit unsure[2][NUM_FUNCTIONS];

  int unsigned writes_landed;
  int unsigned reads_checked;
  int unsigned bytes_checked;
  int unsigned slverr_seen;

  function new();
    for (int s = 0; s < 2; s++) begin
      cfg[s]   = new();
      image[s] = new();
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

  function longint alloc_page(int target, int func, fdl_tb_rng rng);
    int key;
    int index;
    longint unsigned page;
    key = target * 64 + func;
    if (!pool.exists(key) || pool[key].size() == 0) return -1;
    index = rng.range(0, pool[key].size() - 1);
    page  = pool[key][index];
    pool[key].delete(index);
    return longint'(page);
  endfunction

  function int free_pages(int target, int func);
    int key;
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
    for (int i = 0; i < pool[key].size(); i++) if (pool[key][i] == page_num) return;
    pool[key].push_back(page_num);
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
    if (!txn.is_write && txn.target_func < 0) txn.expect_slverr = 1;
    // Around a reset or link down the link state is not known to the cycle
    if (disrupted || unsure[txn.side][txn.func] ||
        (txn.target_func >= 0 && unsure[txn.target_side][txn.target_func])) begin
      txn.slverr_ok = 1;
      txn.landing_optional = 1;
    end else if (!link_up[txn.side]) begin
      txn.expect_slverr = 1;
    end
    if (txn.is_write) txn.far_init();
    all_txns.push_back(txn);
    page_num = txn.addr >> 12;
    if (!pages.exists(page_num)) pages[page_num] = new();
    page = pages[page_num];
    if (txn.is_write) begin
      if (!txn.expect_slverr && txn.target_func >= 0) page.writers.push_back(txn);
    end else begin
      if (page.reader != null) tb_error($sformatf("two reads on page %0h", page_num));
      page.reader = txn;
    end
    if (txn.landing_optional) page.retired = 1;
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
    if (!txn.expect_slverr && txn.target_func >= 0 && !txn.landing_optional) begin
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
      for (int i = 0; i < txn.nbytes; i++) begin
        if (txn.landing_optional) image[txn.target_side].forget(txn.addr + longint'(i));
        else if (txn.target_func >= 0)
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

  // A write that failed on the way may still have sent some TLPs
  function void write_failed(fdl_tb_txn txn);
    txn.landing_optional = 1;
    for (int i = 0; i < txn.nbytes; i++) image[txn.target_side].forget(txn.addr + longint'(i));
    pages[txn.addr>>12].retired = 1;
  endfunction

  function void on_ar(fdl_tb_txn txn);
    byte unsigned value;
    longint unsigned base;
    int span;
    txn.t_addr = longint'(cycle);
    txn.addr_done = 1;
    base = txn.line_base();
    span = txn.beats * 128;
    txn.exp_data = new[span];
    txn.exp_known = new[span];
    for (int i = 0; i < span; i++) begin
      if (base + longint'(i) < txn.addr) continue;
      txn.exp_known[i] = image[txn.target_side].get(base + longint'(i), value);
      txn.exp_data[i]  = value;
    end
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
      if (txn.t_first_r < 0) check_completion_order(txn);
    end else begin
      slverr_seen++;
      tb_check(resp == AXI_RESP_SLVERR, {"R response neither OKAY nor SLVERR: ", txn.describe()});
      tb_check(txn.expect_slverr || txn.slverr_ok || (txn.must_err_beat.size() > beat), {
               "unexpected SLVERR: ", txn.describe()});
      txn.slverr_beats++;
    end
    if (txn.t_first_r < 0) txn.t_first_r = longint'(cycle);
    if (txn.beats_seen == txn.beats) begin
      txn.resp_done = 1;
      txn.t_resp = longint'(cycle);
      reads_checked++;
      if (pages[txn.addr>>12].reader == txn) pages[txn.addr>>12].reader = null;
      try_release(txn.addr >> 12, txn.target_side);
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
      candidate = page.writers[i];
      if ((addr | 127) < candidate.addr || (addr & ~64'd127) >= candidate.end_addr()) continue;
      block = candidate.block_of(addr < candidate.addr ? candidate.addr : addr);
      if (candidate.block_aw[block] == 0) begin
        write = candidate;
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
    if (!write.relaxed && !write.landing_optional) check_write_order(write, block);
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
        if (byte_addr < page.writers[i].addr || byte_addr >= page.writers[i].end_addr()) continue;
        if (page.writers[i].far_seen[byte_addr-page.writers[i].addr]) continue;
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
      offset = int'(byte_addr - write.addr);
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
      write = page.writers[i];
      if ((aw_addr | 127) < write.addr || (aw_addr & ~64'd127) >= write.end_addr()) continue;
      block = write.block_of(aw_addr < write.addr ? write.addr : aw_addr);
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
    if (write.expect_slverr || write.target_func < 0) begin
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
    fdl_tb_page page;
    page = pages[write.addr>>12];
    foreach (page.writers[i]) begin
      if (page.writers[i] == write) begin
        page.writers.delete(i);
        break;
      end
    end
    try_release(write.addr >> 12, write.target_side);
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
    if (read == null) begin
      tb_error($sformatf("read burst at %s address %0h matches no DMA read", side_name(target), addr
               ));
      return;
    end
    tb_check(int'(user[5:0]) == read.target_func && user[9:6] == 0, $sformatf(
             "far ARUSER %0h, function %0d expected: %s", user, read.target_func, read.describe()));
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

  // Wire monitor
  function void on_wire_tlp(int from_side, tlp_hdr_t hdr);
    info_mem_t mem;
    longint unsigned addr;
    fdl_tb_page page;
    int block;
    if (hdr.tlp_type != TLP_MWR && hdr.tlp_type != TLP_MRD) return;
    mem  = info_mem_t'(hdr.info);
    addr = {mem.addr_dw, 2'b00};
    if (!pages.exists(addr >> 12)) return;
    page = pages[addr>>12];
    if (hdr.tlp_type == TLP_MWR) begin
      foreach (page.writers[i]) begin
        fdl_tb_txn write;
        write = page.writers[i];
        if (write.side != from_side || addr < (write.addr & ~64'd3) || addr >= write.end_addr())
          continue;
        block = write.block_of(addr < write.addr ? write.addr : addr);
        if (block != write.tlps_on_wire) continue;
        write.tlps_on_wire++;
        learn_vc(write, hdr.vc);
        tb_check(int'(hdr.req_id) == write.func, $sformatf(
                 "MWr requester %0h for %s", hdr.req_id, write.describe()));
        tb_check(hdr.ro == write.relaxed, {"MWr relaxed bit wrong: ", write.describe()});
        return;
      end
    end else if (page.reader != null && page.reader.side == from_side) begin
      learn_vc(page.reader, hdr.vc);
      tb_check(int'(hdr.req_id) == page.reader.func, $sformatf(
               "MRd requester %0h for %s", hdr.req_id, page.reader.describe()));
    end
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
          txn.target_func >= 0 && txn.resp == AXI_RESP_OKAY)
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
          !txn.landing_optional && txn.target_func >= 0)
        tb_check(
            txn.landed, $sformatf(
            "write never landed (%0d of %0d bytes): %s", txn.far_bytes, txn.nbytes, txn.describe()
            ));
    end
  endfunction
endclass
