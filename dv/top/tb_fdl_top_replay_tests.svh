// Replay tests of the top level, with the model counterexamples as directed cases

// Every request accepted before the link went down has its response by now
task automatic expect_answered(longint down_at, ref fdl_tb_txn open_requests[$]);
  foreach (ref_model.all_txns[i]) begin
    fdl_tb_txn txn;
    txn = ref_model.all_txns[i];
    if (txn.aborted || txn.t_addr > down_at || !txn.addr_done || txn.resp_done) continue;
    open_requests.push_back(txn);
  end
  tb_check(open_requests.size() == 0, $sformatf(
           "%0d requests without a response %0d cycles after the link went down, the first %s",
           open_requests.size(), longint'(cycle) - down_at,
           open_requests.size() > 0 ? open_requests[0].describe() : ""));
endtask

// How the requests left open by a link down ended
function automatic void report_open(fdl_tb_txn open_requests[$], longint down_at);
  foreach (open_requests[i]) begin
    int error_beats;
    error_beats = open_requests[i].is_write ? int'(open_requests[i].resp != AXI_RESP_OKAY) :
        open_requests[i].slverr_beats;
    $display("left open at link down: %s, answered %0d cycles after it with %0d error beats",
             open_requests[i].describe(), open_requests[i].t_resp - down_at, error_beats);
  end
endfunction

