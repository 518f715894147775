// DMA reads and translation requests beside functions stalled on VC0

// A request of a function that is not stalled must end within this many cycles of its
// issue on s_axi. It waits only for its own translation or completion and for the link. A
// requester at timeout code 0 must see either within 1,024 cycles, and we allow three
// such periods for the round trip, the request's turn among those issued with it, and its
// data leaving.
localparam int STALL_BOUND = 3000;
localparam int STALL_XLAT_DELAY = 40;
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
      room_issue(txn, 128 + STALL_VF_READS * (funcs[i] - 1) + k, reads);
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

// VF 1 and VF 2 translate, VF 1 at timeout code 0, and the host answers each translation
// 40 cycles after it arrives. VF 1 fills the posted VC0 credits with writes to one page it
// has translated, so it is stalled on VC0, and then misses on 48 pages over 2,820 cycles.
// A stalled function's translation requests are not sent, so they take no room from other
// functions and their timeout does not run. VF 2, with nothing queued, then misses on 8
// pages with writes on VC1. Its translation requests must be sent and answered and its
// writes end OKAY within STALL_BOUND. Each of VF 1's requests is sent only after the
// release, so it is answered within a few hundred cycles, no timeout applies, and every
// write of VF 1 must land and end OKAY.
task automatic test_stall_atc_port();
  localparam int HELD_VF = 1;
  localparam int OTHER_VF = 2;
  localparam int PAGE_WRITES = 40;
  localparam int PAGE_GAP = 4;
  localparam int MISS_DELAY = 400;
  localparam int MISS_WRITES = 48;
  localparam int MISS_GAP = 60;
  localparam int OTHER_DELAY = 1500;
  localparam int OTHER_WRITES = 8;
  localparam int OTHER_GAP = 20;
  int held[$];
  int both[$];
  fdl_tb_txn first;
  fdl_tb_txn warm[$];
  fdl_tb_txn page_writes[$];
  fdl_tb_txn miss_writes[$];
  fdl_tb_txn other_writes[$];
  longint hold_start;
  longint issued_at;
  longint last_issue;
  longint released;
  int requested;
  int failed;
  held = '{HELD_VF};
  both = '{HELD_VF, OTHER_VF};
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
  room_issue(first, 8, warm);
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
    room_issue(txn, 8 + k % 8, page_writes);
    wait_cycles(PAGE_GAP);
  end

  // Misses of VF 1, whose requests must not be sent while it is stalled. SLVERR is
  // counted at the end rather than flagged at once, so that a design that times them out
  // still reaches the checks of VF 2.
  wait_cycles(MISS_DELAY);
  for (int k = 0; k < MISS_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_xlat_write(HELD_VF, 0, txn);
    txn.slverr_ok = 1;
    room_issue(txn, 16 + k % 8, miss_writes);
    if (k < MISS_WRITES - 1) wait_cycles(MISS_GAP);
  end
  wait_cycles(OTHER_DELAY);
  room_check_stopped("stall_atc_port", held);
  $display("MEASURED stall_atc_port: %0d cycles into the hold, %0d translation requests of VF %0d's %0d misses reached the host, %0d of the misses ended",
           longint'(cycle) - hold_start, stall_requests_at_host(miss_writes), HELD_VF,
           miss_writes.size(), miss_writes.size() - stall_open_count(miss_writes));
  tb_check(stall_requests_at_host(miss_writes) == 0, $sformatf(
           "stall_atc_port: %0d translation requests of VF %0d passed its held posted writes on VC0",
           stall_requests_at_host(miss_writes), HELD_VF));
  tb_check(stall_open_count(miss_writes) == miss_writes.size(), $sformatf(
           "stall_atc_port: %0d of VF %0d's misses ended while it was stalled, although none may send its translation request",
           miss_writes.size() - stall_open_count(miss_writes), HELD_VF));

  // Misses of VF 2 on VC1
  for (int k = 0; k < OTHER_WRITES; k++) begin
    fdl_tb_txn txn;
    stall_xlat_write(OTHER_VF, 4, txn);
    room_issue(txn, 32 + k, other_writes);
    last_issue = longint'(cycle);
    if (k < OTHER_WRITES - 1) wait_cycles(OTHER_GAP);
  end
  stall_wait_ended(other_writes, last_issue + longint'(STALL_BOUND));
  requested = 0;
  foreach (other_writes[i]) if (page_requests(other_writes[i]) > 0) requested++;
  $display("MEASURED stall_atc_port: %0d of %0d pages of VF %0d had a translation request at the host, %0d answered in all",
           requested, other_writes.size(), OTHER_VF, ats_host.completions);
  tb_check(requested == other_writes.size(), $sformatf(
           "stall_atc_port: only %0d of %0d translation requests of VF %0d reached the host while VF %0d was stalled",
           requested, other_writes.size(), OTHER_VF, HELD_VF));
  stall_check_bound("stall_atc_port writes of VF 2", other_writes, STALL_BOUND);

  // Release, then every write of both functions ends OKAY and lands
  released = longint'(cycle);
  room_hold(0);
  drain(80000);
  failed = 0;
  foreach (miss_writes[i]) if (miss_writes[i].resp != AXI_RESP_OKAY) failed++;
  $display("MEASURED stall_atc_port: %0d of VF %0d's %0d misses ended SLVERR, the last write ended %0d cycles after the release",
           failed, HELD_VF, miss_writes.size(), stall_last_end(miss_writes) - released);
  room_check_held("stall_atc_port", both);
endtask

// VFs 1 to 8 stream strict 128-byte writes on VC0 until the held posted VC0 credits stop
// them. Each VF issues four reads of 2 KB, before the hold when it is in early and 800
// cycles into the hold otherwise. Each VF is stalled on VC0 by then, so reads that its bridge has not
// picked stay there, and whatever it picked before the stall stays within the limits of
// the read side. The PF, with nothing queued, then issues 16 reads of 512 bytes on TC 0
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
      // begins. It still answers every write within 32 cycles, so that the posted class
      // keeps becoming eligible and the VFs are not yet stalled when the reads arrive.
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
        room_issue(txn, 192 + k, pf_reads);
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
// waits in the transmit queues behind their writes for the whole hold. The read side lets
// each function pick at most 16 + 8 pieces of 2 KB reads, so the three hold 72 at most,
// which stays within the 96 that a function holding pieces may pick under.
task automatic test_stall_dma_reserve();
  int early[$];
  early = '{1, 2, 3};
  stall_reads_case("stall_dma_reserve", early);
endtask

// Every VF reads before the hold. Functions holding pieces stop picking at a total of 96,
// or 104 with the read that passes it, so once the VFs have picked their reads the PF,
// holding none, picks its reads from the reserve of places up to 144.
task automatic test_stall_dma_reserve_all();
  int early[$];
  for (int f = 1; f <= STALL_VFS; f++) early.push_back(f);
  stall_reads_case("stall_dma_reserve_all", early);
endtask

`FDL_TOP_TEST(stall_atc_port)
`FDL_TOP_TEST(stall_dma_reads)
`FDL_TOP_TEST(stall_dma_reserve)
`FDL_TOP_TEST(stall_dma_reserve_all)
