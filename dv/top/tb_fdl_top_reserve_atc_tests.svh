// Translation requests of stalled functions against the last places in the transmit queues

localparam int RESERVE_STALLED_VFS = 2;
localparam int RESERVE_FREE_VF = 3;
localparam int RESERVE_PAGES = 2;
localparam int RESERVE_OFFSETS = 31;
localparam int RESERVE_STREAM_LEAD = 48;
localparam int RESERVE_STREAM_GAP = 2;
// The writes count as stopped once none has reached the host for this long, far less
// than the 256 cycles that make a stall
localparam int RESERVE_QUIET = 16;
localparam int RESERVE_HOLD_WINDOW = 100;
localparam int RESERVE_EARLY_MISSES = 16;
localparam int RESERVE_LATE_MISSES = 8;
localparam int RESERVE_LATE_GAP = 10;
localparam int RESERVE_FREE_WRITES = 8;
localparam int RESERVE_FREE_GAP = 20;
localparam int RESERVE_FREE_AFTER = 100;

// Writes of func in list that were answered OKAY and have not reached the host
function automatic int reserve_waiting(fdl_tb_txn list[$], int func);
  int count;
  count = 0;
  foreach (list[i])
    if (list[i].func == func && list[i].resp_done && list[i].resp == AXI_RESP_OKAY &&
        list[i].tlps_on_wire == 0)
      count++;
  return count;
endfunction

function automatic bit reserve_all_accepted(fdl_tb_txn list[$]);
  foreach (list[i]) if (!list[i].addr_done) return 0;
  return 1;
endfunction

// Misses of list whose translation request reached the host before deadline
function automatic int reserve_requests_before(fdl_tb_txn list[$],
                                               longint first_request[int unsigned],
                                               longint deadline);
  int count;
  count = 0;
  foreach (list[i]) begin
    if (!first_request.exists(list[i].uid) || first_request[list[i].uid] >= deadline) continue;
    count++;
    if (count <= 4)
      $display("  %s: accepted %0d, translation requested at %0d", list[i].describe(),
               list[i].t_addr, first_request[list[i].uid]);
  end
  return count;
endfunction

