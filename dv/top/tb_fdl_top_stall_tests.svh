// DMA reads and translation requests beside functions stalled on VC0

// A request of a function that is not stalled must end within this many cycles of its
// issue on s_axi. It waits only for its own translation or completion and for the link. A
// requester at timeout code 0 must see either within 1,024 cycles, and we allow three
// such periods for the round trip, the request's turn among those issued with it, and its
// data leaving.
localparam int STALL_BOUND = 3000;
localparam int STALL_XLAT_DELAY = 40;
// A VC is stalled once none of its posted TLPs has gone out for 256 cycles, and we give
// the report 64 more
localparam int STALL_SEEN = 320;
// Completion timeout at code 0, and the span after it in which the timeout is detected
localparam int STALL_TIMEOUT = 1024;
localparam int STALL_DETECT = 1025;
// AW to miss and timeout to B response each take a few pipeline cycles
localparam int STALL_SLACK = 64;
localparam int STALL_LATEST = STALL_TIMEOUT + STALL_DETECT + STALL_SLACK;
localparam int STALL_VFS = 8;
localparam int STALL_VF_READS = 4;
localparam int STALL_VF_READ_BYTES = 2048;
localparam int STALL_READ_GAP = 8;
localparam int STALL_READS_INTO_HOLD = 800;
localparam int STALL_PF_READS = 16;
localparam int STALL_PF_READ_BYTES = 512;
localparam int STALL_PF_GAP = 20;
localparam int STALL_PF_AFTER = 600;
// Twelve writes open per VF keeps the eight within the bridge's 128 write entries
localparam int STALL_OPEN_WRITES = 12;

// Pieces of 256 bytes that a read is split into
function automatic int stall_pieces(fdl_tb_txn read);
  return int'(((read.end_addr() - 1) >> 8) - (read.addr >> 8)) + 1;
endfunction

// A 128-byte write through a 4 KB mapping of its own, so that its lookup misses
task automatic stall_xlat_write(int func, int tc, output fdl_tb_txn txn);
  xlat_size_log2 = 12;
  txn = make_txn(DEV, 1, func, tc, 0, 0, 128, 128);
  xlat_size_log2 = 0;
  if (txn == null) fail_now($sformatf("no free host page for a write of function %0d", func));
  txn.expect_miss = 1;
endtask

function automatic int stall_open_count(fdl_tb_txn list[$]);
  int count;
  count = 0;
  foreach (list[i]) if (!list[i].resp_done) count++;
  return count;
endfunction

function automatic longint stall_last_end(fdl_tb_txn list[$]);
  longint last;
  last = -1;
  foreach (list[i]) if (list[i].resp_done && list[i].t_resp > last) last = list[i].t_resp;
  return last;
endfunction