task automatic stat_read(int side, int id, output int value);
  logic [31:0] data;
  apb_read(side, REG_STAT + 16'(4 * id), data);
  value = int'(data);
endtask

// Sustained strict 512-byte writes from the device, one VC
task automatic stream_setup();
  bring_up(8);
  set_backpressure(0, 2);
  write_percent = 100;
  relaxed_percent = 0;
  tc_max = 0;
  max_outstanding[DEV] = 64;
endtask

// One write of size bytes from an idle device, starting a fresh 512-byte block
task automatic single_write(int size);
  fdl_tb_txn txn;
  txn = make_txn(DEV, 1, 0, 0, 0, 0, size, 512);
  issue(txn);
  drain(20000);
  wait_cycles(400);
endtask

task automatic expect_replay_counts(int from_side, int snaks, int gbns, int replays);
  int to_side;
  to_side = 1 - from_side;
  tb_check(link_mon[to_side].snak_count == snaks, $sformatf(
           "%0d selective naks from %s, %0d expected", link_mon[to_side].snak_count,
           side_name(to_side), snaks));
  tb_check(link_mon[to_side].gbn_count == gbns, $sformatf(
           "%0d go-back-N naks from %s, %0d expected", link_mon[to_side].gbn_count,
           side_name(to_side), gbns));
  if (replays >= 0) begin
    tb_check(link_mon[from_side].replay_flits == replays, $sformatf(
             "%s replayed %0d flits, %0d expected", side_name(from_side),
             link_mon[from_side].replay_flits, replays));
  end
endtask

// The transmitter acts once on each new nak, however many headers repeat it
task automatic expect_one_rewind_per_nak(int from_side);
  int naks;
  naks = link_mon[1-from_side].snak_count + link_mon[1-from_side].gbn_count;
  $display("%s rewound %0d times for %0d naks", side_name(from_side), link_mon[from_side].rewinds,
           naks);
  tb_check(link_mon[from_side].rewinds <= naks, $sformatf(
           "%s rewound %0d times for %0d naks", side_name(from_side), link_mon[from_side].rewinds,
           naks));
endtask

task automatic expect_no_timer(int side);
  int expiries;
  stat_read(side, STAT_REPLAY_TIMER, expiries);
  tb_check(expiries == 0, $sformatf("%s replay timer expired %0d times", side_name(side), expiries));
  tb_check(u_phy.retrains == 0, "the link retrained");
endtask

function automatic void report_gaps(string name, int from_side);
  for (int i = 0; i < u_phy.gaps[from_side].size(); i++) begin
    $display("MEASURED %s: receive gap %0d cycles (bound %0d)", name, u_phy.gaps[from_side][i],
             2 * u_phy.latency + 40);
  end
endfunction

// A 512-byte write spans flits k to k+2 and flit k+1 arrives bad
task automatic test_replay_middle_flit();
  stream_setup();
  u_phy.inject_at(DEV, 1, 1, u_phy.PICK_MIDDLE, 0, 150);
  traffic(DEV, 600, 512, 512, 512);
  drain(60000);
  tb_check(u_phy.injected[DEV][1] == 1, "no middle flit was made bad");
  report_gaps("replay_middle_flit", DEV);
  check_gaps(DEV, 1);
  expect_replay_counts(DEV, 1, 0, 1);
  expect_no_timer(DEV);
endtask

// Flit 1,023 bad in one wrap, flit 0 bad in the next
task automatic test_replay_seq_wrap();
  int first;
  stream_setup();
  u_phy.inject_at(DEV, 1, 0, u_phy.PICK_SEQ, 1023, 0);
  u_phy.inject_at(DEV, 1, 2, u_phy.PICK_SEQ, 0, 1);
  traffic(DEV, 1200, 512, 512, 512);
  drain(60000);
  tb_check(u_phy.injected[DEV][1] == 2 && u_phy.injected_seq[DEV].size() == 2 &&
           u_phy.injected_seq[DEV][0] == 1023 && u_phy.injected_seq[DEV][1] == 0,
           "flits 1023 and 0 were not both made bad");
  report_gaps("replay_seq_wrap", DEV);
  check_gaps(DEV, 2);
  expect_replay_counts(DEV, 2, 0, 2);
  first = link_mon[HOST].nak_seqs.size();
  if (first == 2) begin
    tb_check(link_mon[HOST].nak_types[0] == int'(ACK_SNAK) && link_mon[HOST].nak_seqs[0] == 1023,
             $sformatf("first nak type %0d seq %0d, selective nak of 1023 expected",
                       link_mon[HOST].nak_types[0], link_mon[HOST].nak_seqs[0]));
    tb_check(link_mon[HOST].nak_types[1] == int'(ACK_SNAK) && link_mon[HOST].nak_seqs[1] == 0,
             $sformatf("second nak type %0d seq %0d, selective nak of 0 expected",
                       link_mon[HOST].nak_types[1], link_mon[HOST].nak_seqs[1]));
  end
  tb_check(link_mon[DEV].most_replays == 1, "a flit was replayed more than once");
  expect_no_timer(DEV);
endtask

// Two bad flits in one window: one go-back-N, no flit resent again and again, no retrain
task automatic test_replay_two_errors();
  int hold_full;
  bring_up(4);
  u_phy.inject(DEV, 1, 0, 100);
  u_phy.inject(DEV, 1, 1, 3);
  both_sides(300, 256, 2048, 1);
  drain(60000);
  tb_check(u_phy.injected[DEV][1] == 2, "the two bad flits were not injected");
  $display("MEASURED replay_two_errors: %0d flits replayed, %0d at most of one sequence number",
           link_mon[DEV].replay_flits, link_mon[DEV].most_replays);
  stat_read(HOST, STAT_HOLD_FULL, hold_full);
  foreach (link_mon[HOST].nak_types[i])
    $display("host nak %0d: type %0d seq %0d at cycle %0d", i, link_mon[HOST].nak_types[i],
             link_mon[HOST].nak_seqs[i], link_mon[HOST].nak_cycles[i]);
  $display("MEASURED replay_two_errors: %0d go-back-N naks, %0d flits lost to a full hold buffer",
           link_mon[HOST].gbn_count, hold_full);
  tb_check(link_mon[HOST].gbn_count >= 1, "two bad flits in one window raised no go-back-N nak");
  expect_one_rewind_per_nak(DEV);
  tb_check(link_mon[DEV].most_replays <= 1 + link_mon[HOST].gbn_count, $sformatf(
           "one flit replayed %0d times", link_mon[DEV].most_replays));
  expect_no_timer(DEV);
endtask

// The replacement of a bad flit is lost and the replay timer recovers it
task automatic test_replay_lost_replacement();
  int expiries;
  bring_up(4);
  u_phy.inject(DEV, 1, 0, 3);
  u_phy.inject_at(DEV, u_phy.INJ_LOST, 0, u_phy.PICK_REPLAY, 0, 0);
  for (int i = 0; i < 10; i++) begin
    fdl_tb_txn txn;
    txn = make_txn(DEV, 1, i % 4, 0, 0, 0, 256, 4);
    issue(txn);
    wait_cycles(20);
  end
  drain(20000);
  tb_check(u_phy.injected[DEV][1] == 1 && u_phy.injected[DEV][u_phy.INJ_LOST] == 1,
           "the bad flit and the lost replacement were not both injected");
  stat_read(DEV, STAT_REPLAY_TIMER, expiries);
  for (int i = 0; i < u_phy.gaps[DEV].size(); i++)
    $display("MEASURED replay_lost_replacement: receive gap %0d cycles, %0d timer expiries",
             u_phy.gaps[DEV][i], expiries);
  tb_check(expiries == 1, $sformatf("replay timer expired %0d times, once expected", expiries));
  tb_check(u_phy.gaps[DEV].size() == 1, "the bad flit was not replaced exactly once");
  tb_check(u_phy.retrains == 0, "the link retrained");
  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask

// Every flit of the device lost: four expiries, retrain, a clean new session
task automatic test_replay_timer_retrain();
  int expiries[2];
  int waited;
  longint down_at;
  fdl_tb_txn open_requests[$];
  bring_up(4);
  fork
    both_sides(150, 4, 1024, 1);
    begin
      wait_cycles(800);
      ref_model.disrupt();
      u_phy.blackout[DEV] = 1;
      wait_cycles(200);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
      waited = 0;
      while (u_phy.retrains == 0 && waited < 12000) begin
        @(posedge clk);
        waited++;
      end
      down_at = longint'(cycle);
      ref_model.link_up[DEV]  = 0;
      ref_model.link_up[HOST] = 0;
      u_phy.blackout[DEV] = 0;
      $display("MEASURED replay_timer_retrain: retrain %0d cycles after the loss began",
               waited + 200);
      tb_check(u_phy.retrains == 1, "no retrain after the replay timer expiries");
    end
  join
  // The tracker sweep fails what the link down left open within 515 cycles
  wait_cycles(int'(down_at + 1024 - longint'(cycle)));
  expect_answered(down_at, open_requests);
  wait_link_up(20000);
  wait_cycles(500);
  ref_model.disrupted = 0;
  gen_stop[DEV] = 0;
  gen_stop[HOST] = 0;
  both_sides(100, 4, 1024, 1);
  drain(80000);
  report_open(open_requests, down_at);
  for (int s = 0; s < 2; s++) stat_read(s, STAT_REPLAY_TIMER, expiries[s]);
  $display("MEASURED replay_timer_retrain: %0d dev and %0d host timer expiries", expiries[DEV],
           expiries[HOST]);
  tb_check(expiries[DEV] == 4 || expiries[HOST] == 4, "no side counted four expiries");
  tb_check(expiries[DEV] <= 4 && expiries[HOST] <= 4, "more than four expiries before retrain");
  tb_check(u_phy.retrains == 1, "more than one retrain");
