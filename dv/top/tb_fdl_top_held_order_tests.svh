// Held host requests in arrival order, and completion room while functions are stalled

// A read of the PF that nothing ahead of it holds back is carried out at once. It then
// needs the memory's 24 cycles, six in the manager and its turn on the link. The queues'
// round robin over function and VC gives the PF's completions one TLP in four against
// three writers (one 512-byte write of each and the completion, 1,728 bytes, about 14
// cycles at 123 bytes a cycle), and at most the 24 one-line completions that the memory
// returned within those 24 cycles are ahead of it, about 380 cycles in all. We hold it to
// the shortest completion timeout, as for any read that nothing holds back.
localparam int ARRIVAL_BOUND = ISO_BOUND;
// Completion timeout of the host's PF at its reset code of 6
localparam int ARRIVAL_TIMEOUT = 1 << (10 + 6);
localparam int ARRIVAL_MEMORY = 24;
localparam int ARRIVAL_PF_LOG2 = 22;
localparam int ARRIVAL_VF_LOG2 = 20;

// Share turnover on an idle link: 48 reads of 256 bytes fill the share of 96 units, and
// their completions of 68 DWs take 56 flits of 59 DWs, one every 48/25 cycles
localparam int ARRIVAL_SHARE_READS = 96 / 2;
localparam int ARRIVAL_TURN_FLITS = (ARRIVAL_SHARE_READS * 68 + 58) / 59;
localparam int ARRIVAL_TURN = ARRIVAL_MEMORY + 6 + (ARRIVAL_TURN_FLITS * 48 + 24) / 25;

// The PF's reads under a stall, from the last one sent
localparam int ARRIVAL_RESERVE_BOUND = 3000;

// Host AXI IDs: the streams cycle through their own range, the PF's reads under a stall
// have one each above it
localparam int ARRIVAL_STREAM_IDS = 192;
localparam int ARRIVAL_PF_ID_BASE = 192;

bit arrival_reads_on = 0;
bit arrival_writes_on = 0;

// Host reads as the host's monitor saw their MRd, and the cycles of the MRd and of the
// dev's completion on the wire
fdl_tb_txn arrival_unsent[$];
fdl_tb_txn arrival_waiting[$];
fdl_tb_txn arrival_seen[$];
longint arrival_wire[int unsigned];
longint arrival_sent[int unsigned];
int unsigned arrival_base[int unsigned];
bit arrival_watching = 0;