// A 128-byte write of func on a new page whose translation the host keeps until the hold
// ends
task automatic reserve_held_miss(int func, ref fdl_tb_txn list[$], input int axi_id);
  fdl_tb_txn txn;
  stall_new_page_write(func, 0, txn);
  txn.slverr_ok = 1;
  ats_host.hold_page[page_key(txn)] = 1;
  `ROOM_ISSUE(txn, axi_id, list);
endtask

// VF 1 and VF 2 translate at timeout code 0 and stream strict 128-byte writes on VC0 to
// pages they have translated. The peer then keeps the posted VC0 credits, and once the
// writes of both wait in the dev, and within 100 cycles of the hold, each misses on 16
// new pages. Their requests are queued behind their writes before any stall can be seen,
// and the host keeps the answers to those pages until the release. Each of the 32 misses
// must end SLVERR at its timeout, with a completion timeout logged. Then, with both
// stalled, each misses on 8 more pages. VF 3 translates and has nothing queued, and it
// writes 128 bytes on TC 4 to 8 new pages, 20 cycles apart, answered by the host after
// 40 cycles. Each of these must end OKAY within STALL_BOUND, which needs one of the
// last 8 places for translation requests in the transmit queues. No request of VF 1 or
// VF 2 may reach the host before the release.
task automatic test_reserve_atc_early();
  int held[$];
  fdl_tb_txn first[RESERVE_STALLED_VFS][RESERVE_PAGES];
  fdl_tb_txn warm[$];
  fdl_tb_txn page_writes[$];
  fdl_tb_txn early_misses[$];
  fdl_tb_txn late_misses[$];
  fdl_tb_txn misses[$];
  fdl_tb_txn free_writes[$];
  fdl_tb_txn kept[$];
  // Static, because the simulator builds no write into a captured associative array
  // inside the watcher's fork
  static longint first_request[int unsigned];
  longint issued_at;
  longint hold_start;
  longint last_sent;
  longint stopped_at;
  longint last_accept;
  longint stalled;
  longint released;
  longint last_issue;
  int streamed[RESERVE_STALLED_VFS];
  int step;
  int early_at_host;
  int late_requests;
  bit watch_done;
  logic [31:0] status;

  held = '{1, 2};
  room_bring_up(RESERVE_FREE_VF + 1);
  foreach (held[i]) ats_enable(held[i]);
  ats_enable(RESERVE_FREE_VF);
  foreach (held[i]) cfg_write(DEV, held[i], fdl_tb_cfg_model::REG_DEVCTL, 32'd0);
  cfg_wait(20000);
  store_no_shared_pool();
  set_backpressure(0, 2);
  ats_host.delay_low  = STALL_XLAT_DELAY;
  ats_host.delay_high = STALL_XLAT_DELAY;

  // Two translated pages per stalled VF, kept out of the pool
  foreach (held[i]) begin
    for (int p = 0; p < RESERVE_PAGES; p++) begin
      stall_xlat_write(held[i], 0, first[i][p]);
      place(first[i][p], 0, 128);
      `ROOM_ISSUE(first[i][p], 8 + 4 * i + p, warm);
      ref_model.retire_page(first[i][p].addr >> 12);
    end
  end
  issued_at = longint'(cycle);
  while (room_queued(held[0]) + room_queued(held[1]) > 0 || !room_all_ended(warm)) begin
    if (longint'(cycle) >= issued_at + longint'(STALL_BOUND)) break;
    @(posedge clk);
  end
  foreach (warm[i])
    if (!(warm[i].landed && warm[i].resp_done && warm[i].resp == AXI_RESP_OKAY))
      fail_now({"reserve_atc_early: a write that translates a page did not land: ",
                warm[i].describe()});

  // Note when each miss's first translation request reaches the host and when a streamed
  // write last did
  last_sent = longint'(cycle);
  watch_done = 0;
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
        foreach (misses[i])
          if (!first_request.exists(misses[i].uid) && page_requests(misses[i]) > 0)
            first_request[misses[i].uid] = longint'(cycle);
      end
    end
  join_none

  // Both stream writes in turn, and the hold starts under way. The stream stops
  // once both have writes waiting and none has gone out for RESERVE_QUIET cycles.
  hold_start = -1;
  stopped_at = -1;
  step = 0;
  foreach (streamed[i]) streamed[i] = 0;
  while (stopped_at < 0) begin
    fdl_tb_txn txn;
    int vf;
    int n;
    if (step == RESERVE_STREAM_LEAD) begin
      hold_start = longint'(cycle);
      room_hold(1);
      $display("MEASURED reserve_atc_early: at the hold %0d and %0d writes waiting, the last sent at %0d",
               reserve_waiting(page_writes, held[0]), reserve_waiting(page_writes, held[1]),
               last_sent);
    end
    vf = step % RESERVE_STALLED_VFS;
    n = streamed[vf];
    if (n == RESERVE_PAGES * RESERVE_OFFSETS)
      fail_now("reserve_atc_early: the held posted VC0 credits did not stop the streams");
    txn = page_txn(first[vf][n % RESERVE_PAGES], 1,
                   128 * (1 + (n / RESERVE_PAGES) % RESERVE_OFFSETS), 128);
    `ROOM_ISSUE(txn, 8 + 4 * vf + n % 4, page_writes);
    streamed[vf]++;
    step++;
    wait_cycles(RESERVE_STREAM_GAP);
    if (hold_start >= 0 && longint'(cycle) - last_sent >= longint'(RESERVE_QUIET) &&
        reserve_waiting(page_writes, held[0]) > 0 && reserve_waiting(page_writes, held[1]) > 0)
      stopped_at = longint'(cycle);
  end
  $display("MEASURED reserve_atc_early: streams stopped %0d cycles into the hold, %0d and %0d writes issued, %0d and %0d waiting, the last sent at %0d",
           stopped_at - hold_start, streamed[0], streamed[1],
           reserve_waiting(page_writes, held[0]), reserve_waiting(page_writes, held[1]),
           last_sent);

  // Misses of both in turn, each on an AXI ID of its own
  for (int k = 0; k < RESERVE_EARLY_MISSES; k++) begin
    foreach (held[i]) begin
      reserve_held_miss(held[i], early_misses, 16 + RESERVE_EARLY_MISSES * i + k);
      misses.push_back(early_misses[early_misses.size() - 1]);
      wait_cycles(1);
    end
  end
  while (!reserve_all_accepted(early_misses) &&
         longint'(cycle) < hold_start + longint'(STALL_SEEN))
    @(posedge clk);
  last_accept = stall_last_accept(early_misses);
  $display("MEASURED reserve_atc_early: %0d misses of VFs %p accepted, the last %0d cycles into the hold and %0d cycles after the last streamed write reached the host",
           early_misses.size(), held, last_accept - hold_start, last_accept - last_sent);
  if (!reserve_all_accepted(early_misses) ||
      last_accept - hold_start >= longint'(RESERVE_HOLD_WINDOW) ||
      last_accept - last_sent >= longint'(RESERVE_STALL_WINDOW))
    fail_now($sformatf(
             "reserve_atc_early: the misses were not all accepted within %0d cycles of the hold, before a stall could be seen",
             RESERVE_HOLD_WINDOW));

  // The early misses time out with their requests behind the held writes
  stall_wait_ended(early_misses, last_accept + longint'(STALL_LATEST));
  room_check_stopped("reserve_atc_early", held);
  stall_check_timeouts("reserve_atc_early early misses of VFs 1 and 2", early_misses);
  foreach (held[i]) begin
    apb_read(DEV, REG_FUNC_ERR + 16'(4 * held[i]), status);
    ref_model.err[DEV].log_event(held[i], ERR_CPL_TIMEOUT, '0, 0);
    tb_check(status[5'(ERR_CPL_TIMEOUT)], $sformatf(
             "reserve_atc_early: no completion timeout logged on VF %0d (status %08h)", held[i],
             status));
  end

  // Both are stalled by now and miss on more pages
  stalled = last_sent + longint'(STALL_SEEN);
  for (int k = 0; k < RESERVE_LATE_MISSES; k++) begin
    foreach (held[i]) begin
      reserve_held_miss(held[i], late_misses, 48 + RESERVE_LATE_MISSES * i + k);
      misses.push_back(late_misses[late_misses.size() - 1]);
      wait_cycles(RESERVE_LATE_GAP);
    end
  end
  wait_cycles(RESERVE_FREE_AFTER);

  // VF 3 on VC1, with nothing queued
  for (int k = 0; k < RESERVE_FREE_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_new_page_write(RESERVE_FREE_VF, 4, txn);
    `ROOM_ISSUE(txn, 64 + k, free_writes);
    last_issue = longint'(cycle);
    if (k < RESERVE_FREE_WRITES - 1) wait_cycles(RESERVE_FREE_GAP);
  end
  stall_wait_ended(free_writes, last_issue + longint'(STALL_BOUND));
  stall_check_requested("reserve_atc_early writes of VF 3", free_writes);
  stall_check_bound("reserve_atc_early writes of VF 3", free_writes, STALL_BOUND);

  // Nothing of VF 1 or VF 2 reached the host during the hold
  room_check_stopped("reserve_atc_early", held);
  released = longint'(cycle);
  early_at_host = reserve_requests_before(early_misses, first_request, released);
  late_requests = stall_requests_after(misses, first_request, stalled, released);
  $display("MEASURED reserve_atc_early: stalled from %0d (%0d cycles into the hold), released at %0d, %0d requests of the early misses and %0d of misses made once stalled reached the host in the hold",
           stalled, stalled - hold_start, released, early_at_host, late_requests);
  tb_check(early_at_host == 0, $sformatf(
           "reserve_atc_early: %0d translation requests of the early misses passed their function's held posted writes on VC0",
           early_at_host));
  tb_check(late_requests == 0, $sformatf(
           "reserve_atc_early: %0d translation requests of VF 1 and VF 2 made while they were stalled on VC0 reached the host before the release",
           late_requests));

  // Release
  room_hold(0);
  foreach (misses[i]) ats_host.hold_page.delete(page_key(misses[i]));
  drain(80000);
  watch_done = 1;
  stall_check_miss_outcomes("reserve_atc_early late misses of VFs 1 and 2", late_misses,
                            first_request, stalled, released);
  kept = {warm, page_writes, free_writes};
  stall_check_landed("reserve_atc_early", kept);
endtask

`FDL_TOP_TEST(reserve_atc_early)
