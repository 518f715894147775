// DMA read places of the transmit queues that functions holding none can still take

localparam int RESERVE_VFS = 6;
localparam int RESERVE_VF_READS = 4;
localparam int RESERVE_VF_READ_BYTES = 4096;
// Six VFs at four reads each, one read every four cycles, all issued within the first 100
// cycles of the hold
localparam int RESERVE_READ_GAP = 4;
localparam int RESERVE_ISSUE_WINDOW = 100;
// No VC is stalled until 256 cycles after its last posted TLP went out
localparam int RESERVE_STALL_WINDOW = 256;

// Reads of each function of funcs in turn, one every gap cycles, on ARIDs of its own
task automatic reserve_issue_reads(int funcs[$], int count, int bytes, int gap, int id_base,
                                   ref fdl_tb_txn reads[$]);
  for (int k = 0; k < count; k++) begin
    foreach (funcs[i]) begin
      fdl_tb_txn txn;

      // The streams draw pages at the rising edge, so these draw theirs at the falling one
      @(negedge clk);
      txn = make_txn(DEV, 0, funcs[i], 0, 0, 0, bytes, bytes);
      if (txn == null)
        fail_now($sformatf("no free host page for a read of function %0d", funcs[i]));
      `ROOM_ISSUE(txn, id_base + count * i + k, reads);
      wait_cycles(gap - 1);
    end
  end
endtask

// Requests that the reads of list are split into
function automatic int reserve_requests(fdl_tb_txn list[$]);
  int total;
  total = 0;
  foreach (list[i]) total += stall_pieces(list[i]);
  return total;
endfunction

// Posted TLPs of the writes of funcs that have gone on the link
function automatic int reserve_writes_sent(int funcs[$]);
  int sent;
  sent = 0;
  foreach (iso_txns[i])
    if (iso_txns[i].side == DEV && iso_txns[i].is_write && iso_in(iso_txns[i].func, funcs))
      sent += iso_txns[i].tlps_on_wire;
  return sent;
endfunction

// Requests of the accepted reads of funcs that are not yet on the link
function automatic int reserve_unsent(int funcs[$]);
  int unsent;
  unsent = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != DEV || txn.is_write || !txn.addr_done || !iso_in(txn.func, funcs)) continue;
    unsent += stall_pieces(txn) - txn.tlps_on_wire;
  end
  return unsent;
endfunction

// Bytes of the reads of func that ended OKAY in [from, to), per cycle
function automatic real reserve_read_rate(int func, longint from, longint to);
  longint bytes;
  bytes = 0;
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    txn = iso_txns[i];
    if (txn.side != DEV || txn.is_write || txn.func != func || !txn.resp_done) continue;
    if (txn.resp != AXI_RESP_OKAY || txn.t_resp < from || txn.t_resp >= to) continue;
    bytes += longint'(txn.nbytes);
  end
  return real'(bytes) / real'(to - from);
endfunction

// VFs 1 to 6 stream strict 128-byte writes on VC0. The peer keeps the posted VC0 credits,
// and within the first 100 cycles of the hold each VF issues four reads of 4 KB on TC 0,
// which wait behind its writes. A function takes no new read once it holds more than 16
// places, so in issue order the first read of each VF is taken (96 places). After that a
// VF that holds any places takes a read only while all hold at most 112, so VF 1 and VF 2
// get a second read and the VFs hold 128 places through the stall. The PF, holding none,
// takes a read while all hold at most 144, so it still gets its reads. Without the 112
// rule the VFs would take 160 places and the PF none.
// The rule alone does not keep the VFs at 144 in every order. Both reads of VFs 1 to 4
// taken before the first reads of VFs 5 and 6 would also make 160. Each 4 KB read is
// split one piece a cycle before the bridge can pick it, so here the reads are picked in
// issue order, 16 cycles apart, and every pick sees the ones before it.
// The PF's 16 reads of 512 bytes, on TC 0 and TC 4, must each send both requests and end
// OKAY within STALL_BOUND of their issue.
task automatic test_reserve_dma_early();
  string name;
  int vfs[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn pf_reads[$];
  longint hold_start;
  longint last_issue;
  longint issued;
  longint taken_by;
  longint last_sent;
  bit watch_done;
  name = "reserve_dma_early";
  for (int f = 1; f <= RESERVE_VFS; f++) vfs.push_back(f);
  room_bring_up(RESERVE_VFS + 1);
  store_no_shared_pool();
  set_backpressure(0, 2);
  foreach (vfs[i])
    void'(iso_add(DEV, 1, vfs[i], 0, 0, 128, 128, 128, STALL_OPEN_WRITES, 2, 8 * vfs[i]));

  fork
    iso_generate(DEV);
    begin
      wait_cycles(1000);

      // The host's memory answers writes slowly, so its posted credits come back slowly and
      // each VF has writes queued when the hold begins. Its reads then wait behind them.
      u_host_mem.b_delay_max = 32;
      last_sent = longint'(cycle);
      watch_done = 0;

      // Note when the VFs last put a posted TLP on the link
      fork
        begin
          int count;
          count = reserve_writes_sent(vfs);
          while (!watch_done) begin
            @(posedge clk);
            if (reserve_writes_sent(vfs) != count) begin
              count = reserve_writes_sent(vfs);
              last_sent = longint'(cycle);
            end
          end
        end
      join_none

      wait_cycles(200);
      foreach (vfs[i]) $display("MEASURED %s: at the hold %s", name, iso_backlog(vfs[i]));
      hold_start = longint'(cycle);
      room_hold(1);

      reserve_issue_reads(vfs, RESERVE_VF_READS, RESERVE_VF_READ_BYTES, RESERVE_READ_GAP, 128,
                          vf_reads);
      issued = longint'(cycle);
      set_backpressure(0, 2);
      np_wait_accepted(name, vf_reads);
      wait_cycles(RESERVE_STALL_WINDOW);
      watch_done = 1;

      // Not every read need be accepted before a stall can be seen, only the first two of
      // each VF, because a VF that holds two reads' 32 places takes no third
      taken_by = -1;
      foreach (vf_reads[i]) begin
        if (i < 2 * RESERVE_VFS && vf_reads[i].t_addr > taken_by) taken_by = vf_reads[i].t_addr;
      end
      $display("MEASURED %s: %0d reads of VFs %p issued in the first %0d cycles of the hold, the first two of each accepted by %0d and all by %0d, the last posted TLP of the VFs sent at %0d",
               name, vf_reads.size(), vfs, issued - hold_start, taken_by - hold_start,
               stall_last_accept(vf_reads) - hold_start, last_sent - hold_start);
      tb_check(issued - hold_start <= longint'(RESERVE_ISSUE_WINDOW), $sformatf(
               "%s: the VF reads took %0d cycles of the hold to issue", name, issued - hold_start));
      tb_check(taken_by < last_sent + longint'(RESERVE_STALL_WINDOW), $sformatf(
               "%s: the first two reads of each VF were accepted %0d cycles after the VFs' last posted TLP, too late to be taken before a stall",
               name, taken_by - last_sent));

      wait_cycles(STALL_READS_INTO_HOLD);
      room_check_stopped(name, vfs);
      foreach (vfs[i]) iso_stop_func(vfs[i], DEV);
      @(posedge clk);

      // Each VF must still have a write off the link that was queued before its reads were
      // accepted, so what the bridge took of them keeps its places through the stall
      foreach (vfs[i]) begin
        fdl_tb_txn own[$];
        int ahead;
        foreach (vf_reads[r]) if (vf_reads[r].func == vfs[i]) own.push_back(vf_reads[r]);
        ahead = stall_writes_ahead(vfs[i], own);
        $display("MEASURED %s: VF %0d has %0d writes queued ahead of its reads and off the link, %0d of the reads' %0d requests sent",
                 name, vfs[i], ahead, np_sent(own), reserve_requests(own));
        tb_check(ahead > 0, $sformatf(
                 "%s: no write queued ahead of the reads of VF %0d was still off the link, so the case cannot show what it took before the stall",
                 name, vfs[i]));
        tb_check(np_sent(own) == 0, $sformatf(
                 "%s: %0d requests of the reads of VF %0d passed its held posted writes on VC0",
                 name, np_sent(own), vfs[i]));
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

// Light load with the host's non-posted VC0 header updates held 256 of every 512 cycles
localparam int RESERVE_NP_HOLD = 256;
localparam int RESERVE_NP_OPEN = 256;
// Every counter is sent at least once in 80 flit headers, one header a flit and a flit
// every 1.92 cycles
localparam int RESERVE_UPDATE = 160;
// A read of VF 9 must end within this many cycles of its issue. The PF and VF 1 each take
// a 4 KB read (16 requests) only while they hold at most 16 places, so they hold at most
// 32 each and all functions at most 64 plus VF 9's own few, below the 112 at which a
// function that holds places stops taking reads. VF 9's read is therefore taken at
// once, and its request then waits only for non-posted VC0 credits and its turn among the
// functions. The held updates add at most one hold plus one update turn, and the rest is
// what an untouched function sees, for which the isolation bound applies.
localparam int RESERVE_LIGHT_BOUND = ISO_BOUND + RESERVE_NP_HOLD + RESERVE_UPDATE;
// Twelve open 4 KB reads per streaming function keep each within its 256 tags with
// requests not sent and its 48 waiting reads, and both within 384 of the 512 tags, so AR
// never waits on them
localparam int RESERVE_STREAM_OPEN = 12;

// No stall. The PF and VF 1 stream 4 KB reads on TC 0 as fast as the testbench offers them,
// while the host's non-posted VC0 header updates are held 256 of every 512 cycles, so
// requests stay in the transmit queues. VF 9 issues a 256-byte read every 200 cycles,
// each of which must end OKAY within RESERVE_LIGHT_BOUND. The read rate of the PF and VF 1
// is reported.
task automatic test_reserve_dma_light();
  localparam int PROBE_VF = 9;
  localparam int PROBE_GAP = 200;
  localparam int PROBE_READS = 60;
  localparam int WARM_UP = 1000;
  string name;
  int streamers[$];
  fdl_tb_txn probe_reads[$];
  longint from;
  longint to;
  longint last_issue;
  int waiting;
  int most_waiting;
  bit slow_done;
  name = "reserve_dma_light";
  streamers = '{0, 1};
  room_bring_up(PROBE_VF + 1);
  store_no_shared_pool();
  set_backpressure(0, 2);
  foreach (streamers[i])
    void'(iso_add(DEV, 0, streamers[i], 0, 0, RESERVE_VF_READ_BYTES, RESERVE_VF_READ_BYTES,
                  RESERVE_VF_READ_BYTES, RESERVE_STREAM_OPEN, 1, 8 * i));
  slow_done = 0;
  most_waiting = 0;

  fork
    iso_generate(DEV);
    begin
      while (!slow_done) begin
        u_phy.credit_hold[HOST][int'(CU_NP_HDR_VC0)] = 1;
        wait_cycles(RESERVE_NP_HOLD);
        u_phy.credit_hold[HOST][int'(CU_NP_HDR_VC0)] = 0;
        wait_cycles(RESERVE_NP_OPEN);
      end
    end
    begin
      wait_cycles(WARM_UP);
      from = longint'(cycle);
      for (int k = 0; k < PROBE_READS; k++) begin
        fdl_tb_txn txn;
        @(negedge clk);
        txn = make_txn(DEV, 0, PROBE_VF, 0, 0, 0, 256, 256);
        if (txn == null) fail_now("no free host page for a read of VF 9");
        `ROOM_ISSUE(txn, 32 + k % 16, probe_reads);
        last_issue = longint'(cycle);
        waiting = reserve_unsent(streamers);
        if (waiting > most_waiting) most_waiting = waiting;
        wait_cycles(PROBE_GAP - 1);
      end
      to = longint'(cycle);
      $display("MEASURED %s: at VF %0d's issues the PF and VF 1 had up to %0d requests of accepted reads not yet on the link",
               name, PROBE_VF, most_waiting);
      foreach (streamers[i])
        $display("MEASURED %s: function %0d read %.1f bytes a cycle (%.1f GB/s at 480 MHz) over %0d cycles",
                 name, streamers[i], reserve_read_rate(streamers[i], from, to),
                 0.48 * reserve_read_rate(streamers[i], from, to), to - from);
      stall_wait_ended(probe_reads, last_issue + longint'(RESERVE_LIGHT_BOUND));
      stall_check_bound({name, " reads of VF 9"}, probe_reads, RESERVE_LIGHT_BOUND);

      foreach (streamers[i]) iso_stop_func(streamers[i], DEV);
      slow_done = 1;
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);
  room_check_held(name, streamers);
endtask

`FDL_TOP_TEST(reserve_dma_early)
`FDL_TOP_TEST(reserve_dma_light)