endtask

// Counterexample 1: flits n and n+1 bad in consecutive cycles. Whether the far end
// stamps a header between its two decisions depends on its slot phase, so each pair
// goes out with the link one cycle longer than the one before. Without a stamp between, only a go-back-N nak goes out and the
// transmitter replays from n once. With one, each nak is acted on once.
task automatic test_replay_cex1_back_to_back();
  int hits;
  stream_setup();
  hits = 0;
  for (int pair = 0; pair < 6; pair++) begin
    int snaks;
    int gbns;
    int rewinds;
    snaks = link_mon[HOST].snak_count;
    gbns = link_mon[HOST].gbn_count;
    rewinds = link_mon[DEV].rewinds;
    u_phy.latency = 64 + pair;
    u_phy.inject_at(DEV, 1, pair % 3, u_phy.PICK_PAIR, 0, 2);
    traffic(DEV, 150, 512, 512, 512);
    drain(60000);
    tb_check(u_phy.injected_at[DEV].size() == 2 * (pair + 1) &&
             u_phy.injected_at[DEV][2*pair+1] == u_phy.injected_at[DEV][2*pair] + 1,
             "no two new flits one cycle apart were made bad");
    snaks = link_mon[HOST].snak_count - snaks;
    gbns = link_mon[HOST].gbn_count - gbns;
    rewinds = link_mon[DEV].rewinds - rewinds;
    $display("pair %0d: %0d selective and %0d go-back-N naks, %0d rewinds", pair, snaks, gbns,
             rewinds);
    tb_check(gbns == 1 && snaks <= 1 && rewinds >= 1 && rewinds <= snaks + gbns, $sformatf(
             "pair %0d: %0d selective and %0d go-back-N naks, %0d rewinds", pair, snaks, gbns,
             rewinds));
    if (snaks == 0 && rewinds == 1) hits++;
  end
  $display("MEASURED replay_cex1_back_to_back: %0d of 6 pairs raised only a go-back-N nak", hits);
  tb_check(hits > 0, "no pair arrived without a header stamped between its two decisions");
  expect_no_timer(DEV);
