// Translation and invalidation tests

int ats_percent = 0;
int xlat_size_log2 = 0;
int xlat_small_percent = 0;

// Translation on for a function, with its page table over the host PF BAR
task automatic ats_enable(int func);
  ats_host.fill(func, HOST_PF_BASE, ref_model.cfg[HOST].pf_bar_log2);
  cfg_write(DEV, func, fdl_tb_cfg_model::REG_ATS_CTL, 32'd1);
endtask

// The share of active functions given by +ats_percent gets translation
task automatic ats_setup();
  int order [$];
  int count;
  if (!$value$plusargs("ats_percent=%d", ats_percent) || ats_percent <= 0) return;
  for (int f = 0; f < active_funcs; f++) order.insert(rng.range(0, order.size()), f);
  count = (active_funcs * ats_percent + 50) / 100;
  if (count < 1) count = 1;
  for (int i = 0; i < count; i++) ats_enable(order[i]);
  cfg_wait(20000);
  $display("translation on for %0d of %0d functions", count, active_funcs);
endtask

task automatic ats_bring_up(int funcs, int translated);
  bring_up(funcs);
  for (int f = 0; f < translated; f++) if (!ref_model.cfg[DEV].ats_enable[f]) ats_enable(f);
  cfg_read(DEV, 0, fdl_tb_cfg_model::REG_ATS_CTL);
  cfg_read(DEV, funcs - 1, fdl_tb_cfg_model::REG_ATS_CAP);
  cfg_wait(20000);
endtask

// Picks the untranslated address that reaches the request's host page
function automatic void reach_through_table(fdl_tb_txn txn);
  fdl_tb_xlat_map  entry;
  longint unsigned untranslated;
  if (xlat_size_log2 == 0 && traffic_rng[txn.side].chance(xlat_small_percent))
    untranslated = ats_host.reach(txn.func, txn.addr, 12, entry);
  else untranslated = 0;
  if (untranslated == 0) untranslated = ats_host.reach(txn.func, txn.addr, xlat_size_log2, entry);
  if (untranslated == 0) begin
    tb_error($sformatf("no mapping of func %0d reaches %0h", txn.func, txn.addr));
    return;
  end
  txn.axi_addr = untranslated;
endfunction

function automatic fdl_tb_txn xlat_txn(bit is_write, int func, int size, int size_log2);
  fdl_tb_txn txn;
  xlat_size_log2 = size_log2;
  txn = make_txn(DEV, is_write, func, 0, 0, 0, size, 4);
  xlat_size_log2 = 0;
  return txn;
endfunction

// Moves a request to its own bytes of the same page
function automatic void place(fdl_tb_txn txn, int offset, int size);
  longint unsigned axi_page;
  longint unsigned far_page;
  axi_page = txn.axi_addr & ~64'hFFF;
  far_page = txn.addr & ~64'hFFF;
  if (txn.is_write) begin
    txn.set_write_range(far_page + longint'(offset), size);
    txn.wdata = new[size];
    foreach (txn.wdata[i]) txn.wdata[i] = 8'(rng.next32());
  end else begin
    txn.set_read_range(far_page + longint'(offset), size);
  end
  txn.axi_addr = axi_page + longint'(offset);
endfunction

function automatic fdl_tb_txn page_txn(fdl_tb_txn first, bit is_write, int offset, int size);
  fdl_tb_txn txn;
  txn = new(DEV, is_write);
  txn.addr = first.addr;
  txn.axi_addr = first.axi_addr;
  txn.func = first.func;
  txn.tc = first.tc;
  txn.axi_id = AXI_ID_W'(rng.range(0, 15));
  place(txn, offset, size);
  return txn;
endfunction

// A request through a given 4 KB mapping
function automatic fdl_tb_txn entry_txn(fdl_tb_xlat_map entry, bit is_write, int offset, int size);
  fdl_tb_txn txn;
  txn = new(DEV, is_write);
  txn.addr = entry.translated;
  txn.axi_addr = entry.untranslated;
  txn.func = entry.func;
  txn.tc = 0;
  txn.axi_id = AXI_ID_W'(rng.range(0, 15));
  place(txn, offset, size);
  return txn;
endfunction

function automatic longint unsigned page_key(fdl_tb_txn txn);
  return fdl_tb_ats_host::key(txn.func, 12, txn.axi_addr & ~64'hFFF);
endfunction

function automatic int page_requests(fdl_tb_txn txn);
  return ats_host.requests_per_page.exists(page_key(txn)) ?
      ats_host.requests_per_page[page_key(txn)] : 0;
endfunction

task automatic wait_requests(fdl_tb_txn txn, int count, int timeout);
  int waited;
  waited = 0;
  while (page_requests(
      txn
  ) < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  tb_check(page_requests(txn) >= count, $sformatf(
           "%0d translation requests for %s after %0d cycles, %0d expected",
           page_requests(
               txn
           ),
           txn.describe(),
           timeout,
           count
           ));
endtask

// Moves a mapping to a free host page; requests in flight may land on either
task automatic remap_page(fdl_tb_xlat_map entry, output fdl_tb_xlat_map moved);
  longint page;
  page = ref_model.alloc_page(HOST, 0, rng);
  if (page < 0) fail_now("no free host page to remap to");
  moved = ats_host.remap(entry, longint'(page) << 12);
  ref_model.remap_inflight(entry, moved);
endtask

task automatic inv_wait(fdl_tb_inv inv, int timeout);
  int waited;
  waited = 0;
  while (!inv.done && !inv.discarded && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  tb_check(inv.done || inv.discarded, $sformatf(
           "%s not completed after %0d cycles", inv.describe(), timeout));
endtask

task automatic inv_send(int func, longint unsigned base, int size_log2, output fdl_tb_inv inv);
  while (ats_host.inv_outstanding() >= INV_QUEUE_DEPTH) @(posedge clk);
  inv = ats_host.invalidate(func, base, size_log2);
endtask

task automatic ats_finish(int timeout);
  int waited;
  waited = 0;
  while ((ats_host.inv_outstanding() > 0 || ats_host.held_count() > 0) && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  tb_check(ats_host.inv_outstanding() == 0, $sformatf(
           "%0d invalidations never completed", ats_host.inv_outstanding()));
  tb_check(ats_host.held_count() == 0, "translation completions still held by the host model");
  drain(40000);
endtask

// Hits, misses and merges through pages of every size
task automatic test_ats_hits();
  int large_hits;
  ats_bring_up(4, 4);
  large_hits = 0;
  for (int s = 12; s <= 30; s++) begin
    fdl_tb_txn first;
    fdl_tb_txn txns[$];
    int func;
    func  = s % 4;
    first = xlat_txn(1, func, 512, s);
    if (first == null) fail_now("no free host page");
    place(first, 0, 512);
    txns.push_back(first);
    txns.push_back(page_txn(first, 1, 1024, 256));
    txns.push_back(page_txn(first, 1, 2048, 300));
    txns.push_back(page_txn(first, 0, 3072, 512));

    // Every miss on one page waits for one request
    ats_host.hold_page[page_key(first)] = 1;
    foreach (txns[i]) issue(txns[i]);
    wait_requests(first, 1, 4000);
    wait_cycles(600);
    tb_check(page_requests(first) == 1, $sformatf(
             "%0d translation requests for one page while its first was unanswered (size 2^%0d)",
             page_requests(
                 first
             ),
             s
             ));
    ats_host.hold_page.delete(page_key(first));
    drain(20000);

    // Another 4 KB page of a large page is served by the same entry
    if (s > 12) begin
      fdl_tb_txn other;
      int earlier;
      fdl_tb_xlat_map entry;
      int span;
      other = null;
      entry = first.xmap;
      span  = (s >= 20) ? 256 : (1 << (s - 12));
      for (int tries = 0; tries < 64 && other == null; tries++) begin
        longint unsigned far_page;
        far_page = (entry.translated >> 12) + longint'(rng.range(0, span - 1));
        if (far_page == (first.addr >> 12) || !ref_model.take_page(HOST, 0, far_page)) continue;
        other = new(DEV, 0);
        other.addr = far_page << 12;
        other.axi_addr = entry.untranslate(other.addr);
        other.func = func;
        other.axi_id = AXI_ID_W'(rng.range(0, 15));
        place(other, 256, 1024);
      end
      if (other != null) begin
        earlier = page_requests(other);
        issue(other);
        drain(20000);
        if (page_requests(other) == earlier) large_hits++;
        $display("size 2^%0d: %0d requests for another page of the same mapping", s, page_requests(
                 other) - earlier);
      end
    end
  end

  // Random traffic through every size
  traffic(DEV, 300, 4, 4096, 1);
  drain(60000);
  $display("%0d of 18 large pages served another 4 KB page without a request", large_hits);
  tb_check(ats_host.requests < ats_host.translated_dma, "no translated DMA hit the cache");
  ats_finish(20000);
endtask

// 32 requests outstanding and more misses waiting for a slot. The DMA bridge
// holds at most 16 reads and 8 writes waiting, so 16 slots are first left
// orphaned by a reset of VF 1 with its answers held. Every other request comes
// from its own function, so no function's order holds back another's miss.
task automatic test_ats_outstanding();
  localparam int VF_RESET = 1;
  fdl_tb_txn doomed[$];
  fdl_tb_txn waiting[$];
  fdl_tb_cfg_req poll;
  bit done;
  ats_bring_up(26, 26);
  max_outstanding[DEV] = 64;
  ats_host.hold_all = 1;
  for (int i = 0; i < 16; i++) begin
    fdl_tb_txn txn;
    txn = xlat_txn(0, VF_RESET, 256, 12);
    if (txn == null) fail_now("no free host page");
    txn.axi_id = AXI_ID_W'(i);
    doomed.push_back(txn);
    issue(txn);
  end
  wait_idle_requests(16, 6000);
  tb_check(ats_host.held_count() == 16, $sformatf(
           "%0d translation requests for 16 reads of VF %0d", ats_host.held_count(), VF_RESET));

  // The reset fails the waiting reads and leaves their slots orphaned
  ref_model.func_disrupt(DEV, VF_RESET);
  cfg_write(DEV, VF_RESET, fdl_tb_cfg_model::REG_DEVCTL, 32'h8000);
  cfg_wait(10000);
  for (int i = 0; i < 24; i++) begin
    fdl_tb_txn txn;
    txn = xlat_txn(i >= 16, 2 + i, 256, 12);
    if (txn == null) fail_now("no free host page");
    txn.axi_id = AXI_ID_W'(16 + i);
    waiting.push_back(txn);
    issue(txn);
  end
  wait_idle_requests(32, 6000);
  wait_cycles(1500);
  $display("%0d translation requests held by the host", ats_host.held_count());
  tb_check(ats_host.held_count() == NUM_ATS_TAGS, $sformatf(
           "%0d translation requests outstanding with 8 misses waiting, %0d expected",
           ats_host.held_count(), NUM_ATS_TAGS));
  foreach (waiting[i]) begin
    tb_check(!waiting[i].resp_done, {"request finished without its translation: ",
                                     waiting[i].describe()});
  end

  // Late answers of the reset VF are dropped, then the waiting misses go out
  ats_host.hold_all = 0;
  drain(40000);
  tb_check(ats_host.requests == 40, $sformatf("%0d translation requests for 40 pages",
                                              ats_host.requests));
  done = 0;
  while (!done) begin
    poll = new(0, VF_RESET, fdl_tb_cfg_model::REG_ID, '0, 4'hF);
    poll.status_any = 1;
    u_host_msg.push(poll);
    while (!poll.done) @(posedge clk);
    if (poll.status == CPL_SC) done = 1;
    else wait_cycles(32);
  end
  ref_model.cfg[DEV].reset_function(VF_RESET);
  ref_model.unsure[DEV][VF_RESET] = 0;
  ats_finish(20000);
endtask

task automatic wait_idle_requests(int count, int timeout);
  int waited;
  waited = 0;
  while (ats_host.held_count() < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
endtask

// Failed translations and missing permissions end the DMA with SLVERR
task automatic test_ats_faults();
  xlat_answer_e answers[$];
  ats_bring_up(4, 4);

  // Function 3 times out after 1,024 cycles
  cfg_write(DEV, 3, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  answers = '{XLAT_STATUS_UR, XLAT_STATUS_CA, XLAT_POISONED, XLAT_BAD_SIZE, XLAT_SHORT};
  for (int round = 0; round < 11; round++) begin
    fdl_tb_txn write;
    fdl_tb_txn read;
    fdl_tb_txn again;
    fdl_tb_xlat_map entry;
    int func;
    func  = (round == 10) ? 3 : round % 3;
    write = xlat_txn(1, func, 256, 12);
    if (write == null) fail_now("no free host page");
    place(write, 0, 256);
    read  = page_txn(write, 0, 1024, 256);
    again = page_txn(write, 1, 2048, 128);
    entry = ats_host.lookup(func, write.axi_addr);
    unique case (round)
      0, 1, 2, 3, 4: entry.answer = answers[round];
      5: entry.fault = 1;
      6: entry.write_ok = 0;
      7: entry.read_ok = 0;
      8: begin
        entry.write_ok = 0;
        entry.read_ok  = 0;
      end
      9: ats_host.retire(entry);
      default: entry.answer = XLAT_NO_ANSWER;
    endcase
    issue(read);
    drain(20000);
    issue(write);
    drain(20000);
    issue(again);
    drain(20000);
    tb_check(read.resp_done && write.resp_done && again.resp_done, "faulting requests never ended");
    // A failure installs nothing, so every request asks again
    if (round < 6 || round >= 9)
      tb_check(page_requests(write) >= 3, $sformatf(
               "%0d translation requests for three requests after a failure (round %0d)",
               page_requests(
                   write
               ),
               round
               ));
    $display("round %0d: read %s, write %s, %0d requests", round,
             read.resp == AXI_RESP_OKAY && read.slverr_beats == 0 ? "OKAY" : "SLVERR",
             write.resp == AXI_RESP_OKAY ? "OKAY" : "SLVERR", page_requests(write));
  end

  // Good traffic goes on afterwards
  traffic(DEV, 100, 4, 2048, 1);
  drain(40000);
  ats_finish(20000);
endtask

// Remaps and invalidations under random translated traffic
task automatic test_ats_inv_traffic();
  ats_bring_up(4, 4);
  xlat_small_percent = 40;
  fork
    traffic(DEV, 500, 4, 2048, 1);
    begin
      for (int round = 0; round < 40; round++) begin
        fdl_tb_xlat_map entry;
        fdl_tb_xlat_map moved;
        fdl_tb_inv inv;
        wait_cycles(rng.range(50, 400));

        // A whole large range, which removes nothing the model knows of
        if (round % 5 == 4) begin
          inv_send(rng.range(0, 3), fdl_tb_ats_host::region(rng.range(0, 3), 30), 30, inv);
          continue;
        end

        // A page in use, so requests in flight hold the old translation
        entry = null;
        foreach (ref_model.all_txns[i]) begin
          fdl_tb_txn txn;
          txn = ref_model.all_txns[i];
          if (!txn.translated || txn.resp_done || txn.xmap == null || txn.xmap.retired ||
              txn.xmap.size_log2 != 12 || !ref_model.remap_safe(
                  txn.xmap
              ))
            continue;
          entry = txn.xmap;
          break;
        end
        if (entry == null) continue;
        remap_page(entry, moved);
        inv_send(entry.func, entry.untranslated, 12, inv);
      end
    end
  join
  drain(60000);
  ats_finish(40000);
endtask

// An invalidation while stale writes are accepted on AW and their data is
// held back, so none of them is in a flit yet
task automatic test_ats_inv_race();
  fdl_tb_txn stale[$];
  fdl_tb_txn first;
  fdl_tb_txn after;
  fdl_tb_xlat_map entry;
  fdl_tb_xlat_map moved;
  fdl_tb_inv inv;
  int waited;
  ats_bring_up(4, 2);

  // The translation is in the cache before the race
  first = xlat_txn(1, 0, 256, 12);
  place(first, 0, 256);
  issue(first);
  drain(20000);
  entry = first.xmap;
  ref_model.retire_page(entry.translated >> 12);

  u_dev_dma.w_gap = 100;
  for (int i = 0; i < 3; i++) begin
    fdl_tb_txn txn;
    txn = entry_txn(entry, 1, 1024 + 1024 * i, 512);
    stale.push_back(txn);
    issue(txn);
  end
  waited = 0;
  while (!(stale[0].addr_done && stale[1].addr_done && stale[2].addr_done) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(100);
  foreach (stale[i]) begin
    tb_check(stale[i].addr_done && stale[i].tlps_on_wire == 0, $sformatf(
             "race not set up, write accepted %0d and %0d TLPs sent: %s", stale[i].addr_done,
             stale[i].tlps_on_wire, stale[i].describe()));
  end

  // Remap and invalidate while they wait, then let the data go
  remap_page(entry, moved);
  inv_send(0, entry.untranslated, 12, inv);
  wait_cycles(400);
  u_dev_dma.w_gap = 10;
  inv_wait(inv, 20000);
  drain(20000);
  foreach (stale[i]) begin
    $display("stale write %0d landed on the %s page", i, stale[i].landed_on == 0 ? "old" : "new");
  end

  // Requests after the completion use the new page only
  after = entry_txn(moved, 1, 0, 512);
  issue(after);
  after = entry_txn(moved, 0, 2048, 512);
  issue(after);
  drain(20000);
  ats_finish(20000);
endtask

// An invalidation that overtakes the translation completion of its page
task automatic test_ats_inv_overtake();
  fdl_tb_txn write;
  fdl_tb_txn read;
  fdl_tb_xlat_map entry;
  fdl_tb_xlat_map moved;
  fdl_tb_inv inv;
  ats_bring_up(2, 2);
  for (int round = 0; round < 6; round++) begin
    write = xlat_txn(1, round % 2, 512, 12);
    place(write, 0, 512);
    read = page_txn(write, 0, 2048, 256);
    entry = ats_host.lookup(write.func, write.axi_addr);
    ats_host.hold_page[page_key(write)] = 1;
    issue(write);
    issue(read);
    wait_requests(write, 1, 4000);

    // The old answer is held while the page moves
    write.fresh_only = 1;
    read.fresh_only  = 1;
    remap_page(entry, moved);
    inv_send(write.func, entry.untranslated, 12, inv);
    inv_wait(inv, 10000);
    tb_check(!write.resp_done && !read.resp_done, "requests finished without a translation");
    ats_host.hold_page.delete(page_key(write));
    wait_requests(write, 2, 4000);
    drain(20000);
  end
  ats_finish(20000);
endtask

// A full queue of 32 invalidations while a stale write waits in the parking
// store behind an earlier strict write of its function and VC, whose answer is
// held, and the host keeps posting writes. A read is no longer held by another
// read's miss, so the stale request is a write.
task automatic test_ats_inv_burst();
  fdl_tb_txn first;
  fdl_tb_txn holder;
  fdl_tb_txn stale;
  fdl_tb_xlat_map entry;
  fdl_tb_xlat_map moved;
  fdl_tb_inv invs[$];
  fdl_tb_inv inv;
  int landed;
  bit host_done;
  ats_bring_up(4, 2);

  first = xlat_txn(0, 0, 256, 12);
  place(first, 0, 256);
  issue(first);
  drain(20000);
  entry = first.xmap;
  ref_model.retire_page(entry.translated >> 12);

  holder = xlat_txn(1, 0, 256, 12);
  holder.axi_id = AXI_ID_W'(8);
  ats_host.hold_page[page_key(holder)] = 1;
  issue(holder);
  wait_requests(holder, 1, 4000);
  stale = entry_txn(entry, 1, 1024, 512);
  stale.axi_id = AXI_ID_W'(9);
  issue(stale);
  wait_cycles(300);
  tb_check(stale.addr_done && stale.tlps_on_wire == 0, {
           "stale write not held behind the strict miss of its function: ", stale.describe()});

  // 32 invalidations, the stale page first
  remap_page(entry, moved);
  inv_send(0, entry.untranslated, 12, inv);
  invs.push_back(inv);
  for (int i = 1; i < INV_QUEUE_DEPTH; i++) begin
    int func;
    func = rng.range(0, 3);
    inv_send(func, fdl_tb_ats_host::region(func, 12) + (longint'(rng.range(0, 255)) << 12),
             rng.range(12, 30), inv);
    invs.push_back(inv);
  end

  // Host writes keep landing while the queue is full
  landed = ref_model.writes_landed;
  write_percent = 100;
  host_done = 0;
  fork
    begin
      traffic(HOST, 120, 64, 512, 4);
      host_done = 1;
    end
  join_none
  wait_cycles(3000);
  tb_check(ref_model.writes_landed > landed + 20, $sformatf(
           "only %0d host writes landed while the invalidation queue was full",
           ref_model.writes_landed - landed));
  ats_host.hold_page.delete(page_key(holder));
  foreach (invs[i]) inv_wait(invs[i], 20000);
  while (!host_done) @(posedge clk);
  drain(60000);
  ats_finish(20000);
endtask

// DMAs hit the stale entry while the invalidation walks the sets
task automatic test_ats_inv_walk();
  fdl_tb_txn round_txns[$];
  int stale_uses;
  ats_bring_up(4, 4);
  stale_uses = 0;
  for (int round = 0; round < 8; round++) begin
    fdl_tb_txn first;
    fdl_tb_xlat_map entry;
    fdl_tb_xlat_map moved;
    fdl_tb_inv inv;
    first = xlat_txn(1, round % 4, 128, 12);
    place(first, 3968, 128);
    issue(first);
    drain(20000);
    entry = first.xmap;
    ref_model.retire_page(entry.translated >> 12);
    remap_page(entry, moved);
    inv_send(entry.func, entry.untranslated, 12, inv);
    for (int k = 0; k < 12; k++) begin
      fdl_tb_txn txn;
      wait_cycles(rng.range(6, 18));
      txn = entry_txn(moved, k != 5, 320 * k, 256);
      round_txns.push_back(txn);
      issue(txn);
    end
    inv_wait(inv, 20000);
    drain(20000);
  end
  foreach (round_txns[i]) if (round_txns[i].landed_on == 1) stale_uses++;
  $display("%0d of %0d requests sent during an invalidation used the old translation", stale_uses,
           round_txns.size());
  ats_finish(20000);
endtask

// A VF reset with its translation outstanding, another VF missing on the same
// untranslated page, and the reset VF's late completion
task automatic test_ats_vf_reset();
  localparam int VF_RESET = 2;
  localparam int VF_OTHER = 3;
  fdl_tb_txn doomed;
  fdl_tb_txn write;
  fdl_tb_txn read;
  fdl_tb_xlat_map entry;
  fdl_tb_xlat_map other;
  fdl_tb_cfg_req poll;
  longint page;
  longint start;
  bit done;
  ats_bring_up(4, 4);
  cfg_write(DEV, VF_RESET, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);

  doomed = xlat_txn(1, VF_RESET, 256, 12);
  place(doomed, 0, 256);
  entry = ats_host.lookup(VF_RESET, doomed.axi_addr);
  ats_host.hold_page[page_key(doomed)] = 1;
  issue(doomed);
  wait_requests(doomed, 1, 4000);

  // Reset the VF while its translation is held at the host
  ref_model.func_disrupt(DEV, VF_RESET);
  ats_host.discard_invalidations(VF_RESET);
  start = longint'(cycle);
  cfg_write(DEV, VF_RESET, fdl_tb_cfg_model::REG_DEVCTL, 32'h8000);
  cfg_wait(10000);

  // The other VF maps the same untranslated page somewhere else
  page = ref_model.alloc_page(HOST, 0, rng);
  if (page < 0) fail_now("no free host page");
  other = ats_host.map(VF_OTHER, entry.untranslated, longint'(page) << 12, 12);
  write = entry_txn(other, 1, 512, 512);
  read = entry_txn(other, 0, 2048, 256);
  ats_host.hold_page[page_key(write)] = 1;
  issue(write);
  issue(read);
  wait_requests(write, 1, 4000);

  // Late completion first, then the other VF's own
  ats_host.hold_page.delete(page_key(doomed));
  wait_cycles(400);
  ats_host.hold_page.delete(page_key(write));
  drain(20000);

  // The reset ends and the VF answers again
  done = 0;
  while (!done && longint'(cycle) - start < 20000) begin
    poll = new(0, VF_RESET, fdl_tb_cfg_model::REG_ID, '0, 4'hF);
    poll.status_any = 1;
    u_host_msg.push(poll);
    while (!poll.done) @(posedge clk);
    if (poll.status == CPL_SC) done = 1;
    else wait_cycles(32);
  end
  tb_check(done, "reset VF never answered again");
  ref_model.cfg[DEV].reset_function(VF_RESET);
  ref_model.unsure[DEV][VF_RESET] = 0;
  cfg_read(DEV, VF_RESET, fdl_tb_cfg_model::REG_ATS_CTL);
  cfg_wait(10000);
  traffic(DEV, 80, 4, 1024, 1);
  drain(40000);
  ats_finish(20000);
endtask

// Reads of several functions share ARIDs while one of them waits on a miss
task automatic test_ats_shared_arid();
  fdl_tb_txn held;
  fdl_tb_txn same_id[$];
  fdl_tb_txn other_id[$];
  int waited;
  bit others_done;
  ats_bring_up(4, 4);
  max_outstanding[DEV] = 64;

  // Pages of functions 2 and 3 are translated ahead
  for (int i = 0; i < 6; i++) begin
    fdl_tb_txn warm;
    warm = xlat_txn(1, 2 + i % 2, 64, 30);
    issue(warm);
  end
  drain(20000);

  held = xlat_txn(0, 1, 512, 12);
  held.axi_id = AXI_ID_W'(5);
  ats_host.hold_page[page_key(held)] = 1;
  issue(held);
  wait_requests(held, 1, 4000);
  for (int i = 0; i < 4; i++) begin
    fdl_tb_txn txn;
    txn = xlat_txn(0, 2 + i % 2, 256, 30);
    txn.axi_id = AXI_ID_W'(5);
    same_id.push_back(txn);
    issue(txn);
    txn = xlat_txn(0, 0, 256, 30);
    txn.axi_id = AXI_ID_W'(6 + i);
    other_id.push_back(txn);
    issue(txn);
    txn = make_txn(DEV, 0, 2 + i % 2, 0, 0, 0, 384, 4);
    txn.axi_id = AXI_ID_W'(5);
    same_id.push_back(txn);
    issue(txn);
  end

  // Function 0 has no read with the held ARID, so its reads finish while the
  // held ARID waits. Functions 1 to 3 keep their own order behind ARID 5.
  waited = 0;
  others_done = 0;
  while (!others_done && waited < 6000) begin
    @(posedge clk);
    waited++;
    others_done = 1;
    foreach (other_id[i]) if (!other_id[i].resp_done) others_done = 0;
  end
  tb_check(others_done, "reads of other ARIDs waited behind a held translation");
  foreach (same_id[i]) begin
    tb_check(!same_id[i].resp_done && same_id[i].beats_seen == 0, {
             "read returned ahead of an earlier read of its ARID: ", same_id[i].describe()});
  end
  ats_host.hold_page.delete(page_key(held));
  drain(20000);
  ats_finish(20000);
endtask
