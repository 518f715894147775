// DMA bridge isolation: one function's misses and limits against the other functions

// Per-function limits of the DMA bridge
localparam int FUNC_WRITE_ENTRIES = 64;
localparam int FUNC_PARK_BLOCKS = 80;
localparam int PARK_BLOCK_BEATS = 4;
localparam int FUNC_WRITE_LOOKUPS = 16;
localparam int FUNC_READ_ENTRIES = 48;
localparam int FUNC_READ_LOOKUPS = 24;
localparam int FUNC_UNSENT_TAGS = 256;
// Translation requests one function may have outstanding in the cache
localparam int FUNC_XLAT_REQUESTS = 16;

// AWREADY and ARREADY fall only for the limit cases, none of which applies to a
// function below its limits, and the port takes one AW, AR and W beat a cycle. We
// allow two cycles of waiting for the AW input register and the AR queue of two.
localparam int ACCEPT_BOUND = 2;

// Longest wait for ready of the watched function's AWs and ARs, and of every W beat
int watched_func = -1;
int aw_waited = 0;
int ar_waited = 0;
int w_waited = 0;
int aw_wait_worst = 0;
int ar_wait_worst = 0;
int w_wait_worst = 0;

always @(posedge clk) begin
  if (watched_func >= 0) begin
    if (s_axi_dev.awvalid && int'(s_axi_dev.awuser[5:0]) == watched_func) begin
      aw_waited = s_axi_dev.awready ? 0 : aw_waited + 1;
      if (aw_waited > aw_wait_worst) aw_wait_worst = aw_waited;
    end
    if (s_axi_dev.arvalid && int'(s_axi_dev.aruser[5:0]) == watched_func) begin
      ar_waited = s_axi_dev.arready ? 0 : ar_waited + 1;
      if (ar_waited > ar_wait_worst) ar_wait_worst = ar_waited;
    end
    if (s_axi_dev.wvalid) begin
      w_waited = s_axi_dev.wready ? 0 : w_waited + 1;
      if (w_waited > w_wait_worst) w_wait_worst = w_waited;
    end
  end
end

// Untranslated 4 KB pages already used, so a request on a new one must miss
bit bridge_used_pages[longint unsigned];

// A request of func on a 4 KB mapping never used before, whose answer the host holds
task automatic held_miss(bit is_write, int func, int size, int axi_id, output fdl_tb_txn txn);
  for (int tries = 0; tries < 1000; tries++) begin
    txn = xlat_txn(is_write, func, size, 12);
    if (txn == null) fail_now("no free host page");
    if (!bridge_used_pages.exists(page_key(txn))) break;
    ref_model.unclaim(txn);
    txn = null;
    @(posedge clk);
  end
  if (txn == null) fail_now("no unused 4 KB mapping");
  bridge_used_pages[page_key(txn)] = 1;
  txn.axi_id = AXI_ID_W'(axi_id);
  txn.expect_miss = 1;
  ats_host.hold_page[page_key(txn)] = 1;
endtask

function automatic void release_held(fdl_tb_txn txns[$]);
  foreach (txns[i]) ats_host.hold_page.delete(page_key(txns[i]));
endfunction

function automatic void release_one(fdl_tb_txn txn);
  ats_host.hold_page.delete(page_key(txn));
endfunction

// Pages that a write of their function has reached once through its 1 GB mapping, kept
// out of the pool. The cache hits a large page from another 4 KB page only when that page
// falls in the same set, so requests that must hit go to these pages.
task automatic warm_pages(int func, int count, ref fdl_tb_txn warm[$]);
  int first;
  first = warm.size();
  for (int i = 0; i < count; i++) begin
    fdl_tb_txn txn;
    txn = xlat_txn(1, func, 64, 30);
    if (txn == null) fail_now("no free host page");
    warm.push_back(txn);
    issue(txn);
  end
  drain(20000);
  for (int i = first; i < warm.size(); i++) ref_model.retire_page(warm[i].addr >> 12);
endtask

function automatic fdl_tb_txn hit_txn(fdl_tb_txn warm, bit is_write, int offset, int size,
                                      int axi_id);
  fdl_tb_txn txn;
  txn = page_txn(warm, is_write, offset, size);
  txn.axi_id = AXI_ID_W'(axi_id);
  return txn;
endfunction

function automatic int count_requested(fdl_tb_txn txns[$]);
  int count;
  count = 0;
  foreach (txns[i]) if (page_requests(txns[i]) > 0) count++;
  return count;
endfunction

function automatic int count_finished(fdl_tb_txn txns[$]);
  int count;
  count = 0;
  foreach (txns[i]) if (txns[i].resp_done) count++;
  return count;
endfunction

// Taken on s_axi, with nothing sent and no response
function automatic int count_waiting(fdl_tb_txn txns[$]);
  int count;
  count = 0;
  foreach (txns[i]) begin
    if (txns[i].addr_done && txns[i].tlps_on_wire == 0 && !txns[i].resp_done &&
        txns[i].beats_seen == 0)
      count++;
  end
  return count;
endfunction

task automatic wait_done(fdl_tb_txn txns[$], int timeout, output bit all_done);
  int waited;
  waited = 0;
  all_done = 0;
  while (!all_done && waited < timeout) begin
    @(posedge clk);
    waited++;
    all_done = 1;
    foreach (txns[i]) if (!txns[i].resp_done) all_done = 0;
  end
endtask

// Checks a request against the reference model's rules: it is sent once it waits for no
// translation and no earlier request, and it gets its response once it is sent and no
// earlier request of its ID is still waiting
function automatic void expect_progress(fdl_tb_txn txn, string name);
  fdl_tb_txn blockers[$];
  fdl_tb_txn ahead[$];
  bit sendable;
  ref_model.send_blockers(txn, blockers);
  ref_model.response_blockers(txn, ahead);
  sendable = !ref_model.waits_for_translation(txn) && blockers.size() == 0;
  if (sendable) begin
    tb_check(txn.tlps_on_wire > 0, {name, " waits for nothing but was not sent: ", txn.describe()});
  end else begin
    tb_check(txn.tlps_on_wire == 0, $sformatf(
             "%s sent ahead of %s: %s", name,
             blockers.size() > 0 ? blockers[0].describe() : "its own translation",
             txn.describe()));
  end
  if (sendable && ahead.size() == 0) begin
    tb_check(txn.resp_done, {name, " has no response although nothing is ahead of it: ",
                             txn.describe()});
  end else begin
    tb_check(!txn.resp_done && txn.beats_seen == 0, {
             name, " answered ahead of an earlier request: ", txn.describe()});
  end
endfunction

// Writes and reads of func on its warm pages, one every four cycles, on IDs of its own.
// The writes go to distinct bytes of the first page and each read has a page of its own.
// Every one must be taken within ACCEPT_BOUND cycles of being offered and must finish
// while the limited function still holds its resources.
task automatic other_stream(int func, fdl_tb_txn warm[$], int id_base, string phase);
  fdl_tb_txn txns[$];
  bit all_done;
  longint write_worst;
  longint read_worst;
  aw_waited = 0;
  ar_waited = 0;
  w_waited = 0;
  aw_wait_worst = 0;
  ar_wait_worst = 0;
  w_wait_worst = 0;
  watched_func = func;
  for (int i = 1; i < warm.size(); i++) begin
    fdl_tb_txn txn;
    txn = hit_txn(warm[0], 1, 128 * i, 128, id_base + i % 8);
    txns.push_back(txn);
    issue(txn);
    wait_cycles(4);
    txn = hit_txn(warm[i], 0, 256 * rng.range(0, 15), 256, id_base + 8 + i % 8);
    txns.push_back(txn);
    issue(txn);
    wait_cycles(4);
  end
  wait_done(txns, 3000, all_done);
  watched_func = -1;
  tb_check(all_done, $sformatf("%s: requests of function %0d still open after 3000 cycles", phase,
                               func));
  write_worst = 0;
  read_worst  = 0;
  foreach (txns[i]) begin
    longint latency;
    if (!txns[i].resp_done) continue;
    tb_check(txns[i].resp == AXI_RESP_OKAY && txns[i].slverr_beats == 0, {
             phase, ": request failed: ", txns[i].describe()});
    latency = txns[i].t_resp - txns[i].t_addr;
    if (txns[i].is_write && latency > write_worst) write_worst = latency;
    if (!txns[i].is_write && latency > read_worst) read_worst = latency;
  end
  $display("MEASURED dma_function_limits %s: function %0d waited at most %0d cycles for AWREADY, %0d for ARREADY and %0d for WREADY (bound %0d), B at most %0d and the last R beat at most %0d cycles after acceptance",
           phase, func, aw_wait_worst, ar_wait_worst, w_wait_worst, ACCEPT_BOUND, write_worst,
           read_worst);
  tb_check(aw_wait_worst <= ACCEPT_BOUND && ar_wait_worst <= ACCEPT_BOUND &&
               w_wait_worst <= ACCEPT_BOUND, $sformatf(
           "%s: function %0d waited %0d, %0d and %0d cycles for AWREADY, ARREADY and WREADY",
           phase, func, aw_wait_worst, ar_wait_worst, w_wait_worst));
endtask

// An AW of the limited function beyond its limit is taken into the input register and
// then holds the AW channel, so a write of the other function offered after it must wait
task automatic probe_aw_limit(fdl_tb_txn limited_page, fdl_tb_txn other_page, int other_id,
                              string phase);
  fdl_tb_txn extra;
  fdl_tb_txn held;
  int waited;
  extra = hit_txn(limited_page, 1, 0, 64, 15);
  extra.relaxed = 1;
  issue(extra);
  waited = 0;
  while (!extra.addr_done && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  tb_check(extra.addr_done, {phase, ": the AW beyond the limit was not taken: ",
                             extra.describe()});
  held = hit_txn(other_page, 1, 0, 64, other_id);
  issue(held);
  wait_cycles(300);
  tb_check(!held.addr_done, {phase, ": an AW was taken while the AW register held one beyond ",
                             "its function's limit: ", held.describe()});
endtask

// One function at each per-function limit of the bridge in turn, while another
// function's writes and reads go through
task automatic test_dma_function_limits();
  localparam int LIMITED = 2;
  localparam int OTHER = 1;
  localparam int OTHER_ID = 64;
  fdl_tb_txn held[$];
  fdl_tb_txn relaxed[$];
  fdl_tb_txn limited_warm[$];
  fdl_tb_txn other_warm[$];
  fdl_tb_txn probe_warm[$];
  fdl_tb_txn extra;
  fdl_tb_txn blocked;
  fdl_tb_txn miss;
  bit all_done;
  int requested;
  ats_bring_up(4, 4);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 256;
  ref_model.answer_before_response = 1;
  warm_pages(LIMITED, 2, limited_warm);
  warm_pages(OTHER, 25, other_warm);
  warm_pages(OTHER, 1, probe_warm);
  other_stream(OTHER, other_warm, OTHER_ID, "no limit");

  // Write entries: one strict miss and 63 relaxed hits that leave but keep their entries
  held_miss(1, LIMITED, 64, 0, miss);
  held.push_back(miss);
  issue(miss);
  wait_requests(miss, 1, 4000);
  for (int i = 1; i < FUNC_WRITE_ENTRIES; i++) begin
    fdl_tb_txn txn;
    txn = hit_txn(limited_warm[0], 1, 64 * i, 64, 1 + i % 14);
    txn.relaxed = 1;
    relaxed.push_back(txn);
    issue(txn);
  end
  wait_done(relaxed, 4000, all_done);
  tb_check(all_done, "relaxed writes behind the strict miss did not finish");
  tb_check(!miss.resp_done, {"strict write finished while its translation was held: ",
                             miss.describe()});
  other_stream(OTHER, other_warm, OTHER_ID, "64 write entries");
  probe_aw_limit(limited_warm[0], other_warm[0], OTHER_ID, "64 write entries");
  release_held(held);
  drain(40000);
  held.delete();

  // Parked lines: ten 32-beat writes that miss hold 80 blocks
  for (int i = 0; i < FUNC_PARK_BLOCKS * PARK_BLOCK_BEATS / 32; i++) begin
    fdl_tb_txn txn;
    held_miss(1, LIMITED, 4096, i, txn);
    held.push_back(txn);
    issue(txn);
  end
  foreach (held[i]) wait_requests(held[i], 1, 4000);
  wait_cycles(300);
  tb_check(count_waiting(held) == held.size(), $sformatf(
           "%0d of %0d missing 32-beat writes were taken and wait parked", count_waiting(held),
           held.size()));
  other_stream(OTHER, other_warm, OTHER_ID, "320 parked lines");
  probe_aw_limit(limited_warm[0], other_warm[0], OTHER_ID, "320 parked lines");
  release_held(held);
  drain(40000);
  held.delete();

  // Write lookup ids: 20 writes that miss, of which only 16 may look up
  for (int i = 0; i < FUNC_WRITE_LOOKUPS + 4; i++) begin
    fdl_tb_txn txn;
    held_miss(1, LIMITED, 64, i % 16, txn);
    held.push_back(txn);
    issue(txn);
  end
  wait_cycles(800);
  requested = count_requested(held);
  $display("MEASURED dma_function_limits write lookups: %0d of %0d missing writes asked the host",
           requested, held.size());
  tb_check(requested == FUNC_WRITE_LOOKUPS, $sformatf(
           "%0d writes of one function looked up while waiting, limit %0d", requested,
           FUNC_WRITE_LOOKUPS));
  other_stream(OTHER, other_warm, OTHER_ID, "16 write lookup ids");
  release_held(held);
  drain(40000);
  tb_check(count_requested(held) == held.size(), "a write that waited for a lookup id never asked");
  held.delete();

  // Read entries and read lookup ids: 48 reads that miss, of which only 24 may look up
  for (int i = 0; i < FUNC_READ_ENTRIES; i++) begin
    fdl_tb_txn txn;
    held_miss(0, LIMITED, 128, i % 16, txn);
    held.push_back(txn);
    issue(txn);
  end
  wait_cycles(800);
  requested = count_requested(held);
  $display("MEASURED dma_function_limits read lookups: %0d of %0d missing reads asked the host",
           requested, held.size());
  // 24 lookups may be out, but the cache sends at most 16 requests of one function
  tb_check(requested == ((FUNC_READ_LOOKUPS < FUNC_XLAT_REQUESTS) ? FUNC_READ_LOOKUPS :
                         FUNC_XLAT_REQUESTS), $sformatf(
           "%0d reads of one function asked the host while waiting, lookup limit %0d, request limit %0d",
           requested, FUNC_READ_LOOKUPS, FUNC_XLAT_REQUESTS));
  tb_check(count_waiting(held) == held.size(), $sformatf(
           "%0d of %0d missing reads were taken and wait for their translation",
           count_waiting(held), held.size()));
  other_stream(OTHER, other_warm, OTHER_ID, "48 read entries");

  // A 49th read waits at the head of the AR queue and holds the other function's read
  extra = hit_txn(limited_warm[1], 0, 0, 128, 15);
  issue(extra);
  wait_cycles(20);
  blocked = hit_txn(probe_warm[0], 0, 0, 128, OTHER_ID);
  issue(blocked);
  wait_cycles(300);
  tb_check(extra.tlps_on_wire == 0 && blocked.tlps_on_wire == 0, {
           "a read was sent while a read beyond the 48-entry limit waited ahead of it: ",
           extra.tlps_on_wire != 0 ? extra.describe() : blocked.describe()});
  release_held(held);
  drain(40000);
  tb_check(count_requested(held) == held.size(), "a read that waited for a lookup id never asked");
  held.delete();

  // Unsent tags: sixteen 4 KB reads that miss hold 16 tags each
  for (int i = 0; i < FUNC_UNSENT_TAGS / 16; i++) begin
    fdl_tb_txn txn;
    held_miss(0, LIMITED, 4096, i, txn);
    held.push_back(txn);
    issue(txn);
  end
  foreach (held[i]) wait_requests(held[i], 1, 4000);
  tb_check(count_waiting(held) == held.size(), $sformatf(
           "%0d of %0d missing 4 KB reads were taken and wait for their translation",
           count_waiting(held), held.size()));
  other_stream(OTHER, other_warm, OTHER_ID, "256 unsent tags");

  // One more read of the function waits at the head of the AR queue
  extra = hit_txn(limited_warm[1], 0, 0, 128, 15);
  issue(extra);
  wait_cycles(20);
  blocked = hit_txn(probe_warm[0], 0, 0, 128, OTHER_ID);
  issue(blocked);
  wait_cycles(300);
  tb_check(extra.tlps_on_wire == 0 && blocked.tlps_on_wire == 0, {
           "a read was sent while a read beyond the 256-tag limit waited ahead of it: ",
           extra.tlps_on_wire != 0 ? extra.describe() : blocked.describe()});
  release_held(held);
  drain(40000);
  ats_finish(20000);
endtask

// A strict write waits in the parking store behind a miss of its function and VC while
// more writes of other functions than the table holds come and go
task automatic test_ats_strict_behind_miss();
  localparam int FUNC = 1;
  localparam int OTHER_WRITES = 300;
  fdl_tb_txn miss;
  fdl_tb_txn strict;
  fdl_tb_txn later_strict;
  fdl_tb_txn relaxed;
  fdl_tb_txn other_vc;
  fdl_tb_txn others[$];
  fdl_tb_txn warm[$];
  bit all_done;
  ats_bring_up(4, 2);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 256;
  ref_model.answer_before_response = 1;
  warm_pages(FUNC, 1, warm);

  held_miss(1, FUNC, 512, 1, miss);
  issue(miss);
  wait_requests(miss, 1, 4000);
  strict = hit_txn(warm[0], 1, 0, 256, 2);
  relaxed = hit_txn(warm[0], 1, 1024, 256, 3);
  other_vc = hit_txn(warm[0], 1, 2048, 256, 4);
  later_strict = hit_txn(warm[0], 1, 3072, 128, 5);
  relaxed.relaxed = 1;
  other_vc.tc = 4;
  issue(strict);
  issue(relaxed);
  issue(other_vc);
  issue(later_strict);

  // Writes of functions 2 and 3, which do not translate, on AWIDs of their own
  for (int i = 0; i < OTHER_WRITES; i++) begin
    fdl_tb_txn txn;
    txn = null;
    while (txn == null) begin
      txn = make_txn(DEV, 1, 2 + i % 2, 0, 0, 0, rng.range(64, 256), 4);
      if (txn == null) @(posedge clk);
    end
    txn.axi_id = AXI_ID_W'(6 + i % 10);
    others.push_back(txn);
    issue(txn);
  end
  wait_done(others, 8000, all_done);
  wait_cycles(200);
  $display("MEASURED ats_strict_behind_miss: %0d writes of other functions finished during the miss",
           count_finished(others));
  tb_check(all_done, $sformatf(
           "%0d of %0d writes of other functions finished while a strict write waited on a miss",
           count_finished(others), OTHER_WRITES));
  tb_check(ats_host.answer_pending(miss.func, miss.axi_addr), "the miss was answered too early");
  expect_progress(miss, "miss");
  expect_progress(strict, "strict write behind the miss");
  expect_progress(relaxed, "relaxed write behind the miss");
  expect_progress(other_vc, "write on the other VC");
  expect_progress(later_strict, "second strict write behind the miss");

  release_one(miss);
  drain(40000);
  foreach (others[i]) tb_check(others[i].landed, {"write never landed: ", others[i].describe()});
  tb_check(miss.landed && strict.landed && later_strict.landed &&
               miss.t_landed <= strict.t_landed && strict.t_landed <= later_strict.t_landed, $sformatf(
           "strict writes of one function and VC landed out of AW order (cycles %0d, %0d, %0d)",
           miss.t_landed, strict.t_landed, later_strict.t_landed));
  $display("MEASURED ats_strict_behind_miss: the miss landed at cycle %0d, the strict writes at %0d and %0d",
           miss.t_landed, strict.t_landed, later_strict.t_landed);
  ats_finish(20000);
endtask

// Reads of other functions with the ARID of a read that misses send their requests
// before the miss is answered, and their R beats follow the miss's
task automatic test_ats_read_miss_arid();
  localparam int MISS_FUNC = 1;
  localparam int ARID = 3;
  fdl_tb_txn miss;
  fdl_tb_txn own_id;
  fdl_tb_txn same_id[$];
  fdl_tb_txn warm[$];
  longint sent_at[$];
  int waited;
  bit all_sent;
  ats_bring_up(4, 4);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 64;
  ref_model.answer_before_response = 1;
  warm_pages(0, 2, warm);
  warm_pages(2, 2, warm);
  warm_pages(3, 2, warm);
  warm_pages(MISS_FUNC, 1, warm);

  held_miss(0, MISS_FUNC, 512, ARID, miss);
  issue(miss);
  wait_requests(miss, 1, 4000);
  for (int i = 0; i < 6; i++) begin
    fdl_tb_txn txn;
    txn = hit_txn(warm[2 * (i % 3) + i / 3], 0, 512, 256, ARID);
    same_id.push_back(txn);
    sent_at.push_back(-1);
    issue(txn);
  end
  own_id = hit_txn(warm[6], 0, 512, 256, ARID + 1);
  issue(own_id);

  // The link monitor sees each request cross before the miss is answered
  waited = 0;
  all_sent = 0;
  while (!all_sent && waited < 2000) begin
    @(posedge clk);
    waited++;
    all_sent = 1;
    foreach (same_id[i]) begin
      if (same_id[i].tlps_on_wire > 0 && sent_at[i] < 0) sent_at[i] = longint'(cycle);
      if (sent_at[i] < 0) all_sent = 0;
    end
  end
  wait_cycles(300);
  tb_check(ats_host.answer_pending(miss.func, miss.axi_addr), "the miss was answered too early");
  expect_progress(miss, "read miss");
  expect_progress(own_id, "read of the missing function on another ARID");
  foreach (same_id[i]) begin
    expect_progress(same_id[i], $sformatf("read %0d on the missing read's ARID", i));
    $display("MEASURED ats_read_miss_arid: read of function %0d on ARID %0d sent %0d cycles after acceptance, %0s",
             same_id[i].func, ARID, sent_at[i] < 0 ? -1 : sent_at[i] - same_id[i].t_addr,
             same_id[i].beats_seen == 0 ? "its R held behind the miss" : "R returned early");
  end

  release_one(miss);
  drain(40000);
  foreach (same_id[i]) begin
    tb_check(same_id[i].t_first_r > miss.t_resp && (i == 0 || same_id[i].t_first_r > same_id[i-1].t_resp),
             {"R beats out of ARID order: ", same_id[i].describe()});
  end
  ats_finish(20000);
endtask

// The slow VF again, with every function on AXI IDs 0 to 15
task automatic test_ats_slow_vf_shared_ids();
  real worst;
  int  slowed;
  shared_ids = 1;
  slow_vf_run(worst, slowed);
  $display("MEASURED ats_slow_vf_shared_ids: lowest throughput ratio of the other functions %0.3f, %0d below 0.9, %0d VF writes",
           worst, slowed, fresh_writes.size());
  $display("The VF shares AXI IDs with the other functions, and AXI lets the B and R responses of one ID wait behind the VF's misses, so the ratio is printed and not checked");
  ats_finish(20000);
endtask