endtask

// Counterexample 2: the header with the selective nak is bad, then flit n+1 is bad
task automatic test_replay_cex2_lost_nak();
  stream_setup();
  u_phy.inject(DEV, 1, 0, 100);
  u_phy.inject(DEV, 1, 1, 0);
  u_phy.inject_at(HOST, 1, 2, u_phy.PICK_NAK, int'(ACK_SNAK), 0);
  traffic(DEV, 400, 512, 512, 512);
  drain(60000);
  tb_check(u_phy.injected[DEV][1] == 2, "the two bad flits were not injected");
  tb_check(u_phy.injected[HOST][1] == 1, "no header with the selective nak was made bad");
  tb_check(link_mon[HOST].gbn_count == 1, $sformatf(
           "%0d go-back-N naks, one expected", link_mon[HOST].gbn_count));
  tb_check(link_mon[DEV].replay_flits > 0, "the go-back-N nak was not acted on");
  expect_one_rewind_per_nak(DEV);
  expect_no_timer(DEV);
endtask

// Counterexample 4: the last payload flits of a burst are lost, NOP flits follow
task automatic test_replay_cex4_lost_tail();
  bring_up(4);
  wait_cycles(400);
  u_phy.inject_at(DEV, u_phy.INJ_LOST, 0, u_phy.PICK_NEW, 0, 0);
  single_write(64);
  expect_replay_counts(DEV, 1, 0, 1);
  u_phy.inject_at(DEV, u_phy.INJ_LOST, 0, u_phy.PICK_NEW, 0, 0);
  u_phy.inject_at(DEV, u_phy.INJ_LOST, 0, u_phy.PICK_NEW, 0, 0);
  single_write(300);
  tb_check(u_phy.injected[DEV][u_phy.INJ_LOST] == 3, "not every planned flit was lost");
  expect_replay_counts(DEV, 1, 1, 3);
  report_gaps("replay_cex4_lost_tail", DEV);
  check_gaps(DEV, 3);
  expect_no_timer(DEV);
endtask

// Counterexample 6: flit n bad, n+1 lost, then NOP flits
task automatic test_replay_cex6_bad_then_lost();
  bring_up(4);
  wait_cycles(400);
  u_phy.inject(DEV, 1, 0, 0);
  u_phy.inject_at(DEV, u_phy.INJ_LOST, 0, u_phy.PICK_NEW, 0, 0);
  single_write(300);
  tb_check(u_phy.injected[DEV][1] == 1 && u_phy.injected[DEV][u_phy.INJ_LOST] == 1,
           "the bad and the lost flit were not both injected");
  for (int i = 0; i < u_phy.injected_seq[DEV].size(); i++)
    $display("flit %0d made bad or lost at cycle %0d", u_phy.injected_seq[DEV][i],
             u_phy.injected_at[DEV][i]);
  for (int i = 0; i < link_mon[HOST].nak_types.size(); i++)
    $display("host nak %0d: type %0d seq %0d at cycle %0d", i, link_mon[HOST].nak_types[i],
             link_mon[HOST].nak_seqs[i], link_mon[HOST].nak_cycles[i]);

  // The selective nak for n turns into a go-back-N nak for n. Later naks depend on
  // slot timing, and each must be acted on once.
  tb_check(link_mon[HOST].nak_types.size() >= 2 && u_phy.injected_seq[DEV].size() == 2 &&
           link_mon[HOST].nak_types[0] == int'(ACK_SNAK) &&
           link_mon[HOST].nak_seqs[0] == u_phy.injected_seq[DEV][0] &&
           link_mon[HOST].nak_types[1] == int'(ACK_GBN) &&
           link_mon[HOST].nak_seqs[1] == u_phy.injected_seq[DEV][0],
           "the selective nak was not followed by a go-back-N nak for the same flit");
  expect_one_rewind_per_nak(DEV);
  expect_no_timer(DEV);
endtask

// Counterexample 7: a selective replay due on an idle transmitter, with a held flit
task automatic test_replay_cex7_idle_replay();
  bring_up(4);
  wait_cycles(400);
  u_phy.inject(DEV, 1, 0, 0);
  single_write(300);
  tb_check(u_phy.injected[DEV][1] == 1, "the bad flit was not injected");
  expect_replay_counts(DEV, 1, 0, 1);
  report_gaps("replay_cex7_idle_replay", DEV);
  check_gaps(DEV, 1);
  expect_no_timer(DEV);
endtask
