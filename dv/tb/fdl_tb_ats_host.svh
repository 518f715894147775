// Host translation service: page tables, translation completions and invalidations

typedef enum int {
  XLAT_NORMAL,
  XLAT_STATUS_UR,
  XLAT_STATUS_CA,
  XLAT_POISONED,
  XLAT_BAD_SIZE,
  XLAT_SHORT,
  XLAT_NO_ANSWER
} xlat_answer_e;

class fdl_tb_inv;
  int func;
  int size_log2;
  longint unsigned base;
  int tag;
  longint t_sent = -1;
  longint t_done = -1;
  bit done;
  bit discarded;
  bit arrived;
  bit on_wire;
  fdl_tb_xlat_map removed[$];

  function bit covers(longint unsigned addr, int log2);
    longint unsigned first;
    longint unsigned last;
    first = addr & ~((64'd1 << log2) - 1);
    last  = first + ((64'd1 << log2) - 1);
    return first <= base + ((64'd1 << size_log2) - 1) && last >= base;
  endfunction

  function string describe();
    return
        $sformatf("invalidation tag %0d func %0d range %0h size 2^%0d", tag, func, base, size_log2);
  endfunction
endclass

// One page table entry, current until a remap or unmap retires it
class fdl_tb_xlat_map;
  int func;
  longint unsigned untranslated;
  longint unsigned translated;
  int size_log2;
  bit read_ok = 1;
  bit write_ok = 1;
  bit fault;
  xlat_answer_e answer = XLAT_NORMAL;
  bit retired;
  fdl_tb_inv inv;
  bit dead;

  function longint unsigned mask();
    return (64'd1 << size_log2) - 1;
  endfunction

  function bit holds(longint unsigned addr);
    return (addr & ~mask()) == untranslated;
  endfunction

  function bit holds_translated(longint unsigned addr);
    return (addr & ~mask()) == translated;
  endfunction

  function longint unsigned translate(longint unsigned addr);
    return translated | (addr & mask());
  endfunction

  function longint unsigned untranslate(longint unsigned addr);
    return untranslated | (addr & mask());
  endfunction

  function string describe();
    return $sformatf(
        "func %0d %0h -> %0h size 2^%0d%s%s",
        func,
        untranslated,
        translated,
        size_log2,
        retired ? " retired" : "",
        dead ? " dead" : ""
    );
  endfunction
endclass

class fdl_tb_xlat_req;
  tlp_hdr_t hdr;
  int func;
  longint unsigned page;
  longint t_arrive;
  longint t_due;
  bit held;
  bit sent;
  bit dropped;
  tlp_hdr_t cpl_hdr;
  logic [MSG_DATA_W-1:0] cpl_data;
endclass

class fdl_tb_ats_host;
  localparam int MIN_LOG2 = 12;
  localparam int MAX_LOG2 = 30;
  // Completion timeout at code 0, the shortest
  localparam int MIN_TIMEOUT = 1024;

  // Page tables of the dev functions
  fdl_tb_xlat_map entries[longint unsigned];
  fdl_tb_xlat_map reverse[longint unsigned];
  fdl_tb_cfg_model dev_cfg;
  fdl_tb_xlat_map retired_maps[int][$];
  fdl_tb_xlat_map issued[int][$];

  // Translation requests as they arrived at the host's message port
  fdl_tb_xlat_req open_reqs[$];
  fdl_tb_xlat_req tag_owner[int];
  int requests_per_page[longint unsigned];
  int last_gen[int];
  // Dev DMA requests by function and 4 KB page, as s_axi accepted them
  fdl_tb_txn dma_by_page[longint unsigned][$];

  // Invalidations in the order they were handed to the message port
  fdl_tb_inv inv_open[$];
  fdl_tb_inv inv_all[$];
  fdl_tb_inv inv_arrival[$];
  longint t_last_inv[NUM_FUNCTIONS];
  // Last cycle at which the model had translation on for each dev function
  longint t_last_enabled[NUM_FUNCTIONS];
  int next_inv_tag;

  // Message port queue
  tlp_hdr_t tx_hdr[$];
  logic [MSG_DATA_W-1:0] tx_data[$];

  // Answer timing and test controls
  int delay_low = 4;
  int delay_high = 120;
  bit hold_all;
  bit hold_page[longint unsigned];
  fdl_tb_rng rng;

  // Counts
  int unsigned requests;
  int unsigned completions;
  int unsigned translated_dma;
  int unsigned inv_sent;
  int unsigned inv_completed;
  int unsigned max_open;
  int unsigned stale_checks;

  function new();
    for (int f = 0; f < NUM_FUNCTIONS; f++) begin
      t_last_inv[f] = -1;
      t_last_enabled[f] = -1;
    end
  endfunction

  function void seed(longint unsigned value);
    rng = new(value * 16 + 7000);
  endfunction

  static function longint unsigned key(int func, int size_log2, longint unsigned addr);
    return (longint'(func) << 58) | (longint'(size_log2) << 52) | (addr >> size_log2);
  endfunction

  // Page table
  function fdl_tb_xlat_map map(int func, longint unsigned untranslated, longint unsigned translated,
                               int size_log2);
    fdl_tb_xlat_map entry;
    entry = new();
    entry.func = func;
    entry.size_log2 = size_log2;
    entry.untranslated = untranslated & ~entry.mask();
    entry.translated = translated & ~entry.mask();
    if (entries.exists(key(func, size_log2, untranslated)))
      tb_error({"two page table entries at one address: ", entry.describe()});
    entries[key(func, size_log2, untranslated)] = entry;
    reverse[key(func, size_log2, translated)]   = entry;
    return entry;
  endfunction

  function fdl_tb_xlat_map lookup(int func, longint unsigned untranslated);
    for (int s = MIN_LOG2; s <= MAX_LOG2; s++) begin
      if (entries.exists(key(func, s, untranslated))) return entries[key(func, s, untranslated)];
    end
    return null;
  endfunction

  // Untranslated region of one function and page size, with random placement
  static function longint unsigned region(int func, int size_log2);
    longint unsigned size_index;
    size_index = longint'(size_log2) - 64'd12;
    return 64'h0000_4000_0000_0000 | (longint'(func) << 40) | (size_index << 35);
  endfunction

  // Covers a translated window with pages of every size, each size in its own
  // untranslated region, so one window page is reachable through 19 mappings
  function void fill(int func, longint unsigned window, int window_log2);
    for (int s = MIN_LOG2; s <= MAX_LOG2; s++) begin
      int count;
      longint unsigned high;
      int low_mix;
      count = (s >= window_log2) ? 1 : (1 << (window_log2 - s));
      high =
          longint'(rng.range(0, (1 << (35 - s - ((s >= window_log2) ? 0 : window_log2 - s))) - 1));
      low_mix = rng.range(0, count - 1);
      for (int k = 0; k < count; k++) begin
        longint unsigned index;
        index = (high << ((s >= window_log2) ? 0 : window_log2 - s)) |
            (longint'(k) ^ longint'(low_mix));
        void'(map(
            func,
            region(
                func, s
            ) | (index << s),
            (window & ~((64'd1 << s) - 1)) + (longint'(k) << s),
            s
        ));
      end
    end
  endfunction

  // An untranslated address of func that reaches addr through a page of size_log2,
  // or of a random size when size_log2 is 0; returns 0 when there is none
  function longint unsigned reach(int func, longint unsigned addr, int size_log2,
                                  output fdl_tb_xlat_map entry);
    int first;
    first = (size_log2 == 0) ? random_size() : size_log2;
    entry = null;
    for (int i = 0; i <= MAX_LOG2 - MIN_LOG2; i++) begin
      int s;
      fdl_tb_xlat_map candidate;
      s = (size_log2 == 0) ? MIN_LOG2 + (first - MIN_LOG2 + i) % (MAX_LOG2 - MIN_LOG2 + 1) : first;
      if (reverse.exists(key(func, s, addr))) begin
        candidate = reverse[key(func, s, addr)];
        if (!candidate.retired && candidate.answer == XLAT_NORMAL && !candidate.fault &&
            candidate.read_ok && candidate.write_ok) begin
          entry = candidate;
          return candidate.untranslate(addr);
        end
      end
      if (size_log2 != 0) break;
    end
    return 0;
  endfunction

  // Mostly 2 MB pages, as DMA buffers tend to be, with every other size mixed in
  function int random_size();
    int pick;
    pick = rng.range(0, 99);
    if (pick < 20) return 12;
    if (pick < 40) return rng.range(13, 19);
    if (pick < 80) return 21;
    if (pick < 90) return 30;
    return rng.range(20, 29);
  endfunction

  // The test moves an entry to a new translated page, or removes it
  function void retire(fdl_tb_xlat_map entry);
    entry.retired = 1;
    retired_maps[entry.func].push_back(entry);
    entries.delete(key(entry.func, entry.size_log2, entry.untranslated));
    if (reverse.exists(
            key(entry.func, entry.size_log2, entry.translated)
        ) && reverse[key(
            entry.func, entry.size_log2, entry.translated
        )] == entry)
      reverse.delete(key(entry.func, entry.size_log2, entry.translated));
  endfunction

  function fdl_tb_xlat_map remap(fdl_tb_xlat_map entry, longint unsigned translated);
    fdl_tb_xlat_map moved;
    retire(entry);
    moved = map(entry.func, entry.untranslated, translated, entry.size_log2);
    moved.read_ok = entry.read_ok;
    moved.write_ok = entry.write_ok;
    return moved;
  endfunction

  // A DMA may use a mapping while it is current, and a retired one only when
  // the DMA was accepted before the invalidation that removes it completed
  function bit use_ok(fdl_tb_xlat_map entry, longint t_accept, bit fresh_only);
    if (entry == null) return 0;
    if (!entry.retired) return 1;
    if (fresh_only) return 0;
    return entry.inv == null || !entry.inv.done || t_accept < entry.inv.t_done;
  endfunction

  // Expected outcome of a DMA through the page table as it stands
  function bit will_fail(int func, longint unsigned untranslated, bit is_write);
    fdl_tb_xlat_map entry;
    entry = lookup(func, untranslated);
    if (entry == null || entry.fault || entry.answer != XLAT_NORMAL) return 1;
    return is_write ? !entry.write_ok : !entry.read_ok;
  endfunction

  // Invalidations
  function fdl_tb_inv invalidate(int func, longint unsigned base, int size_log2);
    fdl_tb_inv inv;
    tlp_hdr_t  hdr;
    info_inv_t info;
    inv = new();
    inv.func = func;
    inv.size_log2 = size_log2;
    inv.base = base & ~((64'd1 << size_log2) - 1);
    inv.tag = next_inv_tag;
    inv.t_sent = longint'(cycle);
    t_last_inv[func] = longint'(cycle);
    next_inv_tag = (next_inv_tag + 1) % 1024;
    for (int i = 0; retired_maps.exists(func) && i < retired_maps[func].size(); i++) begin
      fdl_tb_xlat_map entry;
      entry = retired_maps[func][i];
      if (entry.inv == null && inv.covers(entry.untranslated, entry.size_log2)) begin
        entry.inv = inv;
        inv.removed.push_back(entry);
      end
    end
    hdr = '0;
    hdr.tlp_type = TLP_INV_REQ;
    hdr.tag = TAG_W'(inv.tag);
    hdr.req_id = 16'd0;
    info = '0;
    info.target = FUNC_W'(func);
    info.size_log2 = 6'(size_log2);
    info.page = 52'(inv.base >> 12);
    hdr.info = info;
    tx_hdr.push_back(hdr);
    tx_data.push_back('0);
    inv_open.push_back(inv);
    inv_all.push_back(inv);
    inv_sent++;
    return inv;
  endfunction

  function int inv_outstanding();
    int count;
    count = 0;
    foreach (inv_open[i]) if (!inv_open[i].done && !inv_open[i].discarded) count++;
    return count;
  endfunction

  // A function reset or a link down drops the queued invalidations without a
  // completion
  function void discard_invalidations(int func);
    foreach (inv_open[i]) begin
      if (func >= 0 && inv_open[i].func != func) continue;
      if (inv_open[i].done) continue;
      inv_open[i].discarded = 1;
      foreach (inv_open[i].removed[m]) inv_open[i].removed[m].inv = null;
    end
  endfunction

  // Message port of the host instance
  function bit tx_pending();
    return tx_hdr.size() > 0;
  endfunction

  function void tx_pop(output tlp_hdr_t hdr, output logic [MSG_DATA_W-1:0] data);
    hdr  = tx_hdr.pop_front();
    data = tx_data.pop_front();
  endfunction

  // Due completions join the queue once a cycle
  function void tick(longint now);
    for (int f = 0; f < NUM_FUNCTIONS; f++) if (dev_cfg.ats_enable[f]) t_last_enabled[f] = now;
    foreach (open_reqs[i]) begin
      fdl_tb_xlat_req req;
      req = open_reqs[i];
      if (req.sent || req.dropped || req.held || now < req.t_due) continue;
      if (hold_all || hold_page.exists(key(req.func, 12, req.page))) continue;
      req.sent = 1;
      completions++;
      tx_hdr.push_back(req.cpl_hdr);
      tx_data.push_back(req.cpl_data);
      if (tag_owner.exists(int'(req.hdr.tag)) && tag_owner[int'(req.hdr.tag)] == req)
        tag_owner.delete(int'(req.hdr.tag));
    end
    while (open_reqs.size() > 0 && (open_reqs[0].sent || open_reqs[0].dropped))
    void'(open_reqs.pop_front());
  endfunction

  // A request of func for the 4 KB page of addr has arrived and is not answered yet
  function bit answer_pending(int func, longint unsigned addr);
    foreach (open_reqs[i]) begin
      if (open_reqs[i].sent || open_reqs[i].dropped || open_reqs[i].func != func) continue;
      if (open_reqs[i].page == (addr & ~64'hFFF)) return 1;
    end
    return 0;
  endfunction

  function void note_dma(fdl_tb_txn txn);
    dma_by_page[key(txn.func, 12, txn.axi_addr)].push_back(txn);
  endfunction

  // The block may give up a request once its timeout has run out, and that timeout runs
  // from the miss that made it, however late the request was sent. The miss came after
  // s_axi accepted a DMA of the same function and page that is still open or has failed,
  // so at least one such DMA must have been accepted a full timeout ago.
  function bit may_have_timed_out(fdl_tb_xlat_req req, longint now);
    longint unsigned page_key;
    page_key = key(req.func, 12, req.page);
    if (!dma_by_page.exists(page_key)) return 0;
    for (int i = 0; i < dma_by_page[page_key].size(); i++) begin
      fdl_tb_txn txn;
      txn = dma_by_page[page_key][i];
      if (txn.t_addr >= req.t_arrive || now - txn.t_addr < longint'(MIN_TIMEOUT)) continue;
      if (!txn.resp_done || txn.resp != AXI_RESP_OKAY || txn.slverr_beats != 0) return 1;
    end
    return 0;
  endfunction

  function int held_count();
    int count;
    count = 0;
    foreach (open_reqs[i]) if (!open_reqs[i].sent && !open_reqs[i].dropped) count++;
    return count;
  endfunction

  function void on_msg_rx(int side, tlp_hdr_t hdr, logic [MSG_DATA_W-1:0] data);
    longint now;
    now = longint'(cycle);
    if (side != HOST) begin
      tb_error($sformatf("dev message port delivered TLP type %02h", hdr.tlp_type));
      return;
    end
    if (hdr.tlp_type == TLP_TRANS_REQ) on_request(hdr, now);
    else on_inv_cpl(hdr, now);
  endfunction

  function void on_request(tlp_hdr_t hdr, longint now);
    fdl_tb_xlat_req req;
    fdl_tb_xlat_map entry;
    info_mem_t mem;
    info_cpl_t info;
    trans_result_t result;
    longint unsigned page_key;
    int tag;
    mem = info_mem_t'(hdr.info);
    req = new();
    req.hdr = hdr;
    req.func = int'(req_function(hdr.req_id));
    req.page = {mem.addr_dw, 2'b00};
    req.t_arrive = now;
    requests++;
    tag = int'(hdr.tag);

    // Request fields
    tb_check(
        hdr.len_dw == 2 && hdr.first_be == 4'hF && hdr.last_be == 4'hF && hdr.vc == 0 &&
             mem.at == AT_UNTRANSLATED && req.page[11:0] == 0 && hdr.req_id[15:6] == 0,
        $sformatf(
        "translation request fields wrong: len %0d be %h/%h vc %0d at %0d addr %0h",
        hdr.len_dw,
        hdr.first_be,
        hdr.last_be,
        hdr.vc,
        mem.at,
        req.page
        ));
    tb_check(tag >= int'(ATS_TAG_BASE) && tag < int'(ATS_TAG_BASE) + NUM_ATS_TAGS, $sformatf(
             "translation request tag %0d outside the translation range", tag));
    // The model clears the bit when a test starts a reset or writes ATS_CTL, and a request
    // the dev sent before the block saw that may still be on its way
    tb_check(dev_cfg.ats_enable[req.func] ||
                 (t_last_enabled[req.func] >= 0 && now - t_last_enabled[req.func] <= 1000),
             $sformatf("translation request from function %0d, which has translation off",
                       req.func));

    // A slot is reused only after its completion or its timeout. The host still holds a
    // request that timed out, and its late answer carries the old generation.
    if (tag_owner.exists(tag)) begin
      fdl_tb_xlat_req owner;
      owner = tag_owner[tag];
      tb_check(may_have_timed_out(owner, now), $sformatf(
               "translation tag %0d reused while the host still holds its request (func %0d page %0h), which cannot have timed out",
               tag,
               owner.func,
               owner.page
               ));
    end
    if (last_gen.exists(tag)) begin
      tb_check(int'(hdr.gen) != last_gen[tag], $sformatf(
               "translation tag %0d reused with the same generation %0d", tag, hdr.gen));
    end
    last_gen[tag] = int'(hdr.gen);

    // One outstanding request per function and page until an invalidation crosses it
    foreach (open_reqs[i]) begin
      fdl_tb_xlat_req other;
      other = open_reqs[i];
      if (other.sent || other.dropped || other.func != req.func || other.page != req.page) continue;
      // An invalidation sent up to a round trip before the request arrived may
      // still have crossed it at the dev side, and the first may have timed out
      tb_check(t_last_inv[req.func] > other.t_arrive - 400 || may_have_timed_out(other, now),
               $sformatf(
               "second translation request for func %0d page %0h while the first is unanswered",
               req.func,
               req.page
               ));
    end
    page_key = key(req.func, 12, req.page);
    requests_per_page[page_key] = requests_per_page.exists(page_key) ?
        requests_per_page[page_key] + 1 : 1;

    // The answer comes from the table as it stands now
    entry = lookup(req.func, req.page);
    result = '0;
    if (entry == null) begin
      result.fault = 1;
      result.size_log2 = 6'd12;
    end else begin
      result.read_ok = entry.read_ok;
      result.write_ok = entry.write_ok;
      result.fault = entry.fault;
      result.size_log2 = 6'(entry.size_log2);
      result.page = 52'(entry.translated >> 12);
      issued[req.func].push_back(entry);
    end
    req.cpl_hdr = '0;
    req.cpl_hdr.tlp_type = TLP_CPLD;
    req.cpl_hdr.len_dw = LEN_W'(2);
    req.cpl_hdr.tag = hdr.tag;
    req.cpl_hdr.gen = hdr.gen;
    req.cpl_hdr.req_id = hdr.req_id;
    req.cpl_hdr.vc = hdr.vc;
    info = '0;
    info.status = CPL_SC;
    info.completer = '0;
    info.byte_count = 13'd8;
    info.lower_addr = '0;
    req.cpl_data = '0;
    req.cpl_data[63:0] = result;
    if (entry != null) begin
      unique case (entry.answer)
        XLAT_STATUS_UR: begin
          info.status = CPL_UR;
          req.cpl_hdr.tlp_type = TLP_CPL;
          req.cpl_hdr.len_dw = '0;
          info.byte_count = '0;
        end
        XLAT_STATUS_CA: begin
          info.status = CPL_CA;
          req.cpl_hdr.tlp_type = TLP_CPL;
          req.cpl_hdr.len_dw = '0;
          info.byte_count = '0;
        end
        XLAT_POISONED: req.cpl_hdr.ep = 1'b1;
        XLAT_BAD_SIZE: req.cpl_data[11:6] = 6'd31;
        XLAT_SHORT: begin
          req.cpl_hdr.len_dw = LEN_W'(1);
          info.byte_count = 13'd4;
        end
        XLAT_NO_ANSWER: req.dropped = 1;
        default: ;
      endcase
    end
    req.cpl_hdr.info = info;
    req.t_due = now + longint'(rng.range(delay_low, delay_high));
    tag_owner[tag] = req;
    if (!req.dropped) open_reqs.push_back(req);
    if (held_count() > int'(max_open)) max_open = held_count();
  endfunction

  // Completions of one function must come back in the order its invalidations
  // arrived. Those of different functions may pass each other.
  function void on_inv_cpl(tlp_hdr_t hdr, longint now);
    fdl_tb_inv inv;
    inv = null;
    foreach (inv_arrival[i]) begin
      if (inv_arrival[i].done || inv_arrival[i].discarded) continue;
      if (inv_arrival[i].func != int'(req_function(hdr.req_id))) continue;
      inv = inv_arrival[i];
      break;
    end
    inv_completed++;
    if (inv == null) begin
      tb_error($sformatf("invalidation completion tag %0d of function %0d with none of it open",
                         hdr.tag, req_function(hdr.req_id)));
      return;
    end
    tb_check(int'(hdr.tag) == inv.tag && int'(hdr.info[5:0]) == inv.func && int'(req_function(
             hdr.req_id)) == inv.func && hdr.vc == 0 && hdr.req_id[15:6] == 0, $sformatf(
             "invalidation completion tag %0d func %0d (requester %0h, vc %0d), expected %s",
             hdr.tag,
             hdr.info[5:0],
             hdr.req_id,
             hdr.vc,
             inv.describe()
             ));
    inv.done   = 1;
    inv.t_done = now;
    while (inv_open.size() > 0 && (inv_open[0].done || inv_open[0].discarded))
    void'(inv_open.pop_front());
    while (inv_arrival.size() > 0 && (inv_arrival[0].done || inv_arrival[0].discarded))
    void'(inv_arrival.pop_front());
  endfunction

  // Host-to-dev flit stream: invalidations of different functions may be
  // reordered by the host's transmit queues, so the order they cross the link
  // in is the order their completions must keep
  function void on_host_wire(tlp_hdr_t hdr);
    if (hdr.tlp_type != TLP_INV_REQ) return;
    foreach (inv_open[i]) begin
      if (inv_open[i].arrived || inv_open[i].tag != int'(hdr.tag)) continue;
      inv_open[i].arrived = 1;
      inv_arrival.push_back(inv_open[i]);
      return;
    end
    tb_error($sformatf("invalidation request tag %0d on the link that the host never sent",
                       hdr.tag));
  endfunction

  // Dev-to-host flit stream: an invalidation completion makes the mappings it
  // removed dead, and a later memory TLP of the function on one is returned
  function fdl_tb_xlat_map on_wire(tlp_hdr_t hdr);
    info_mem_t mem;
    longint unsigned addr;
    int func;
    func = int'(req_function(hdr.req_id));
    if (hdr.tlp_type == TLP_INV_CPL) begin
      foreach (inv_all[i]) begin
        fdl_tb_inv inv;
        inv = inv_all[i];
        if (inv.on_wire || inv.discarded || inv.tag != int'(hdr.tag) || inv.func != func) continue;
        inv.on_wire = 1;
        foreach (inv.removed[m]) inv.removed[m].dead = 1;
        break;
      end
      return null;
    end
    if (hdr.tlp_type != TLP_MWR && hdr.tlp_type != TLP_MRD) return null;
    mem = info_mem_t'(hdr.info);
    if (mem.at != AT_TRANSLATED || !retired_maps.exists(func)) return null;
    addr = {mem.addr_dw, 2'b00};
    stale_checks++;
    for (int m = 0; m < retired_maps[func].size(); m++) begin
      if (retired_maps[func][m].dead && retired_maps[func][m].holds_translated(addr))
        return retired_maps[func][m];
    end
    return null;
  endfunction

  function real miss_rate();
    if (translated_dma == 0) return 0.0;
    return real'(requests) / real'(translated_dma);
  endfunction

  function string summary();
    return $sformatf(
        "MEASURED translation: %0d requests for %0d translated DMA requests, miss rate %0.2f%%, %0d invalidations sent, %0d completed, at most %0d requests open at the host, %0d translated TLPs checked for stale use",
        requests,
        translated_dma,
        100.0 * miss_rate(),
        inv_sent,
        inv_completed,
        max_open,
        stale_checks
    );
  endfunction
endclass
