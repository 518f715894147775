// Non-posted shares, message port completions and VC1 writes under held posted VC0 credits

localparam int NP_READS_PER_FUNC = 16;
localparam int NP_XLAT_READS = 8;
localparam int NP_MSG_CPL_ROOM = 8;
// TLPs that the message port holds on their way to the transmit queues
localparam int NP_MSG_PORT_REGS = 2;
localparam int NP_ANSWER_GAP = 64;
localparam int NP_VC1_WINDOW = 20000;

// The receiver takes away its shared pool and keeps the dedicated allotments at their
// reset values, as store_no_shared_pool does for the host
task automatic np_no_shared_pool(int side);
  apb_write(side, REG_PART_SHARED, 32'h0);
  apb_write(side, REG_PART_SHARED + 16'h4, 32'h0018_0030);
  apb_write(side, REG_PART_SHARED + 16'h8, 32'h0008_0030);
  apb_write(side, REG_PART_SHARED + 16'hC, 32'h0018_0030);
  apb_write(side, REG_PART_SHARED + 16'h10, 32'h0008_0030);
  apb_write(side, REG_PART_COMMIT, 32'h1);
  wait_cycles(200);
  expect_partition(side, 6000);
endtask

// The host gives posted VC1 224 lines and 240 headers, more than one VC can take of the
// default partition (24 dedicated lines and the 192 shared), and posted VC0 only 16 lines
task automatic np_vc1_partition();
  apb_write(HOST, REG_PART_SHARED, 32'h0);
  apb_write(HOST, REG_PART_SHARED + 16'h4, 32'h0010_0030);
  apb_write(HOST, REG_PART_SHARED + 16'h8, 32'h0008_0030);
  apb_write(HOST, REG_PART_SHARED + 16'hC, 32'h00E0_00F0);
  apb_write(HOST, REG_PART_SHARED + 16'h10, 32'h0008_0030);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  wait_cycles(200);
  expect_partition(HOST, 6000);
endtask

// The dev holds its posted VC0 updates, so the host gets no posted VC0 credits back
function automatic void np_dev_hold(bit on);
  u_phy.credit_hold[DEV][int'(CU_P_HDR_VC0)]  = on;
  u_phy.credit_hold[DEV][int'(CU_P_DATA_VC0)] = on;
endfunction

// The host PF's writes must have stopped on the held credits with some of them queued
task automatic np_host_check_stopped(string name);
  int queued;
  int recent;
  queued = 0;
  recent = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != HOST || txn.func != 0 || !txn.is_write) continue;
    if (txn.resp_done && txn.resp == AXI_RESP_OKAY && !txn.landed) queued++;
    if (txn.landed && txn.t_landed >= longint'(cycle) - 500) recent++;
  end
  $display("MEASURED %s: the host PF has %0d writes queued, %0d landed in the last 500 cycles",
           name, queued, recent);
  if (queued == 0 || recent != 0)
    fail_now($sformatf(
             "%s: the held posted VC0 credits did not stop the writes of the host PF (%0d queued, %0d landed in the last 500 cycles)",
             name, queued, recent));
endtask

// Requests of list that have sent anything on the link
function automatic int np_sent(fdl_tb_txn list[$]);
  int sent;
  sent = 0;
  foreach (list[i]) sent += list[i].tlps_on_wire;
  return sent;
endfunction

// Completions taken on the host's msg_tx since the count stood at start. The host agent
// counts every TLP of its own that the port takes, and the only other one is the message.
function automatic int np_cpl_taken(int unsigned start, fdl_tb_msg_tlp message);
  return int'(u_host_msg.raw_sent - start) - (message.taken ? 1 : 0);
endfunction

task automatic np_wait_accepted(string name, fdl_tb_txn list[$]);
  longint from;
  bit open;
  from = longint'(cycle);
  do begin
    @(posedge clk);
    open = 0;
    foreach (list[i]) if (!list[i].addr_done) open = 1;
  end while (open && longint'(cycle) < from + longint'(ISO_BOUND));
  tb_check(!open, $sformatf("%s: s_axi did not accept all %0d reads within %0d cycles", name,
                            list.size(), ISO_BOUND));
endtask

// VF 1, VF 2 and VF 3 stream strict 128-byte writes on VC0 until the held credits stop
// them, and then each issues 16 reads of 2 KB on TC 0. That makes 128 requests per
// function, twice what one function may keep in the transmit queues, and they wait behind
// the function's writes. The host then resets VF 2 on VC1. No request of VF 2 can have
// reached the link, so every R beat of its reads must carry SLVERR, within the reset's
// bound, and the reset must end within that bound. The PF then reads 512 bytes 16 times on
// TC 0 and TC 4, and each read must end OKAY within ISO_BOUND.
task automatic test_np_share_reset();
  localparam int RESET_VF = 2;
  int holders[$];
  int kept[$];
  fdl_tb_txn held_reads[$];
  fdl_tb_txn reset_reads[$];
  fdl_tb_txn pf_reads[$];
  fdl_tb_cfg_req reset_req;
  longint start;
  longint seen_at;
  longint finish;
  int read_time;
  holders = '{1, 2, 3};
  kept = '{1, 3};
  room_bring_up(8);
  store_no_shared_pool();
  set_backpressure(0, 2);
  apb_read_time(DEV, read_time);

  // 32 writes open per function keeps the three within the bridge's 128 write entries
  foreach (holders[i]) void'(iso_add(DEV, 1, holders[i], 0, 0, 128, 128, 128, 32, 2, 8 + 8 * i));

  fork
    iso_generate(DEV);
    begin
      int bad;
      wait_cycles(1000);
      room_hold(1);
      wait_cycles(ROOM_HOLD_SETTLE);
      room_check_stopped("np_share_reset", holders);
      foreach (holders[i]) iso_stop_func(holders[i], DEV);
      @(posedge clk);

      // Reads behind the held writes
      foreach (holders[i]) begin
        for (int k = 0; k < NP_READS_PER_FUNC; k++) begin
          fdl_tb_txn txn;
          txn = make_txn(DEV, 0, holders[i], 0, 0, 0, 2048, 2048);
          if (txn == null) fail_now("no free host page for a read");
          `ROOM_ISSUE(txn, 32 + 8 * i + k % 8, held_reads);
          if (holders[i] == RESET_VF) reset_reads.push_back(txn);
        end
      end
      np_wait_accepted("np_share_reset", held_reads);
      wait_cycles(300);
      $display("MEASURED np_share_reset: %0d reads of functions %p accepted, %0d of their %0d requests sent",
               held_reads.size(), holders, np_sent(held_reads), 8 * held_reads.size());
      tb_check(np_sent(held_reads) == 0, $sformatf(
               "np_share_reset: %0d read requests passed the held posted writes of their function on VC0",
               np_sent(held_reads)));

      // Nothing of VF 2 is on the link, so no completion can end its reads before the reset
      foreach (reset_reads[i]) reset_reads[i].expect_slverr = 1;
      room_reset_start(RESET_VF, 1, reset_req, start);
      $display("cycle %0d: CfgWr reached the dev at %0d", cycle, start);
      seen_at = -1;
      finish  = -1;
      room_check_reset("np_share_reset", RESET_VF, reset_req, start, read_time, seen_at, finish);

      bad = 0;
      foreach (reset_reads[i]) begin
        fdl_tb_txn txn;
        txn = reset_reads[i];
        if (!txn.resp_done || txn.slverr_beats != txn.beats || txn.tlps_on_wire != 0 ||
            txn.t_resp > start + longint'(ISO_RESET_BOUND)) begin
          bad++;
          if (bad <= 4)
            $display("  %s: %0d requests sent, %s", txn.describe(), txn.tlps_on_wire,
                     txn.resp_done ? $sformatf("ended at %0d with %0d of %0d beats SLVERR",
                                               txn.t_resp, txn.slverr_beats, txn.beats) :
                                     "open");
        end
      end
      $display("MEASURED np_share_reset: %0d of the %0d reads of VF %0d did not end with SLVERR on every beat by cycle %0d",
               bad, reset_reads.size(), RESET_VF, start + longint'(ISO_RESET_BOUND));
      tb_check(bad == 0, $sformatf(
               "np_share_reset: %0d of %0d reads of VF %0d held behind its writes did not end with SLVERR on every beat within %0d cycles of its reset",
               bad, reset_reads.size(), RESET_VF, ISO_RESET_BOUND));

      // Reads of the PF on both VCs
      for (int k = 0; k < 16; k++) begin
        fdl_tb_txn txn;
        txn = make_txn(DEV, 0, 0, (k < 8) ? 0 : 4, 0, 0, 512, 512);
        if (txn == null) fail_now("no free host page for a read of the PF");
        `ROOM_ISSUE(txn, 64 + k, pf_reads);
      end
      begin
        longint issued_at;
        issued_at = longint'(cycle);
        while (!room_all_ended(pf_reads) && longint'(cycle) <= issued_at + longint'(ISO_BOUND))
          @(posedge clk);
      end
      $display("MEASURED np_share_reset: %0d of the %0d requests of the PF's reads sent",
               np_sent(pf_reads), 2 * pf_reads.size());
      room_check_bound("np_share_reset reads of the PF", pf_reads);

      room_hold(0);
      room_after_reset(RESET_VF, longint'(cycle) + 60000);
      wait_cycles(1000);
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held("np_share_reset", kept);
endtask

// Cycles of takes from index first on, for the log
function automatic string np_cycle_list(longint cycles[$], int first);
  string text;
  text = "";
  for (int i = first; i < cycles.size(); i++)
    text = {text, (i == first) ? "" : " ", $sformatf("%0d", cycles[i])};
  return text;
endfunction

// The host PF's writes that have not landed at the dev
function automatic int np_host_unlanded(output longint last_landed);
  int open;
  open = 0;
  last_landed = -1;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != HOST || txn.func != 0 || !txn.is_write) continue;
    if (!txn.landed) open++;
    else if (txn.t_landed > last_landed) last_landed = txn.t_landed;
  end
  return open;
endfunction

// The host's translation completions leave its msg_tx as completions of the host PF on
// VC0. The dev holds its posted VC0 updates, with no shared pool, and the host PF streams
// strict 128-byte writes on VC0 to dev VFs 4 and 5 until they stop. VF 1 and VF 2 of the
// dev translate, and each reads 8 fresh 4 KB pages, so the host answers 16 translation
// requests, one every NP_ANSWER_GAP cycles. Every answer waits in the host behind the
// PF's writes, so msg_tx must take 8 of them and hold the 9th as long as the credits are
// held. A message of host function 1 on VC1, queued once all 16 are answered, sits behind
// them on msg_tx and must wait too. After the release the completions still wait for the
// PF's writes, which drain at the pace of the dev's 24 posted VC0 lines, so the ISO_BOUND
// for the completions and the message runs from the later of the release and the last
// landing of those writes.
task automatic test_msg_tx_cpl_held();
  localparam int WRITE_DRAIN_LIMIT = 80000;
  int xlat_funcs[$];
  int targets[$];
  int watched[$];
  fdl_tb_txn reads[$];
  fdl_tb_msg_tlp later;
  longint take_cycles[$];
  int held_takes;
  bit watching;
  int unsigned taken_before;
  int unsigned answered_before;
  int unsigned requested_before;
  int taken;
  int answered;
  longint release_at;
  longint landed_at;
  longint settled_at;
  xlat_funcs = '{1, 2};
  targets = '{4, 5};
  watched = '{1, 2, 4, 5};
  room_bring_up(8);
  foreach (xlat_funcs[i]) ats_enable(xlat_funcs[i]);
  cfg_wait(20000);
  np_no_shared_pool(DEV);
  set_backpressure(0, 2);
  foreach (targets[i]) void'(iso_add(HOST, 1, targets[i], 0, 0, 128, 128, 128, 16, 2, 8 + 8 * i));

  fork
    iso_generate(HOST);
    begin
      longint from;
      wait_cycles(1000);
      np_dev_hold(1);
      wait_cycles(ROOM_HOLD_SETTLE);
      np_host_check_stopped("msg_tx_cpl_held");
      foreach (targets[i]) iso_stop_func(targets[i], HOST);
      @(posedge clk);

      // Cycle of every TLP the host's msg_tx takes from here on
      taken_before = u_host_msg.raw_sent;
      answered_before = ats_host.completions;
      watching = 1;
      fork
        begin
          int unsigned seen;
          seen = taken_before;
          while (watching) begin
            @(posedge clk);
            if (u_host_msg.raw_sent != seen) begin
              take_cycles.push_back(longint'(cycle));
              seen = u_host_msg.raw_sent;
            end
          end
        end
      join_none

      // Reads that miss on pages of their own, with every answer held at first
      requested_before = ats_host.requests;
      foreach (xlat_funcs[i]) begin
        for (int k = 0; k < NP_XLAT_READS; k++) begin
          fdl_tb_txn txn;
          txn = xlat_txn(0, xlat_funcs[i], 256, 12);
          if (txn == null) fail_now("no free host page for a read");
          ats_host.hold_page[page_key(txn)] = 1;
          `ROOM_ISSUE(txn, 32 + 8 * i + k, reads);
        end
      end
      from = longint'(cycle);
      while (int'(ats_host.requests - requested_before) < reads.size() &&
             longint'(cycle) < from + 4 * longint'(ISO_BOUND))
        @(posedge clk);
      tb_check(int'(ats_host.requests - requested_before) == reads.size(), $sformatf(
               "msg_tx_cpl_held: %0d of %0d translation requests reached the host within %0d cycles",
               ats_host.requests - requested_before, reads.size(), 4 * ISO_BOUND));

      // Answers one at a time, so that each completion reaches the transmit queues long
      // before the next one is offered
      foreach (reads[i]) begin
        ats_host.hold_page.delete(page_key(reads[i]));
        wait_cycles(NP_ANSWER_GAP);
      end
      answered = int'(ats_host.completions - answered_before);
      tb_check(answered == 2 * NP_XLAT_READS, $sformatf(
               "msg_tx_cpl_held: the host answered %0d of the %0d translation requests",
               answered, 2 * NP_XLAT_READS));

      // The agent offers its translation completions ahead of queued TLPs, so a message
      // pushed once every answer is queued reaches msg_tx behind all of them
      begin
        tlp_hdr_t hdr;
        info_msg_t info;
        hdr = '0;
        hdr.tlp_type = TLP_MSG;
        hdr.vc = 1'b1;
        hdr.req_id = 16'd1;
        info = '0;
        info.code = 8'(rng.next32());
        info.target = FUNC_W'(3);
        info.payload = 50'({rng.next32(), rng.next32()});
        hdr.info = info;
        later = new(hdr, '0);
        u_dev_msg.expect_rx(later);
        u_host_msg.push_tlp(later);
      end

      wait_cycles(ISO_BOUND);
      taken = np_cpl_taken(taken_before, later);
      held_takes = take_cycles.size();
      $display("MEASURED msg_tx_cpl_held: the host answered %0d translation requests, its msg_tx took %0d of the completions while posted VC0 credits were held (at cycles %s), %0d read requests sent, message %s",
               answered, taken, np_cycle_list(take_cycles, 0), np_sent(reads),
               later.taken ? "taken" : "not taken");
      tb_check(taken == NP_MSG_CPL_ROOM + NP_MSG_PORT_REGS && msg_host.tx_valid, $sformatf(
               "msg_tx_cpl_held: with completions of the host PF waiting behind its posted VC0 writes, msg_tx took %0d of %0d completions offered, expected %0d",
               taken, answered, NP_MSG_CPL_ROOM + NP_MSG_PORT_REGS));
      tb_check(np_sent(reads) == 0, $sformatf(
               "msg_tx_cpl_held: %0d read requests were sent, so translation completions passed the host PF's held posted writes",
               np_sent(reads)));
      tb_check(!later.taken && !later.done,
               "msg_tx_cpl_held: the message offered behind the completions was taken while a completion ahead of it waited");

      // Release
      release_at = longint'(cycle);
      np_dev_hold(0);
      while (np_host_unlanded(landed_at) != 0 &&
             longint'(cycle) <= release_at + longint'(WRITE_DRAIN_LIMIT))
        @(posedge clk);
      tb_check(np_host_unlanded(landed_at) == 0, $sformatf(
               "msg_tx_cpl_held: %0d writes of the host PF had not landed %0d cycles after the release",
               np_host_unlanded(landed_at), WRITE_DRAIN_LIMIT));
      settled_at = (landed_at > release_at) ? landed_at : release_at;
      while ((np_cpl_taken(taken_before, later) < answered || !later.done) &&
             longint'(cycle) <= settled_at + longint'(ISO_BOUND))
        @(posedge clk);
      watching = 0;
      taken = np_cpl_taken(taken_before, later);
      $display("MEASURED msg_tx_cpl_held: released at %0d, msg_tx took TLPs at cycles %s, the host PF's last write landed %0d cycles after the release, and %0d cycles later msg_tx had taken %0d of %0d completions, and the message %s",
               release_at, np_cycle_list(take_cycles, held_takes), landed_at - release_at,
               longint'(cycle) - settled_at, taken, answered,
               later.done ? $sformatf("arrived at %0d", later.t_done) : "had not arrived");
      tb_check(taken == answered && later.done, $sformatf(
               "msg_tx_cpl_held: %0d cycles after the host PF's last held write landed msg_tx had taken %0d of %0d completions and the message %s",
               ISO_BOUND, taken, answered, later.done ? "had arrived" : "had not arrived"));
      wait_cycles(1000);
      gen_stop[HOST] = 1;
    end
  join
  drain(80000);
  room_check_held("msg_tx_cpl_held", watched);
endtask

// Twelve VFs stream strict 128-byte writes on VC0 until the held posted VC0 credits stop
// them, six open each, which keeps the bridge's write entries and parking blocks short of
// their totals. The PF and VFs 13 to 15 then stream 512-byte writes on VC1. VC1 writes are
// ordered against nothing on VC0 and the host's partition gives posted VC1 enough credits,
// so over 20,000 cycles they must fill 95% of the TLP space, the target for sustained
// 512-byte writes.
task automatic test_dma_vc1_under_vc0_hold();
  int held[$];
  int flowing[$];
  longint window_start;
  for (int f = 1; f <= 12; f++) held.push_back(f);
  flowing = '{0, 13, 14, 15};
  room_bring_up(16);
  np_vc1_partition();
  set_backpressure(0, 2);
  link_mon[DEV].filler_check = 1;

  fork
    iso_generate(DEV);
    begin
      wait_cycles(200);
      room_hold(1);
      foreach (held[i]) void'(iso_add(DEV, 1, held[i], 0, 0, 128, 128, 128, 6, 4, 8 * i));
      wait_cycles(ROOM_HOLD_SETTLE);
      room_check_stopped("dma_vc1_under_vc0_hold", held);

      // VC1 writes, measured after a warm-up
      foreach (flowing[i])
        void'(iso_add(DEV, 1, flowing[i], 4, 7, 512, 512, 512, 8, 1, 128 + 16 * i));
      wait_cycles(2000);
      window_start = longint'(cycle);
      link_mon[DEV].start_window();
      wait_cycles(NP_VC1_WINDOW);
      link_mon[DEV].measuring = 0;

      // No VC0 write may have left in the window, or its bytes would count
      foreach (held[i]) begin
        int backlog;
        int recent;
        store_flood_state(held[i], window_start, backlog, recent);
        tb_check(recent == 0, $sformatf(
                 "dma_vc1_under_vc0_hold: %0d VC0 writes of function %0d landed in the window while posted VC0 credits were held",
                 recent, held[i]));
      end
      $display("%s", link_mon[DEV].filler_summary());
      $display("MEASURED dma_vc1_under_vc0_hold: VC1 writes of functions %p filled %0.2f%% of TLP space over %0d slots (%0d NOP flits) with posted VC0 held",
               flowing, 100.0 * link_mon[DEV].efficiency(), link_mon[DEV].window_slots,
               link_mon[DEV].window_nop);
      tb_check(link_mon[DEV].efficiency() >= 0.95, $sformatf(
               "dma_vc1_under_vc0_hold: VC1 512-byte writes filled %0.2f%% of TLP space while posted VC0 credits were held, below 95%%",
               100.0 * link_mon[DEV].efficiency()));

      foreach (flowing[i]) iso_stop_func(flowing[i], DEV);
      room_hold(0);
      wait_cycles(1000);
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held("dma_vc1_under_vc0_hold", held);
endtask

`FDL_TOP_TEST(np_share_reset)
`FDL_TOP_TEST(msg_tx_cpl_held)
`FDL_TOP_TEST(dma_vc1_under_vc0_hold)
