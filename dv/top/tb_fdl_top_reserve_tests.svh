// Completion units left to functions that hold none

// Limits on the units of the dev's host requests
localparam int RESERVE_TOTAL = 128;
localparam int RESERVE_HOLDING = 112;
localparam int RESERVE_SHARE = 96;
localparam int RESERVE_STALL_ROOM = 64;

// The ports show a unit's end only when its completion's header reaches phy_tx_flit_o, some
// cycles after the completion has left the transmit queues. We count a completion as gone
// this many cycles before that, so a unit handed on inside the block is never counted twice.
localparam int RESERVE_TX_LAG = 32;

// The PF's reads under the stall, each from its own issue
localparam int RESERVE_PF_BOUND = 3000;
localparam int RESERVE_PF_READS = 16;
localparam int RESERVE_PF_GAP = 20;

// Host reads of VF 1 to 3 open at once, 64 of 256 bytes each, which is 128 units a
// function against its share of 96
localparam int RESERVE_THREE_OPEN = 192;

// At most 128 units of one header and one line (36 DWs) wait in the dev. They leave in
// 79 flits of 59 DWs, one flit every 48/25 cycles, once their reads have had the memory's
// 24 cycles and the manager's six.
localparam int RESERVE_DRAIN = ARRIVAL_MEMORY + 6 + (((RESERVE_TOTAL * 36 + 58) / 59) * 48 + 24) / 25;
// A non-posted credit of the dev comes back once a request ahead of ours is carried out,
// which takes one drain, and its counter goes into a flit header within 80 headers
localparam int RESERVE_CREDIT = RESERVE_DRAIN + (80 * 48 + 24) / 25;
// The host's R data of a read waits at most behind the host's 128 KB completion buffer
localparam int RESERVE_HOST_R = 1024;

localparam int RESERVE_LIGHT_VF = 9;
localparam int RESERVE_LIGHT_OPEN = 200;
localparam int RESERVE_LIGHT_WARM = 2000;
localparam int RESERVE_LIGHT_READS = 100;
localparam int RESERVE_LIGHT_GAP = 200;
localparam int RESERVE_LIGHT_IDS = 32;

// A 128-byte read of VF 9 on VC 0 or VC 1 must end within this many cycles of its issue.
// At s_axi at most two reads of the streams are ahead of it, and each of them, and then
// its own MRd, may wait for a non-posted credit of the dev and cross the PHY. In the dev it
// waits at most one drain to be carried out and one more for its completion to leave,
// which crosses the PHY again, and its R data waits at most behind the host's completion
// buffer. The specification numbers none of the pipelines in between, so we allow half as
// much again.
function automatic int reserve_light_bound();
  int credit_trip;
  int path;
  credit_trip = RESERVE_CREDIT + u_phy.latency;
  path = 3 * credit_trip + 2 * RESERVE_DRAIN + u_phy.latency + RESERVE_HOST_R;
  return path + path / 2;
endfunction