// Bring-up with a 4 MB PF BAR on both sides and 1 MB VF BARs on the dev, so that every open
// read of a BAR has a page of its own
task automatic arrival_bring_up(int funcs);
  active_funcs = funcs;
  reset_all();
  wait_link_up(5000);
  apb_write(HOST, REG_BAR_SIZE, 32'h0000_1000 | 32'(ARRIVAL_PF_LOG2));
  ref_model.cfg[HOST].pf_bar_log2 = ARRIVAL_PF_LOG2;
  apb_write(DEV, REG_BAR_SIZE, (32'(ARRIVAL_VF_LOG2) << 8) | 32'(ARRIVAL_PF_LOG2));
  ref_model.cfg[DEV].pf_bar_log2 = ARRIVAL_PF_LOG2;
  ref_model.cfg[DEV].vf_bar_log2 = ARRIVAL_VF_LOG2;
  configure(DEV, funcs);
  configure(HOST, funcs);
endtask

// Strict DMA writes of funcs in turn on TC 0 to the host's PF BAR, with an AW always
// queued at s_axi while fewer than limit are open
task automatic arrival_write_stream(int funcs[$], int size, int limit, int id_base);
  fdl_tb_txn unanswered[$];
  fdl_tb_txn list[$];
  int turn;
  turn = 0;
  while (arrival_writes_on) begin
    for (int i = unanswered.size() - 1; i >= 0; i--) begin
      if (unanswered[i].resp_done) unanswered.delete(i);
    end
    if (unanswered.size() < limit && u_dev_dma.aw_queue.size() < 2) begin
      fdl_tb_txn txn;
      txn = make_txn(DEV, 1, funcs[turn%funcs.size()], 0, 0, 0, size, size);
      if (txn != null) begin
        `ROOM_ISSUE(txn, id_base + turn % 16, list);
        unanswered.push_back(txn);
        turn++;
      end
    end
    @(posedge clk);
  end
endtask

// Host reads of the dev functions in targets, in turn, from host function 0 on TC 0, while
// fewer than limit are open. With big_every above 0 every big_every-th read is 256 bytes
// at a 256-byte boundary and the others one line, else every read is 256 bytes.
task automatic arrival_read_stream(int targets[$], int limit, int big_every,
                                   ref fdl_tb_txn list[$]);
  fdl_tb_txn unanswered[$];
  int turn;
  turn = 0;
  while (arrival_reads_on) begin
    for (int i = unanswered.size() - 1; i >= 0; i--) begin
      if (unanswered[i].resp_done) unanswered.delete(i);
    end
    if (unanswered.size() < limit && u_host_mmio.ar_queue.size() < 2) begin
      fdl_tb_txn txn;
      int size;
      size = (big_every == 0 || turn % big_every == big_every - 1) ? 256 : 128;
      txn = make_txn(HOST, 0, 0, 0, 0, targets[turn%targets.size()], size, size);
      if (txn != null) begin
        `ROOM_ISSUE(txn, turn % ARRIVAL_STREAM_IDS, list);
        unanswered.push_back(txn);
        arrival_unsent.push_back(txn);
        turn++;
      end
    end
    @(posedge clk);
  end
endtask

// Follows each host read to its MRd on the host's wire and then to the dev's completion.
// A completion is counted against the count of its requester, tag and generation when the
// MRd was seen, because those come back once the tag has gone round its generations.
task automatic arrival_watch();
  int unsigned completions;
  completions = ref_model.cpl_total[DEV];
  arrival_watching = 1;
  while (arrival_watching) begin
    for (int i = 0; i < arrival_unsent.size(); i++) begin
      fdl_tb_txn txn;
      txn = arrival_unsent[i];
      if (txn.tlps_on_wire == 0) continue;
      arrival_wire[txn.uid] = longint'(cycle);
      arrival_base[txn.uid] = ref_model.completions_for(DEV, txn.mrd_hdrs[0]);
      arrival_seen.push_back(txn);
      arrival_waiting.push_back(txn);
      arrival_unsent.delete(i);
      i--;
    end
    for (int i = arrival_waiting.size() - 1; i >= 0 && ref_model.cpl_total[DEV] != completions;
         i--) begin
      fdl_tb_txn txn;
      txn = arrival_waiting[i];
      if (ref_model.completions_for(DEV, txn.mrd_hdrs[0]) > arrival_base[txn.uid]) begin
        arrival_sent[txn.uid] = longint'(cycle);
        arrival_waiting.delete(i);
      end
    end
    completions = ref_model.cpl_total[DEV];
    @(posedge clk);
  end
endtask

// Each read's completion must leave the dev within bound of the later of its arrival and
// the last completion of the reads that arrived before it, and reach the host within the
// requester's completion timeout. A read without a completion counts up to now.
function automatic void arrival_check_order(string name, int bound);
  longint earlier_last;
  longint group_wire;
  longint group_last;
  longint worst;
  longint worst_total;
  int late;
  int timed_out;
  int unanswered;
  fdl_tb_txn worst_txn;
  earlier_last = -1;
  group_wire = -1;
  group_last = -1;
  worst = 0;
  worst_total = 0;
  late = 0;
  timed_out = 0;
  unanswered = 0;
  worst_txn = null;

  foreach (arrival_seen[i]) begin
    fdl_tb_txn txn;
    longint wire_at;
    longint arrival;
    longint sent;
    longint ready;
    longint waited;
    int passed;
    txn = arrival_seen[i];
    wire_at = arrival_wire[txn.uid];

    // Reads whose MRds share a cycle did not arrive before one another
    if (wire_at != group_wire) begin
      if (group_last > earlier_last) earlier_last = group_last;
      group_wire = wire_at;
    end
    arrival = wire_at + longint'(u_phy.latency);
    if (arrival_sent.exists(txn.uid)) begin
      sent = arrival_sent[txn.uid];
    end else begin
      sent = longint'(cycle);
      unanswered++;
    end
    if (sent > group_last) group_last = sent;
    ready = (earlier_last > arrival) ? earlier_last : arrival;
    waited = sent - ready;
    if (sent + longint'(u_phy.latency) - wire_at > worst_total)
      worst_total = sent + longint'(u_phy.latency) - wire_at;
    if (sent + longint'(u_phy.latency) - wire_at > longint'(ARRIVAL_TIMEOUT)) timed_out++;
    if (waited > worst) begin
      worst = waited;
      worst_txn = txn;
    end
    if (waited <= longint'(bound)) continue;
    late++;
    if (late > 4) continue;
    passed = 0;
    for (int j = i + 1; j < arrival_seen.size(); j++) begin
      if (arrival_wire[arrival_seen[j].uid] > wire_at && arrival_sent.exists(arrival_seen[j].uid) &&
          arrival_sent[arrival_seen[j].uid] < sent)
        passed++;
    end
    $display("  late: %s, MRd sent at %0d, ready at %0d, %s, %0d later reads answered before it",
             txn.describe(), wire_at, ready, arrival_sent.exists(txn.uid) ? $sformatf(
             "completion sent at %0d", sent) : "no completion", passed);
  end

  $display("MEASURED %s: %0d host reads, worst %0d cycles from ready to completion (bound %0d), worst %0d from MRd to completion at the host (timeout %0d), %0d late, %0d unanswered",
           name, arrival_seen.size(), worst, bound, worst_total, ARRIVAL_TIMEOUT, late,
           unanswered);
  if (worst_txn != null) $display("  slowest: %s", worst_txn.describe());
  tb_check(arrival_seen.size() > 0, {name, ": no host read reached the link"});
  tb_check(arrival_unsent.size() == 0, $sformatf("%s: %0d host reads never sent their MRd", name,
                                                 arrival_unsent.size()));
  tb_check(unanswered == 0, $sformatf("%s: %0d host reads got no completion by cycle %0d", name,
                                      unanswered, cycle));
  tb_check(timed_out == 0, $sformatf(
           "%s: %0d host reads got their completion more than %0d cycles after their MRd, the worst after %0d",
           name, timed_out, ARRIVAL_TIMEOUT, worst_total));
  tb_check(late == 0, $sformatf(
           "%s: %0d host reads got their completion more than %0d cycles after every read that arrived before them, the worst %0d: %s",
           name, late, bound, worst, worst_txn == null ? "" : worst_txn.describe()));
endfunction

// Waits until every read of list has ended, or until deadline
task automatic arrival_wait_answered(fdl_tb_txn list[$], longint deadline);
  while (!room_all_ended(list) && longint'(cycle) < deadline) @(posedge clk);
endtask

// VFs 1 to 3 stream 512-byte writes in turn on TC 0 while the host keeps up to 400 reads of
// the PF's BAR open on VC 0, one in ten of 256 bytes, for 60,000 cycles. The PF's reads
// must be carried out in the order they arrived, so none may wait more than ARRIVAL_BOUND
// after the reads that arrived before it have their completions, and none may reach the
// host's completion timeout (code 6).
task automatic test_held_read_order();
  localparam int RUN_CYCLES = 60000;
  localparam int OPEN_READS = 400;
  int writers[$];
  int targets[$];
  int checked[$];
  fdl_tb_txn reads[$];
  writers = '{1, 2, 3};
  targets = '{0};
  checked = '{0, 1, 2, 3};
  arrival_bring_up(4);
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_writes_on = 1;
  arrival_reads_on  = 1;

  fork
    arrival_write_stream(writers, 512, 144, 0);
    arrival_read_stream(targets, OPEN_READS, 10, reads);
    arrival_watch();
    begin
      wait_cycles(RUN_CYCLES);
      arrival_reads_on = 0;
      arrival_writes_on = 0;
      $display("MEASURED held_read_order: %0d host reads of the PF issued, %s", reads.size(),
               link_mon[DEV].summary());
      arrival_wait_answered(reads, longint'(cycle) + longint'(ARRIVAL_TIMEOUT) + 2048);
      wait_cycles(u_phy.latency + 16);
      arrival_watching = 0;
    end
  join
  arrival_check_order("held_read_order", ARRIVAL_BOUND);
  drain(80000);
  room_check_held("held_read_order", checked);
endtask

// The PF streams 256-byte reads of its BAR on an otherwise idle link with 256 open, far
// beyond its share of 96 units. Served in arrival order, a read waits for at most the 255
// reads issued before it, which the share turns over 48 at a time, each turn within
// ARRIVAL_TURN, and for one round trip of its own (ISO_BOUND).
task automatic test_held_read_idle();
  localparam int RUN_CYCLES = 20000;
  localparam int OPEN_READS = 256;
  localparam int TURNS = (OPEN_READS - 1 + ARRIVAL_SHARE_READS - 1) / ARRIVAL_SHARE_READS;
  localparam int BOUND = ISO_BOUND + TURNS * ARRIVAL_TURN;
  int targets[$];
  int checked[$];
  fdl_tb_txn reads[$];
  fdl_tb_txn worst_txn;
  longint worst;
  int late;
  targets = '{0};
  checked = '{0};
  arrival_bring_up(4);
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_reads_on = 1;

  fork
    arrival_read_stream(targets, OPEN_READS, 0, reads);
    begin
      wait_cycles(RUN_CYCLES);
      arrival_reads_on = 0;
      arrival_wait_answered(reads, longint'(cycle) + longint'(ARRIVAL_TIMEOUT) + 2048);
    end
  join

  worst = 0;
  worst_txn = null;
  late = 0;
  foreach (reads[i]) begin
    longint waited;
    waited = (reads[i].resp_done ? reads[i].t_resp : longint'(cycle)) - iso_issued[reads[i].uid];
    if (waited > worst) begin
      worst = waited;
      worst_txn = reads[i];
    end
    if (waited > longint'(BOUND) || !reads[i].resp_done) begin
      late++;
      if (late <= 4)
        $display("  late: %s issued %0d, %s", reads[i].describe(), iso_issued[reads[i].uid],
                 reads[i].resp_done ? $sformatf("ended at %0d", reads[i].t_resp) : "open");
    end
  end
  $display("MEASURED held_read_idle: %0d host reads of 256 bytes, %0d open at a time, worst %0d cycles from issue to response (bound %0d), %0d late",
           reads.size(), OPEN_READS, worst, BOUND, late);
  tb_check(reads.size() > 4 * OPEN_READS, $sformatf(
           "held_read_idle: only %0d host reads were issued", reads.size()));
  tb_check(late == 0, $sformatf(
           "held_read_idle: %0d of %0d host reads took more than %0d cycles from issue to response, the worst %0d: %s",
           late, reads.size(), BOUND, worst, worst_txn == null ? "" : worst_txn.describe()));
  drain(80000);
  room_check_held("held_read_idle", checked);
endtask

// VF reads that reached the memory and have not been answered, and the units their
// completions take
function automatic void arrival_vf_held(fdl_tb_txn list[$], output int reads, output int units);
  reads = 0;
  units = 0;
  foreach (list[i]) begin
    if (!list[i].far_ar_seen || list[i].resp_done) continue;
    reads++;
    units += lines_touched(list[i].addr, list[i].end_addr() - 1);
  end
endfunction

// 16 host reads of 128 bytes of the PF's BAR from host function 1, 20 cycles apart, on the
// VCs in vcs in turn. Every one must end OKAY within ARRIVAL_RESERVE_BOUND of the last.
task automatic arrival_pf_reads(string name, bit vcs[$], ref fdl_tb_txn list[$]);
  longint last;
  int late;
  for (int k = 0; k < 16; k++) begin
    fdl_tb_txn txn;
    txn = make_txn(HOST, 0, 1, vcs[k%vcs.size()] ? 4 : 0, 0, 0, 128, 128);
    if (txn == null) fail_now("no free page of the PF for a host read");
    `ROOM_ISSUE(txn, ARRIVAL_PF_ID_BASE + k, list);
    if (k < 15) wait_cycles(20);
  end
  last = longint'(cycle);
  arrival_wait_answered(list, last + longint'(ARRIVAL_RESERVE_BOUND));
  late = 0;
  foreach (list[i]) begin
    if (list[i].resp_done && list[i].resp == AXI_RESP_OKAY &&
        list[i].t_resp <= last + longint'(ARRIVAL_RESERVE_BOUND))
      continue;
    late++;
    if (late <= 4)
      $display("  PF read %s issued %0d, %0d requests sent, %s", list[i].describe(),
               iso_issued[list[i].uid], list[i].tlps_on_wire, list[i].far_ar_seen ?
               "at the memory" : "not at the memory");
  end
  $display("MEASURED %s: %0d of %0d host reads of the PF answered within %0d cycles of the last",
           name, list.size() - late, list.size(), ARRIVAL_RESERVE_BOUND);
  tb_check(late == 0, $sformatf(
           "%s: %0d of %0d host reads of the PF were not answered OKAY within %0d cycles of the last one issued at cycle %0d",
           name, late, list.size(), ARRIVAL_RESERVE_BOUND, last));
endtask

// VF 1 and VF 2 stream strict 128-byte writes in turn on VC 0 with no shared pool at the
// host. The host then holds its posted VC 0 updates, so both functions stall on VC 0, and
// 800 cycles into the hold it keeps up to 256 reads of 256 bytes of their BARs open on
// VC 0 for 1,500 cycles, whose completions rightly wait behind the writes. The PF has
// nothing queued, so its 16 reads on VC 1 must be answered.
task automatic test_stall_cpl_room();
  localparam int READ_CYCLES = 1500;
  int holders[$];
  int checked[$];
  bit vcs[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn pf_reads[$];
  holders = '{1, 2};
  checked = '{0, 1, 2};
  vcs = '{1};
  arrival_bring_up(4);
  store_no_shared_pool();
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_writes_on = 1;

  fork
    arrival_write_stream(holders, 128, 96, 0);
    begin
      int held_reads;
      int held_units;
      wait_cycles(1000);
      room_hold(1);
      wait_cycles(800);
      arrival_reads_on = 1;
      fork
        arrival_read_stream(holders, 256, 0, vf_reads);
        begin
          wait_cycles(READ_CYCLES);
          arrival_reads_on = 0;
        end
      join
      room_check_stopped("stall_cpl_room", holders);
      arrival_vf_held(vf_reads, held_reads, held_units);
      $display("MEASURED stall_cpl_room: %0d host reads of VF 1 and VF 2 issued, %0d at the memory and unanswered with %0d units",
               vf_reads.size(), held_reads, held_units);
      tb_check(vf_reads.size() >= 256, $sformatf(
               "stall_cpl_room: only %0d host reads of VF 1 and VF 2 were issued",
               vf_reads.size()));

      arrival_pf_reads("stall_cpl_room", vcs, pf_reads);
      room_hold(0);
      wait_cycles(1000);
      arrival_writes_on = 0;
    end
  join
  drain(80000);
  room_check_held("stall_cpl_room", checked);
endtask

// As stall_cpl_room, but the host keeps up to 128 reads of VF 1 and VF 2 open before the
// hold and stops at its start, so their completions already wait when the stall begins.
// Fewer than the 240 non-posted VC 0 headers that the dev advertises can wait in its
// receive buffer, so the PF's reads on VC 0 reach it too. The PF holds nothing, and the
// requirements let no function stall another, so its reads on both VCs must be answered.
task automatic test_stall_cpl_early();
  int holders[$];
  int checked[$];
  bit vcs[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn pf_reads[$];
  holders = '{1, 2};
  checked = '{0, 1, 2};
  vcs = '{0, 1};
  arrival_bring_up(4);
  store_no_shared_pool();
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_writes_on = 1;

  fork
    arrival_write_stream(holders, 128, 96, 0);
    begin
      int held_reads;
      int held_units;
      wait_cycles(1000);
      arrival_reads_on = 1;
      fork
        arrival_read_stream(holders, 128, 0, vf_reads);
        begin
          wait_cycles(1000);
          arrival_reads_on = 0;
          room_hold(1);
        end
      join
      wait_cycles(800);
      room_check_stopped("stall_cpl_early", holders);
      arrival_vf_held(vf_reads, held_reads, held_units);
      $display("MEASURED stall_cpl_early: %0d host reads of VF 1 and VF 2 issued, %0d at the memory and unanswered with %0d units",
               vf_reads.size(), held_reads, held_units);
      tb_check(held_reads > 0, {
               "stall_cpl_early: no completion of VF 1 or VF 2 waited behind the held writes, ",
               "so the case was not set up"});

      arrival_pf_reads("stall_cpl_early", vcs, pf_reads);
      room_hold(0);
      wait_cycles(1000);
      arrival_writes_on = 0;
    end
  join
  drain(80000);
  room_check_held("stall_cpl_early", checked);
endtask

`FDL_TOP_TEST(held_read_order)
`FDL_TOP_TEST(held_read_idle)
`FDL_TOP_TEST(stall_cpl_room)
`FDL_TOP_TEST(stall_cpl_early)