task automatic stall_wait_ended(fdl_tb_txn list[$], longint deadline);
  while (!room_all_ended(list) && longint'(cycle) <= deadline) @(posedge clk);
endtask

// Every request of list must have ended OKAY within bound of its issue, and a read must
// have sent each of its pieces
function automatic void stall_check_bound(string name, fdl_tb_txn list[$], int bound);
  int accepted;
  int sent;
  int late;
  longint worst;
  accepted = 0;
  sent = 0;
  late = 0;
  worst = 0;
  foreach (list[i]) begin
    fdl_tb_txn txn;
    longint latency;
    bit pieces_ok;
    txn = list[i];
    if (txn.addr_done) accepted++;
    sent += txn.tlps_on_wire;
    latency = (txn.resp_done ? txn.t_resp : longint'(cycle)) - iso_issued[txn.uid];
    if (latency > worst) worst = latency;
    pieces_ok = txn.is_write || txn.tlps_on_wire == stall_pieces(txn);
    if (!txn.resp_done || txn.resp != AXI_RESP_OKAY || txn.slverr_beats != 0 || !pieces_ok ||
        latency > longint'(bound)) begin
      late++;
      if (late <= 4)
        $display("  %s: issued %0d, accepted %0d, %0d TLPs sent, %s", txn.describe(),
                 iso_issued[txn.uid], txn.addr_done ? txn.t_addr : -1, txn.tlps_on_wire,
                 txn.resp_done ? $sformatf("ended %s at %0d", txn.resp == AXI_RESP_OKAY ?
                                           "OKAY" : "SLVERR", txn.t_resp) : "open");
    end
  end
  $display("MEASURED %s: s_axi accepted %0d of %0d requests, %0d TLPs sent, worst %0d cycles from issue to response (bound %0d), %0d late or failed",
           name, accepted, list.size(), sent, worst, bound, late);
  tb_check(list.size() > 0, {name, ": no request was issued"});
  tb_check(late == 0, $sformatf("%s: %0d of %0d requests did not end OKAY within %0d cycles",
                                name, late, list.size(), bound));
endfunction

// Reads of each function of funcs, one every STALL_READ_GAP cycles in turn, each function
// on ARIDs of its own
task automatic stall_issue_reads(int funcs[$], ref fdl_tb_txn reads[$]);
  for (int k = 0; k < STALL_VF_READS; k++) begin
    foreach (funcs[i]) begin
      fdl_tb_txn txn;

      // The streams draw pages at the rising edge, so the reads draw theirs at the falling
      // one and every simulator gets the same traffic
      @(negedge clk);
      txn = make_txn(DEV, 0, funcs[i], 0, 0, 0, STALL_VF_READ_BYTES, STALL_VF_READ_BYTES);
      if (txn == null) fail_now($sformatf("no free host page for a read of VF %0d", funcs[i]));
      `ROOM_ISSUE(txn, 128 + STALL_VF_READS * (funcs[i] - 1) + k, reads);
      wait_cycles(STALL_READ_GAP - 1);
    end
  end
endtask

// Writes of func queued for the link before the first of reads was accepted and still
// not on it
function automatic int stall_writes_ahead(int func, fdl_tb_txn reads[$]);
  longint first;
  int ahead;
  first = -1;
  foreach (reads[i]) if (first < 0 || reads[i].t_addr < first) first = reads[i].t_addr;
  ahead = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != DEV || txn.func != func || !txn.is_write) continue;
    if (txn.resp_done && txn.resp == AXI_RESP_OKAY && txn.t_resp < first && txn.tlps_on_wire == 0)
      ahead++;
  end
  return ahead;
endfunction

function automatic int stall_requests_at_host(fdl_tb_txn list[$]);
  int count;
  count = 0;
  foreach (list[i]) count += page_requests(list[i]);
  return count;
endfunction

// Waits until no TLP of list has gone on the link for quiet cycles
task automatic stall_wait_quiet(string name, fdl_tb_txn list[$], int quiet);
  longint start;
  longint changed;
  int sent;
  start = longint'(cycle);
  changed = start;
  sent = np_sent(list);
  while (longint'(cycle) - changed < longint'(quiet) &&
         longint'(cycle) < start + longint'(STALL_BOUND)) begin
    @(posedge clk);
    if (np_sent(list) != sent) begin
      sent = np_sent(list);
      changed = longint'(cycle);
    end
  end
  if (longint'(cycle) - changed < longint'(quiet))
    fail_now($sformatf("%s: the writes kept going out for %0d cycles after the hold", name,
                       STALL_BOUND));
endtask

function automatic longint stall_last_accept(fdl_tb_txn list[$]);
  longint last;
  last = -1;
  foreach (list[i]) if (list[i].addr_done && list[i].t_addr > last) last = list[i].t_addr;
  return last;
endfunction

// Every write of list must have ended SLVERR at its translation's timeout. The timeout
// runs from the miss, a few cycles after the AW, and is detected within STALL_DETECT
// cycles of expiring.
function automatic void stall_check_timeouts(string name, fdl_tb_txn list[$]);
  longint earliest;
  longint latest;
  int bad;
  earliest = -1;
  latest = -1;
  bad = 0;
  foreach (list[i]) begin
    fdl_tb_txn txn;
    longint waited;
    txn = list[i];
    waited = (txn.addr_done && txn.resp_done) ? txn.t_resp - txn.t_addr : -1;
    if (waited >= 0 && (earliest < 0 || waited < earliest)) earliest = waited;
    if (waited > latest) latest = waited;
    if (waited < longint'(STALL_TIMEOUT) || txn.resp != AXI_RESP_SLVERR ||
        waited > longint'(STALL_LATEST)) begin
      bad++;
      if (bad <= 4)
        $display("  %s: accepted %0d, %s", txn.describe(), txn.addr_done ? txn.t_addr : -1,
                 txn.resp_done ? $sformatf("ended %s at %0d", txn.resp == AXI_RESP_OKAY ?
                                           "OKAY" : "SLVERR", txn.t_resp) : "open");
    end
  end
  $display("MEASURED %s: %0d of %0d writes ended SLVERR in the window, from %0d to %0d cycles after their AW (window %0d to %0d)",
           name, list.size() - bad, list.size(), earliest, latest, STALL_TIMEOUT,
           STALL_LATEST);
  tb_check(list.size() > 0, {name, ": no request was issued"});
  tb_check(bad == 0, $sformatf(
           "%s: %0d of %0d writes did not end SLVERR between %0d and %0d cycles after their AW",
           name, bad, list.size(), STALL_TIMEOUT, STALL_LATEST));
endfunction

// Every request of list must have ended OKAY, and a write must have landed
function automatic void stall_check_landed(string name, fdl_tb_txn list[$]);
  int failed;
  failed = 0;
  foreach (list[i]) begin
    fdl_tb_txn txn;
    txn = list[i];
    if (!txn.resp_done || txn.resp != AXI_RESP_OKAY || txn.slverr_beats != 0 ||
        (txn.is_write && !txn.landed)) begin
      failed++;
      if (failed <= 4) $display("  did not end well: %s", txn.describe());
    end
  end
  $display("MEASURED %s: %0d requests, %0d did not end OKAY or land", name, list.size(), failed);
  tb_check(failed == 0, $sformatf("%s: %0d of %0d requests did not end OKAY or land", name,
                                  failed, list.size()));
endfunction

// Each request of list must have had its translation request answered by the host
function automatic void stall_check_requested(string name, fdl_tb_txn list[$]);
  int requested;
  requested = 0;
  foreach (list[i]) if (page_requests(list[i]) > 0) requested++;
  $display("MEASURED %s: %0d of %0d pages had a translation request at the host", name,
           requested, list.size());
  tb_check(requested == list.size(), $sformatf(
           "%s: only %0d of %0d translation requests reached the host", name, requested,
           list.size()));
endfunction

// VF 1 and VF 2 translate, VF 1 at timeout code 0, and the host answers each translation
// 40 cycles after it arrives. VF 1 fills the posted VC0 credits with writes to one page it
// has translated, and once they have stopped for long enough to stall it, it misses on 16
// pages, one every 60 cycles. That keeps it within its 16 lookup ids and 16 slots, so each
// miss comes a few cycles after its AW. None of those requests may reach the host during
// the stall, and each write must end SLVERR at the timeout counted from its miss, with a
// completion timeout logged on VF 1. Meanwhile VF 2 misses on 8 pages with writes on VC1,
// and its requests must be answered and its writes end OKAY within STALL_BOUND. After the
// release VF 1's queued writes land, and 8 new misses of VF 1 must be answered, end OKAY
// and land.
task automatic test_stall_atc_port();
  localparam int HELD_VF = 1;
  localparam int OTHER_VF = 2;
  localparam int PAGE_WRITES = 40;
  localparam int PAGE_GAP = 4;
  localparam int MISS_WRITES = 16;
  localparam int MISS_GAP = 60;
  localparam int OTHER_WRITES = 8;
  localparam int OTHER_GAP = 20;
  localparam int AFTER_WRITES = 8;
  localparam int AFTER_GAP = 20;
  int held[$];
  fdl_tb_txn first;
  fdl_tb_txn warm[$];
  fdl_tb_txn page_writes[$];
  fdl_tb_txn miss_writes[$];
  fdl_tb_txn other_writes[$];
  fdl_tb_txn after_writes[$];
  fdl_tb_txn kept[$];
  longint hold_start;
  longint issued_at;
  longint last_issue;
  longint released;
  logic [31:0] status;
  held = '{HELD_VF};
  room_bring_up(8);
  ats_enable(HELD_VF);
  ats_enable(OTHER_VF);
  cfg_write(DEV, HELD_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'd0);
  cfg_wait(20000);
  store_no_shared_pool();
  set_backpressure(0, 2);
  ats_host.delay_low  = STALL_XLAT_DELAY;
  ats_host.delay_high = STALL_XLAT_DELAY;

  // One translated page, kept out of the pool so that no later miss lands on it
  stall_xlat_write(HELD_VF, 0, first);
  place(first, 0, 128);
  `ROOM_ISSUE(first, 8, warm);
  ref_model.retire_page(first.addr >> 12);
  issued_at = longint'(cycle);
  while (!(first.landed && first.resp_done) && longint'(cycle) < issued_at + longint'(STALL_BOUND))
    @(posedge clk);
  if (!(first.landed && first.resp_done && first.resp == AXI_RESP_OKAY))
    fail_now({"stall_atc_port: the write that translates the page did not land: ",
              first.describe()});

  // Hits on that page use up the posted VC0 credits
  hold_start = longint'(cycle);
  room_hold(1);
  for (int k = 1; k <= PAGE_WRITES; k++) begin
    fdl_tb_txn txn;
    txn = page_txn(first, 1, (128 * k) % 4096, 128);
    `ROOM_ISSUE(txn, 8 + k % 8, page_writes);
    wait_cycles(PAGE_GAP);
  end
  stall_wait_quiet("stall_atc_port", page_writes, STALL_SEEN);
  $display("MEASURED stall_atc_port: VF %0d stalled %0d cycles into the hold, %0d of its %0d writes sent",
           HELD_VF, longint'(cycle) - hold_start, np_sent(page_writes), page_writes.size());

  // Misses of VF 1 on AXI IDs of their own, so that no B response waits for another
  for (int k = 0; k < MISS_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_xlat_write(HELD_VF, 0, txn);
    txn.slverr_ok = 1;
    `ROOM_ISSUE(txn, 16 + k, miss_writes);
    if (k < MISS_WRITES - 1) wait_cycles(MISS_GAP);
  end
  room_check_stopped("stall_atc_port", held);

  // Misses of VF 2 on VC1 while VF 1 holds its slots
  for (int k = 0; k < OTHER_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_xlat_write(OTHER_VF, 4, txn);
    `ROOM_ISSUE(txn, 32 + k, other_writes);
    last_issue = longint'(cycle);
    if (k < OTHER_WRITES - 1) wait_cycles(OTHER_GAP);
  end
  stall_wait_ended(other_writes, last_issue + longint'(STALL_BOUND));
  stall_check_requested("stall_atc_port writes of VF 2", other_writes);
  stall_check_bound("stall_atc_port writes of VF 2", other_writes, STALL_BOUND);

  // VF 1's misses time out while it is still stalled
  stall_wait_ended(miss_writes, stall_last_accept(miss_writes) +
                   longint'(STALL_LATEST));
  room_check_stopped("stall_atc_port", held);
  $display("MEASURED stall_atc_port: %0d cycles into the hold, %0d translation requests of VF %0d's %0d misses reached the host",
           longint'(cycle) - hold_start, stall_requests_at_host(miss_writes), HELD_VF,
           miss_writes.size());
  tb_check(stall_requests_at_host(miss_writes) == 0, $sformatf(
           "stall_atc_port: %0d translation requests of VF %0d were sent while it was stalled on VC0",
           stall_requests_at_host(miss_writes), HELD_VF));
  stall_check_timeouts("stall_atc_port misses of VF 1", miss_writes);
  apb_read(DEV, REG_FUNC_ERR + 16'(4 * HELD_VF), status);
  ref_model.err[DEV].log_event(HELD_VF, ERR_CPL_TIMEOUT, '0, 0);
  tb_check(status[5'(ERR_CPL_TIMEOUT)], $sformatf(
           "stall_atc_port: no completion timeout logged on VF %0d (status %08h)", HELD_VF, status));

  // Release, then VF 1's queued writes go out and its new misses are answered
  released = longint'(cycle);
  room_hold(0);
  while (room_queued(HELD_VF) > 0 && longint'(cycle) < released + longint'(STALL_BOUND))
    @(posedge clk);
  $display("MEASURED stall_atc_port: VF %0d's queued writes landed %0d cycles after the release, %0d left",
           HELD_VF, longint'(cycle) - released, room_queued(HELD_VF));
  tb_check(room_queued(HELD_VF) == 0, $sformatf(
           "stall_atc_port: %0d writes of VF %0d still queued %0d cycles after the release",
           room_queued(HELD_VF), HELD_VF, STALL_BOUND));
  for (int k = 0; k < AFTER_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_xlat_write(HELD_VF, 0, txn);
    `ROOM_ISSUE(txn, 48 + k, after_writes);
    last_issue = longint'(cycle);
    if (k < AFTER_WRITES - 1) wait_cycles(AFTER_GAP);
  end
  stall_wait_ended(after_writes, last_issue + longint'(STALL_BOUND));
  stall_check_requested("stall_atc_port misses of VF 1 after the release", after_writes);
  stall_check_bound("stall_atc_port misses of VF 1 after the release", after_writes,
                    STALL_BOUND);

  drain(80000);
  kept = {warm, page_writes, other_writes, after_writes};
  stall_check_landed("stall_atc_port", kept);
endtask

// A translation request of a miss made once its function was stalled must not reach the
// host before the release
function automatic int stall_requests_after(fdl_tb_txn list[$],
                                            longint first_request[int unsigned],
                                            longint stalled, longint released);
  int count;
  count = 0;
  foreach (list[i]) begin
    fdl_tb_txn txn;
    txn = list[i];
    if (!first_request.exists(txn.uid) || first_request[txn.uid] >= released) continue;
    if (first_request[txn.uid] >= stalled && txn.addr_done && txn.t_addr >= stalled) begin
      count++;
      if (count <= 4)
        $display("  %s: accepted %0d, translation requested at %0d", txn.describe(), txn.t_addr,
                 first_request[txn.uid]);
    end
  end
  return count;
endfunction

// Each write of list must have ended SLVERR no earlier than the timeout after its AW, or
// OKAY and landed when its translation was requested after the release or its AW came
// before the stall
function automatic void stall_check_miss_outcomes(string name, fdl_tb_txn list[$],
                                                  longint first_request[int unsigned],
                                                  longint stalled, longint released);
  int timed_out;
  int answered;
  int bad;
  longint earliest;
  timed_out = 0;
  answered = 0;
  bad = 0;
  earliest = -1;
  foreach (list[i]) begin
    fdl_tb_txn txn;
    bit ok;
    txn = list[i];
    ok = 0;
    if (txn.addr_done && txn.resp_done && txn.resp == AXI_RESP_SLVERR) begin
      if (earliest < 0 || txn.t_resp - txn.t_addr < earliest) earliest = txn.t_resp - txn.t_addr;
      ok = txn.t_resp - txn.t_addr >= longint'(STALL_TIMEOUT);
      if (ok) timed_out++;
    end else if (txn.resp_done && txn.resp == AXI_RESP_OKAY) begin
      ok = txn.landed && (txn.t_addr < stalled ||
                          (first_request.exists(txn.uid) && first_request[txn.uid] >= released));
      if (ok) answered++;
    end
    if (!ok) begin
      bad++;
      if (bad <= 4)
        $display("  %s: accepted %0d, translation requested at %0d, %s", txn.describe(),
                 txn.addr_done ? txn.t_addr : -1,
                 first_request.exists(txn.uid) ? first_request[txn.uid] : -1,
                 txn.resp_done ? $sformatf("ended %s at %0d", txn.resp == AXI_RESP_OKAY ?
                                           "OKAY" : "SLVERR", txn.t_resp) : "open");
    end
  end
  $display("MEASURED %s: %0d of %0d writes ended SLVERR at least %0d cycles after their AW (earliest %0d), %0d ended OKAY with their translation requested after the release at %0d, %0d neither",
           name, timed_out, list.size(), STALL_TIMEOUT, earliest, answered, released, bad);
  tb_check(list.size() > 0, {name, ": no request was issued"});
  tb_check(bad == 0, $sformatf(
           "%s: %0d of %0d writes ended neither SLVERR at the timeout nor OKAY after a translation requested after the release",
           name, bad, list.size()));
endfunction

// A 128-byte write of func on a host page that no later request draws
task automatic stall_new_page_write(int func, int tc, output fdl_tb_txn txn);
  stall_xlat_write(func, tc, txn);
  ref_model.retire_page(txn.addr >> 12);
endtask

// The port case with three times the slots of VF 1 in misses. VF 1 and VF 2 translate, VF
// 1 at timeout code 0, and the host answers each translation 40 cycles after it arrives.
// VF 1 writes one page, which is translated, then the peer keeps its posted VC0 credits
// and VF 1's 40 writes to that page use them up and wait. 400 cycles after the last of
// them VF 1 misses on 48 new pages, one every 60 cycles, and 1,500 cycles after the last
// miss VF 2, with nothing queued, misses on 8 pages with writes on VC1. VF 2's requests
// must be answered and its writes end OKAY within STALL_BOUND, and no request of a miss
// that VF 1 made once it was stalled may reach the host during the hold. After the
// release each miss of VF 1 has ended SLVERR no earlier than the timeout after its AW, or
// OKAY when its request went out after the release, and the writes to the translated page
// have landed.
task automatic test_stall_atc_misses();
  localparam int HELD_VF = 1;
  localparam int OTHER_VF = 2;
  localparam int PAGE_WRITES = 40;
  localparam int PAGE_GAP = 4;
  localparam int MISS_AFTER = 400;
  localparam int MISS_WRITES = 48;
  localparam int MISS_GAP = 60;
  localparam int OTHER_AFTER = 1500;
  localparam int OTHER_WRITES = 8;
  localparam int OTHER_GAP = 20;
  localparam int STALL_WINDOW = 256;
  fdl_tb_txn first;
  fdl_tb_txn warm[$];
  fdl_tb_txn page_writes[$];
  fdl_tb_txn miss_writes[$];
  fdl_tb_txn other_writes[$];
  fdl_tb_txn watched[$];
  fdl_tb_txn kept[$];
  // Static, because the simulator builds no write into a captured associative array
  // inside the watcher's fork
  static longint first_request[int unsigned];
  longint hold_start;
  longint issued_at;
  longint last_issue;
  longint last_sent;
  longint stalled;
  longint released;
  int unsigned requests_before;
  int late_requests;
  bit watch_done;
  room_bring_up(8);
  ats_enable(HELD_VF);
  ats_enable(OTHER_VF);
  cfg_write(DEV, HELD_VF, fdl_tb_cfg_model::REG_DEVCTL, 32'd0);
  cfg_wait(20000);
  store_no_shared_pool();
  set_backpressure(0, 2);
  ats_host.delay_low  = STALL_XLAT_DELAY;
  ats_host.delay_high = STALL_XLAT_DELAY;

  // One translated page
  stall_xlat_write(HELD_VF, 0, first);
  place(first, 0, 128);
  `ROOM_ISSUE(first, 8, warm);
  ref_model.retire_page(first.addr >> 12);
  issued_at = longint'(cycle);
  while (!(first.landed && first.resp_done) && longint'(cycle) < issued_at + longint'(STALL_BOUND))
    @(posedge clk);
  if (!(first.landed && first.resp_done && first.resp == AXI_RESP_OKAY))
    fail_now({"stall_atc_misses: the write that translates the page did not land: ",
              first.describe()});

  // Hold, and note when each watched page's first translation request reaches the host
  // and when VF 1 last put a posted TLP on the link
  hold_start = longint'(cycle);
  requests_before = ats_host.requests;
  last_sent = hold_start;
  watch_done = 0;
  room_hold(1);
  fork
    begin
      int count;
      count = np_sent(page_writes);
      while (!watch_done) begin
        @(posedge clk);
        if (np_sent(page_writes) != count) begin
          count = np_sent(page_writes);
          last_sent = longint'(cycle);
        end
        foreach (watched[i])
          if (!first_request.exists(watched[i].uid) && page_requests(watched[i]) > 0)
            first_request[watched[i].uid] = longint'(cycle);
      end
    end
  join_none

  // Hits on the translated page use up the posted VC0 credits
  for (int k = 1; k <= PAGE_WRITES; k++) begin
    fdl_tb_txn txn;
    txn = page_txn(first, 1, (128 * k) % 4096, 128);
    `ROOM_ISSUE(txn, 8 + k % 8, page_writes);
    if (k < PAGE_WRITES) wait_cycles(PAGE_GAP);
  end
  wait_cycles(MISS_AFTER);
  $display("MEASURED stall_atc_misses: %0d cycles into the hold %0d of VF %0d's %0d writes sent, %0d queued, the last sent at %0d",
           longint'(cycle) - hold_start, np_sent(page_writes), HELD_VF, page_writes.size(),
           room_queued(HELD_VF), last_sent);
  if (room_queued(HELD_VF) == 0)
    fail_now("stall_atc_misses: the held posted VC0 credits did not stop the writes of VF 1");

  // Misses of VF 1 on new pages, on AXI IDs of their own
  for (int k = 0; k < MISS_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_new_page_write(HELD_VF, 0, txn);
    txn.slverr_ok = 1;
    `ROOM_ISSUE(txn, 16 + k, miss_writes);
    watched.push_back(txn);
    last_issue = longint'(cycle);
    if (k < MISS_WRITES - 1) wait_cycles(MISS_GAP);
  end

  // Misses of VF 2 on VC1
  wait_cycles(OTHER_AFTER);
  for (int k = 0; k < OTHER_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_new_page_write(OTHER_VF, 4, txn);
    `ROOM_ISSUE(txn, 64 + k, other_writes);
    watched.push_back(txn);
    last_issue = longint'(cycle);
    if (k < OTHER_WRITES - 1) wait_cycles(OTHER_GAP);
  end
  stall_wait_ended(other_writes, last_issue + longint'(STALL_BOUND));
  stall_check_requested("stall_atc_misses writes of VF 2", other_writes);
  stall_check_bound("stall_atc_misses writes of VF 2", other_writes, STALL_BOUND);

  // No request of a miss made after the stall reaches the host during the hold
  released = longint'(cycle);
  stalled = last_sent + longint'(STALL_WINDOW);
  late_requests = stall_requests_after(miss_writes, first_request, stalled, released);
  $display("MEASURED stall_atc_misses: VF %0d stalled from %0d (%0d cycles into the hold), %0d translation requests reached the host in the %0d cycles of the hold, %0d of them for misses of VF %0d made once it was stalled",
           HELD_VF, stalled, stalled - hold_start, ats_host.requests - requests_before,
           released - hold_start, late_requests, HELD_VF);
  tb_check(late_requests == 0, $sformatf(
           "stall_atc_misses: %0d translation requests of misses of VF %0d made while it was stalled on VC0 reached the host before the release",
           late_requests, HELD_VF));

  // Release
  room_hold(0);
  drain(80000);
  watch_done = 1;
  stall_check_miss_outcomes("stall_atc_misses misses of VF 1", miss_writes, first_request,
                            stalled, released);
  kept = {warm, page_writes};
  stall_check_landed("stall_atc_misses writes to the translated page", kept);
endtask

// VFs 1 to 8 stream strict 128-byte writes on VC0 until the held posted VC0 credits stop
// them. Each VF issues four reads of 2 KB, before the hold when it is in early and 800
// cycles into the hold otherwise. Each VF is stalled on VC0 by then, so its bridge picks
// none of the later reads, and what it picked before the stall was seen keeps its place
// until the release. The PF, with nothing queued, then issues 16 reads of 512 bytes on TC 0
// and TC 4, and each must send both pieces and end OKAY with the reference model's data
// within STALL_BOUND. After the release every request of the VFs must end OKAY.
task automatic stall_reads_case(string name, int early[$]);
  int vfs[$];
  int late[$];
  fdl_tb_txn early_reads[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn pf_reads[$];
  longint hold_start;
  longint last_issue;
  for (int f = 1; f <= STALL_VFS; f++) begin
    vfs.push_back(f);
    if (!iso_in(f, early)) late.push_back(f);
  end
  room_bring_up(STALL_VFS + 1);
  store_no_shared_pool();
  set_backpressure(0, 2);
  foreach (vfs[i])
    void'(iso_add(DEV, 1, vfs[i], 0, 0, 128, 128, 128, STALL_OPEN_WRITES, 2, 8 * vfs[i]));

  fork
    iso_generate(DEV);
    begin
      wait_cycles(1000);

      // Early reads wait behind their function's queued writes, which drain only as the
      // host returns posted credits. The host's memory answers writes slowly, so the
      // credits come back slowly, and the reads' requests are still queued when the hold
      // begins. It still answers every write within 32 cycles, so that posted TLPs keep
      // going out and the VFs are not yet stalled when the reads arrive.
      if (early.size() > 0) begin
        u_host_mem.b_delay_max = 32;
        wait_cycles(200);
        foreach (early[i])
          $display("MEASURED %s: before the early reads %s", name, iso_backlog(early[i]));
        stall_issue_reads(early, early_reads);
        np_wait_accepted(name, early_reads);
        wait_cycles(100);
        $display("MEASURED %s: at the hold %0d of the %0d requests of the early reads of VFs %p sent",
                 name, np_sent(early_reads), 8 * early_reads.size(), early);
      end

      hold_start = longint'(cycle);
      room_hold(1);
      set_backpressure(0, 2);
      wait_cycles(STALL_READS_INTO_HOLD);
      room_check_stopped(name, vfs);
      foreach (vfs[i]) iso_stop_func(vfs[i], DEV);
      @(posedge clk);

      // Reads of the other VFs, none of which may pass its function's held writes
      stall_issue_reads(late, vf_reads);
      np_wait_accepted(name, vf_reads);
      wait_cycles(STALL_PF_AFTER);
      $display("MEASURED %s: %0d cycles into the hold, %0d reads of VFs %p accepted, %0d of their %0d requests sent",
               name, longint'(cycle) - hold_start, vf_reads.size(), late, np_sent(vf_reads),
               8 * vf_reads.size());
      tb_check(np_sent(vf_reads) == 0, $sformatf(
               "%s: %0d read requests of the VFs passed their function's held posted writes on VC0",
               name, np_sent(vf_reads)));

      // Each early VF must still have a write off the link that was queued before its
      // reads were accepted, so that whatever the bridge picked of them waits in the
      // transmit queues through the stall. None of their requests may have passed it.
      foreach (early[i]) begin
        fdl_tb_txn own[$];
        int ahead;
        foreach (early_reads[r]) if (early_reads[r].func == early[i]) own.push_back(early_reads[r]);
        ahead = stall_writes_ahead(early[i], own);
        $display("MEASURED %s: VF %0d has %0d writes queued ahead of its early reads and off the link, %0d of the reads' %0d requests sent",
                 name, early[i], ahead, np_sent(own), 8 * own.size());
        tb_check(ahead > 0, $sformatf(
                 "%s: no write queued ahead of the early reads of VF %0d was still off the link, so the case cannot show what it picked before the stall",
                 name, early[i]));
        tb_check(np_sent(own) == 0, $sformatf(
                 "%s: %0d requests of the early reads of VF %0d passed its held posted writes on VC0",
                 name, np_sent(own), early[i]));
      end

      // Reads of the PF on both VCs
      for (int k = 0; k < STALL_PF_READS; k++) begin
        fdl_tb_txn txn;
        txn = make_txn(DEV, 0, 0, (k < STALL_PF_READS / 2) ? 0 : 4, 0, 0, STALL_PF_READ_BYTES,
                       STALL_PF_READ_BYTES);
        if (txn == null) fail_now("no free host page for a read of the PF");
        `ROOM_ISSUE(txn, 192 + k, pf_reads);
        last_issue = longint'(cycle);
        if (k < STALL_PF_READS - 1) wait_cycles(STALL_PF_GAP);
      end
      stall_wait_ended(pf_reads, last_issue + longint'(STALL_BOUND));
      stall_check_bound({name, " reads of the PF"}, pf_reads, STALL_BOUND);

      room_hold(0);
      wait_cycles(1000);
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held(name, vfs);
endtask

task automatic test_stall_dma_reads();
  int early[$];
  stall_reads_case("stall_dma_reads", early);
endtask

// The reads of VFs 1 to 3 come before the hold, so what the bridge picks of them then
// waits in the transmit queues behind their writes for the whole hold. A function that
// holds more than 16 pieces takes no new read, so each picks at most 16 + 8 pieces of its
// 2 KB reads and the three hold 72 at most. That is well under the 144 past which no
// function takes a read, so the PF's reads must be sent.
task automatic test_stall_dma_early();
  int early[$];
  early = '{1, 2, 3};
  stall_reads_case("stall_dma_early", early);
endtask

// Every VF reads before the hold, so the eight hold picked pieces through the stall,
// up to the limit for functions that hold some and past it by the picks in flight. The
// PF has nothing queued,
// and its reads must still be sent within STALL_BOUND, because a stall of other functions
// must leave every other function running untouched. The read limits alone do not give
// that here, so this case checks the isolation rule itself.
task automatic test_stall_dma_early_all();
  int early[$];
  for (int f = 1; f <= STALL_VFS; f++) early.push_back(f);
  stall_reads_case("stall_dma_early_all", early);
endtask

`FDL_TOP_TEST(stall_atc_port)
`FDL_TOP_TEST(stall_atc_misses)
`FDL_TOP_TEST(stall_dma_reads)
`FDL_TOP_TEST(stall_dma_early)
`FDL_TOP_TEST(stall_dma_early_all)