// Units of the dev's host reads as the ports show them, at their highest: of every function,
// of the functions with two or more reads counted, and of one function. A read counts from
// the cycle m_axi accepted its AR until lag cycles before its completion's header reached
// phy_tx_flit_o, with one unit for each line that its data spans.
function automatic void reserve_units_seen(fdl_tb_txn reads[$], int lag, output int total_max,
                                           output int holding_max, output int share_max,
                                           output longint holding_at);
  longint events[$];
  int count[int];
  int units[int];
  int total;
  int holding;
  total_max = 0;
  holding_max = 0;
  share_max = 0;
  holding_at = -1;

  // Start and end of each read, ends first within a cycle
  foreach (reads[i]) begin
    fdl_tb_txn txn;
    longint start;
    longint stop;
    txn = reads[i];
    if (txn.side != HOST || txn.is_write || !txn.far_ar_seen || txn.mrd_hdrs.size() != 1) continue;
    start = txn.t_far_ar;
    stop = arrival_sent.exists(txn.uid) ? arrival_sent[txn.uid] - longint'(lag) :
        longint'(cycle) + 1;
    if (stop <= start) continue;
    events.push_back((stop << 21) | longint'(i));
    events.push_back((start << 21) | (64'd1 << 20) | longint'(i));
  end
  events.sort();

  total = 0;
  holding = 0;
  foreach (events[e]) begin
    fdl_tb_txn txn;
    int func;
    int lines;
    bit starts;
    txn = reads[int'(events[e] & 64'hF_FFFF)];
    starts = events[e][20];
    func = txn.target_func;
    lines = lines_touched(txn.addr, txn.end_addr() - 1);
    if (!count.exists(func)) begin
      count[func] = 0;
      units[func] = 0;
    end
    if (count[func] >= 2) holding -= units[func];
    count[func] += starts ? 1 : -1;
    units[func] += starts ? lines : -lines;
    total += starts ? lines : -lines;
    if (count[func] >= 2) holding += units[func];
    if (total > total_max) total_max = total;
    if (units[func] > share_max) share_max = units[func];
    if (holding > holding_max) begin
      holding_max = holding;
      holding_at  = events[e] >> 21;
    end
  end
endfunction

// The limits on the units hold for every set of reads that the ports show as open. A
// function with two reads open took the later one while it held the earlier, so the
// latest such take of all left at most 112 units with every function, and each read of
// those functions was taken by then and is still open.
function automatic void reserve_check_units(string name, fdl_tb_txn reads[$]);
  int total_max;
  int holding_max;
  int share_max;
  longint holding_at;
  int low;
  int high;

  // Shortest lag that keeps every function within 128, which shows how much of
  // RESERVE_TX_LAG the transmit pipeline uses
  low = 0;
  high = 4 * RESERVE_TX_LAG;
  while (low < high) begin
    int middle;
    middle = (low + high) / 2;
    reserve_units_seen(reads, middle, total_max, holding_max, share_max, holding_at);
    if (total_max <= RESERVE_TOTAL) high = middle;
    else low = middle + 1;
  end
  $display("MEASURED %s: the units seen stay within %0d once a completion counts as gone %0d cycles before its header reached the PHY",
           name, RESERVE_TOTAL, low);

  reserve_units_seen(reads, RESERVE_TX_LAG, total_max, holding_max, share_max, holding_at);
  $display("MEASURED %s: at most %0d units of host reads open at the dev, %0d of functions with two or more reads open (at cycle %0d), %0d of one function, counting a completion gone %0d cycles before its header reached the PHY",
           name, total_max, holding_max, holding_at, share_max, RESERVE_TX_LAG);
  tb_check(total_max <= RESERVE_TOTAL, $sformatf(
           "%s: host reads held %0d units at the dev, above %0d", name, total_max, RESERVE_TOTAL));
  tb_check(share_max <= RESERVE_SHARE, $sformatf(
           "%s: host reads of one function held %0d units at the dev, above %0d", name,
           share_max, RESERVE_SHARE));
  tb_check(holding_max <= RESERVE_HOLDING, $sformatf(
           "%s: host reads of functions that held units took %0d units at the dev at cycle %0d, above %0d",
           name, holding_max, holding_at, RESERVE_HOLDING));
endfunction

// Host reads of the dev functions in targets from host function 0 on TC 0, 256 bytes each,
// offered in turn whenever the AR queue has room, with at most limit open per target
task automatic reserve_read_stream(int targets[$], int limit, ref fdl_tb_txn list[$]);
  fdl_tb_txn unanswered[$];
  int turn;
  int ids;
  turn = 0;
  ids = 0;
  while (arrival_reads_on) begin
    int open[int];
    for (int i = unanswered.size() - 1; i >= 0; i--) begin
      if (unanswered[i].resp_done) unanswered.delete(i);
    end
    foreach (targets[k]) open[targets[k]] = 0;
    foreach (unanswered[i]) open[unanswered[i].target_func]++;

    if (u_host_mmio.ar_queue.size() < 2) begin
      for (int k = 0; k < targets.size(); k++) begin
        fdl_tb_txn txn;
        int target;
        target = targets[(turn+k)%targets.size()];
        if (open[target] >= limit) continue;
        txn = make_txn(HOST, 0, 0, 0, 0, target, 256, 256);
        if (txn == null) continue;
        `ROOM_ISSUE(txn, ids % ARRIVAL_STREAM_IDS, list);
        unanswered.push_back(txn);
        arrival_unsent.push_back(txn);
        turn += k + 1;
        ids++;
        break;
      end
    end
    @(posedge clk);
  end
endtask

// Reads of one function from host function 1, 128 bytes each, gap cycles apart, on VC 0
// and VC 1 in turn
task automatic reserve_small_reads(int target, int reads, int gap, ref fdl_tb_txn list[$]);
  for (int k = 0; k < reads; k++) begin
    fdl_tb_txn txn;
    txn = make_txn(HOST, 0, 1, (k % 2 == 0) ? 0 : 4, 0, target, 128, 128);
    if (txn == null) fail_now($sformatf("no free page of function %0d for a host read", target));
    `ROOM_ISSUE(txn, ARRIVAL_PF_ID_BASE + k % RESERVE_LIGHT_IDS, list);
    arrival_unsent.push_back(txn);
    if (k < reads - 1) wait_cycles(gap);
  end
endtask

// VF 1, VF 2 and VF 3 stream strict 128-byte writes in turn on VC 0, with no shared pool at
// the host, while the host keeps 192 reads of 256 bytes of their BARs open on VC 0. The
// host stops the reads and holds its posted VC 0 updates at the same time, so the reads
// that the dev carries out before it sees the three stall keep their units until the
// release. Functions that hold units stop at 112 in all, so the PF, which holds none, has
// 16 left. Its 16 reads of 128 bytes, 20 cycles apart on VC 0 and VC 1 in turn, must each
// end OKAY within RESERVE_PF_BOUND of its issue.
task automatic test_reserve_cpl_three();
  int holders[$];
  int checked[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn pf_reads[$];
  fdl_tb_txn all_reads[$];
  holders = '{1, 2, 3};
  checked = '{0, 1, 2, 3};
  arrival_bring_up(4);
  store_no_shared_pool();
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_writes_on = 1;

  fork
    arrival_write_stream(holders, 128, 96, 0);
    arrival_watch();
    begin
      int held_reads;
      int held_units;
      longint last_issue;
      wait_cycles(1000);
      arrival_reads_on = 1;
      fork
        arrival_read_stream(holders, RESERVE_THREE_OPEN, 0, vf_reads);
        begin
          wait_cycles(1000);
          arrival_reads_on = 0;
          room_hold(1);
        end
      join
      wait_cycles(800);
      room_check_stopped("reserve_cpl_three", holders);
      arrival_vf_held(vf_reads, held_reads, held_units);
      $display("MEASURED reserve_cpl_three: %0d host reads of VF 1 to 3 issued, %0d at the memory and unanswered with %0d units",
               vf_reads.size(), held_reads, held_units);
      tb_check(held_units > RESERVE_STALL_ROOM, $sformatf(
               "reserve_cpl_three: the reads of VF 1 to 3 waiting behind the held writes had only %0d units, so the case was not set up",
               held_units));

      // Reads of the PF on both VCs
      reserve_small_reads(0, RESERVE_PF_READS, RESERVE_PF_GAP, pf_reads);
      last_issue = longint'(cycle);
      arrival_wait_answered(pf_reads, last_issue + longint'(RESERVE_PF_BOUND));
      stall_check_bound("reserve_cpl_three reads of the PF", pf_reads, RESERVE_PF_BOUND);

      room_hold(0);
      wait_cycles(1000);
      arrival_writes_on = 0;
      arrival_wait_answered(vf_reads, longint'(cycle) + longint'(ARRIVAL_TIMEOUT));
      wait_cycles(u_phy.latency + 16);
      arrival_watching = 0;
    end
  join
  drain(80000);
  all_reads = {vf_reads, pf_reads};
  reserve_check_units("reserve_cpl_three", all_reads);
  room_check_held("reserve_cpl_three", checked);
endtask

// No stall. The host keeps up to 200 reads of 256 bytes of each of the PF and VF 1 open on
// VC 0, offered as fast as the AR channel takes them, so their completions fill the units
// that functions holding some may take. VF 9 holds none between its reads, one of 128
// bytes every 200 cycles on VC 0 and VC 1 in turn, and each must end OKAY within
// reserve_light_bound() of its issue. The streams' throughput is only measured.
task automatic test_reserve_cpl_light();
  int streams[$];
  int checked[$];
  fdl_tb_txn stream_reads[$];
  fdl_tb_txn light_reads[$];
  fdl_tb_txn all_reads[$];
  longint window_start;
  longint window_end;
  int bound;
  streams = '{0, 1};
  checked = '{0, 1, RESERVE_LIGHT_VF};
  bound = reserve_light_bound();
  arrival_bring_up(RESERVE_LIGHT_VF + 1);
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_reads_on = 1;

  fork
    reserve_read_stream(streams, RESERVE_LIGHT_OPEN, stream_reads);
    arrival_watch();
    begin
      wait_cycles(RESERVE_LIGHT_WARM);
      window_start = longint'(cycle);
      reserve_small_reads(RESERVE_LIGHT_VF, RESERVE_LIGHT_READS, RESERVE_LIGHT_GAP, light_reads);
      wait_cycles(RESERVE_LIGHT_GAP);
      window_end = longint'(cycle);
      arrival_reads_on = 0;
      arrival_wait_answered(light_reads, window_end + longint'(bound));
      stall_check_bound("reserve_cpl_light reads of VF 9", light_reads, bound);
      arrival_wait_answered(stream_reads, longint'(cycle) + longint'(ARRIVAL_TIMEOUT));
      wait_cycles(u_phy.latency + 16);
      arrival_watching = 0;
    end
  join

  // Stream throughput over the window of VF 9's reads
  begin
    int answered[2];
    real bytes_per_cycle[2];
    real span;
    answered = '{0, 0};
    foreach (stream_reads[i]) begin
      fdl_tb_txn txn;
      txn = stream_reads[i];
      if (txn.resp_done && txn.t_resp >= window_start && txn.t_resp < window_end)
        answered[txn.target_func]++;
    end
    span = real'(window_end - window_start);
    for (int f = 0; f < 2; f++) begin
      bytes_per_cycle[f] = real'(answered[f]) * 256.0 / span;
      $display("MEASURED reserve_cpl_light: function %0d had %0d host reads of 256 bytes answered in %0d cycles, %0.1f bytes a cycle",
               f, answered[f], window_end - window_start, bytes_per_cycle[f]);
    end
    $display("MEASURED reserve_cpl_light: the two streams' read data took %0.1f%% of the %0.1f bytes a cycle of TLP space",
             100.0 * (bytes_per_cycle[0] + bytes_per_cycle[1]) / (236.0 * 25.0 / 48.0),
             236.0 * 25.0 / 48.0);
  end

  // The streams must have filled what functions that hold units may take
  begin
    int total_max;
    int holding_max;
    int share_max;
    longint holding_at;
    reserve_units_seen(stream_reads, 0, total_max, holding_max, share_max, holding_at);
    $display("MEASURED reserve_cpl_light: the streams' reads held up to %0d units as the ports show them",
             holding_max);
    tb_check(holding_max >= RESERVE_SHARE, $sformatf(
             "reserve_cpl_light: the streams' reads held at most %0d units, so the case was not set up",
             holding_max));
  end

  drain(80000);
  all_reads = {stream_reads, light_reads};
  reserve_check_units("reserve_cpl_light", all_reads);
  room_check_held("reserve_cpl_light", checked);
endtask

`FDL_TOP_TEST(reserve_cpl_three)
`FDL_TOP_TEST(reserve_cpl_light)
