// Completion units left to requests of functions with no posted TLPs waiting

// Limits on the units of the dev's host requests
localparam int RESERVE_TOTAL = 128;
localparam int RESERVE_POSTED = 112;
localparam int RESERVE_SHARE = 96;
localparam int RESERVE_STALL_ROOM = 64;

// The ports show a completion or a posted TLP leaving only when its header reaches
// phy_tx_flit_o, some cycles after it has left the transmit queues. We count either as gone
// this many cycles before that, so that nothing the block has let go still counts as held
// or waiting.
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
localparam int RESERVE_LISTED_OPEN = 96;

// The PF's reads on VC 0 of one line each, and the VFs' reads of two lines that take the
// rest of the 112 units
localparam int RESERVE_OTHER_PF_HELD = 2;
localparam int RESERVE_OTHER_VF_READS = (RESERVE_POSTED - RESERVE_OTHER_PF_HELD) / 2;

// A 128-byte read of VF 9 on VC 0 or VC 1 must end within this many cycles of its issue.
// At s_axi at most two reads of the streams are ahead of it, and each of them, and then
// its own MRd, may wait for a non-posted credit of the dev and cross the PHY. The streams
// have no posted TLPs waiting, so they may hold all 128 units when it arrives. The waiting
// lists are then taken in turn, one read of the PF and one of VF 1 (two units each) and
// then its own (one unit), so it is carried out once three completions have left, within
// one drain of the units held at its arrival. Its completion leaves within one more drain
// and crosses the PHY again, and its R data waits at most behind the host's completion
// buffer. The specification numbers none of the pipelines in between, so we allow half as
// much again.
function automatic int reserve_light_bound();
  int credit_trip;
  int path;
  credit_trip = RESERVE_CREDIT + u_phy.latency;
  path = 3 * credit_trip + 2 * RESERVE_DRAIN + u_phy.latency + RESERVE_HOST_R;
  return path + path / 2;
endfunction

// Spans in which the ports show a dev function with posted TLPs of a VC surely waiting to
// be sent, merged by function and VC. A write's span runs from its B response, which
// comes only once its TLPs are queued, to lag cycles before its last TLP reached
// phy_tx_flit_o. A host read is listed when such a span of its target function and VC
// covers every cycle in which it can have been carried out, from the arrival of its MRd at
// the dev to its AR on the dev's m_axi. A read that is not listed may still have been
// carried out while posted TLPs waited, so the check below misses it, but never the
// reverse.
function automatic void reserve_listed_reads(fdl_tb_txn reads[$], int lag, output bit listed[]);
  longint spans[$];
  longint span_start[int][$];
  longint span_stop[int][$];
  listed = new[reads.size()];

  // Spans of the dev's writes
  foreach (iso_txns[i]) begin
    fdl_tb_txn txn;
    longint start;
    longint stop;
    int key;
    txn = iso_txns[i];
    if (txn.side != DEV || !txn.is_write || !txn.resp_done || txn.resp != AXI_RESP_OKAY) continue;
    if (txn.tlps_on_wire < txn.blocks || txn.t_wire_last < 0) continue;
    start = txn.t_resp;
    stop = txn.t_wire_last - longint'(lag);
    if (stop < start) continue;
    key = 2 * txn.func + int'(ref_model.tc_vc_map[DEV][txn.tc]);
    spans.push_back((longint'(key) << 50) | (start << 25) | stop);
  end
  spans.sort();

  // Overlapping spans of one function and VC leave no cycle out
  foreach (spans[i]) begin
    int key;
    longint start;
    longint stop;
    int last;
    key = int'(spans[i] >> 50);
    start = (spans[i] >> 25) & 64'h1FF_FFFF;
    stop = spans[i] & 64'h1FF_FFFF;
    last = span_stop.exists(key) ? span_stop[key].size() - 1 : -1;
    if (last >= 0 && start <= span_stop[key][last]) begin
      if (stop > span_stop[key][last]) span_stop[key][last] = stop;
    end else begin
      span_start[key].push_back(start);
      span_stop[key].push_back(stop);
    end
  end

  foreach (reads[i]) begin
    fdl_tb_txn txn;
    longint arrival;
    int key;
    txn = reads[i];
    listed[i] = 0;
    if (txn.side != HOST || txn.is_write || !txn.far_ar_seen || txn.mrd_hdrs.size() != 1 ||
        txn.t_wire_first < 0)
      continue;
    key = 2 * txn.target_func + int'(txn.mrd_hdrs[0].vc);
    if (!span_start.exists(key)) continue;
    arrival = txn.t_wire_first + longint'(u_phy.latency);
    for (int k = 0; k < span_start[key].size() && span_start[key][k] <= arrival; k++) begin
      if (span_stop[key][k] >= txn.t_far_ar) listed[i] = 1;
    end
  end
endfunction

// Units of the dev's host reads as the ports show them, at their highest: of every function,
// of one function, and of the reads that the latest take of a listed read surely found
// held. A read counts from the cycle m_axi accepted its AR until lag cycles before its
// completion's header reached phy_tx_flit_o, with one unit for each line that its data
// spans. Whenever listed reads are open, the latest of their takes came after the arrival
// of each of their MRds, so it found them held, and also every open read whose AR came
// before the latest of those arrivals.
function automatic void reserve_units_seen(fdl_tb_txn reads[$], bit listed[], int lag,
                                           output int total_max, output int share_max,
                                           output int posted_max, output longint posted_at);
  longint events[$];
  longint arrival[];
  longint start[];
  int lines[];
  int units[int];
  bit open[int];
  int total;
  total_max = 0;
  share_max = 0;
  posted_max = 0;
  posted_at = -1;
  arrival = new[reads.size()];
  start = new[reads.size()];
  lines = new[reads.size()];

  // Start and end of each read, ends first within a cycle
  foreach (reads[i]) begin
    fdl_tb_txn txn;
    longint stop;
    txn = reads[i];
    if (txn.side != HOST || txn.is_write || !txn.far_ar_seen || txn.mrd_hdrs.size() != 1) continue;
    start[i] = txn.t_far_ar;
    arrival[i] = txn.t_wire_first + longint'(u_phy.latency);
    lines[i] = lines_touched(txn.addr, txn.end_addr() - 1);
    stop = arrival_sent.exists(txn.uid) ? arrival_sent[txn.uid] - longint'(lag) :
        longint'(cycle) + 1;
    if (stop <= start[i]) continue;
    events.push_back((stop << 21) | longint'(i));
    events.push_back((start[i] << 21) | (64'd1 << 20) | longint'(i));
  end
  events.sort();

  total = 0;
  foreach (events[e]) begin
    int index;
    int func;
    bit starts;
    index = int'(events[e] & 64'hF_FFFF);
    starts = events[e][20];
    func = reads[index].target_func;
    if (!units.exists(func)) units[func] = 0;
    units[func] += starts ? lines[index] : -lines[index];
    total += starts ? lines[index] : -lines[index];
    if (starts) open[index] = 1;
    else open.delete(index);
    if (total > total_max) total_max = total;
    if (units[func] > share_max) share_max = units[func];

    // Only a listed read that starts can raise what the latest take found
    if (starts && listed[index]) begin
      longint latest;
      int found;
      latest = -1;
      foreach (open[k]) if (listed[k] && arrival[k] > latest) latest = arrival[k];
      found = 0;
      foreach (open[k]) if (listed[k] || start[k] < latest) found += lines[k];
      if (found > posted_max) begin
        posted_max = found;
        posted_at  = events[e] >> 21;
      end
    end
  end
endfunction

// The limits on the units hold for every set of reads that the ports show as open
function automatic void reserve_check_units(string name, fdl_tb_txn reads[$]);
  bit listed[];
  bit none[];
  int listed_count;
  int total_max;
  int share_max;
  int posted_max;
  longint posted_at;
  int low;
  int high;
  reserve_listed_reads(reads, RESERVE_TX_LAG, listed);
  none = new[reads.size()];
  listed_count = 0;
  foreach (listed[i]) listed_count += listed[i];

  // Shortest lag that keeps every function within 128, which shows how much of
  // RESERVE_TX_LAG the transmit pipeline uses
  low = 0;
  high = 4 * RESERVE_TX_LAG;
  while (low < high) begin
    int middle;
    middle = (low + high) / 2;
    reserve_units_seen(reads, none, middle, total_max, share_max, posted_max, posted_at);
    if (total_max <= RESERVE_TOTAL) high = middle;
    else low = middle + 1;
  end
  $display("MEASURED %s: the units seen stay within %0d once a completion counts as gone %0d cycles before its header reached the PHY",
           name, RESERVE_TOTAL, low);

  reserve_units_seen(reads, listed, RESERVE_TX_LAG, total_max, share_max, posted_max, posted_at);
  $display("MEASURED %s: at most %0d units of host reads open at the dev and %0d of one function, counting a completion gone %0d cycles before its header reached the PHY",
           name, total_max, share_max, RESERVE_TX_LAG);
  if (listed_count == 0)
    $display("MEASURED %s: none of %0d host reads surely carried out while their function had posted TLPs of their VC waiting",
             name, reads.size());
  else
    $display("MEASURED %s: %0d of %0d host reads surely carried out while their function had posted TLPs of their VC waiting, whose takes found at most %0d units held (at cycle %0d)",
             name, listed_count, reads.size(), posted_max, posted_at);
  tb_check(total_max <= RESERVE_TOTAL, $sformatf(
           "%s: host reads held %0d units at the dev, above %0d", name, total_max, RESERVE_TOTAL));
  tb_check(share_max <= RESERVE_SHARE, $sformatf(
           "%s: host reads of one function held %0d units at the dev, above %0d", name,
           share_max, RESERVE_SHARE));
  tb_check(posted_max <= RESERVE_POSTED, $sformatf(
           "%s: a host read of a function with posted TLPs of its VC waiting was carried out with %0d units held at the dev, as seen at cycle %0d, above %0d",
           name, posted_max, posted_at, RESERVE_POSTED));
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

// Reads of one function from host function 1, 128 bytes each, gap cycles apart, on the TCs
// of tcs in turn and on ARIDs from first_id on
task automatic reserve_small_reads(int target, int reads, int gap, int tcs[$], int first_id,
                                   ref fdl_tb_txn list[$]);
  for (int k = 0; k < reads; k++) begin
    fdl_tb_txn txn;
    txn = make_txn(HOST, 0, 1, tcs[k%tcs.size()], 0, target, 128, 128);
    if (txn == null) fail_now($sformatf("no free page of function %0d for a host read", target));
    `ROOM_ISSUE(txn, first_id + k % RESERVE_LIGHT_IDS, list);
    arrival_unsent.push_back(txn);
    if (k < reads - 1) wait_cycles(gap);
  end
endtask

// Host reads of 256 bytes of the dev functions in targets, in turn, from host function 0 on
// TC 0, all handed to the host's manager at once
task automatic reserve_fill_reads(int targets[$], int count, ref fdl_tb_txn list[$]);
  for (int k = 0; k < count; k++) begin
    fdl_tb_txn txn;
    txn = make_txn(HOST, 0, 0, 0, 0, targets[k%targets.size()], 256, 256);
    if (txn == null) fail_now("no free page for a host read");
    `ROOM_ISSUE(txn, k % ARRIVAL_STREAM_IDS, list);
    arrival_unsent.push_back(txn);
  end
endtask

// VF 1, VF 2 and VF 3 stream strict 128-byte writes in turn on VC 0, with no shared pool at
// the host, while the host keeps 192 reads of 256 bytes of their BARs open on VC 0. The
// host stops the reads and holds its posted VC 0 updates at the same time, so the reads
// that the dev carries out before it sees the three stall keep their units until the
// release. The three have posted TLPs of VC 0 waiting whenever their reads are carried
// out, so they stop at 112 in all, and the PF, which has no posted TLPs, has 16 left. Its
// 16 reads of 128 bytes, 20 cycles apart on VC 0 and VC 1 in turn, must each end OKAY
// within RESERVE_PF_BOUND of its issue.
task automatic test_reserve_cpl_three();
  int holders[$];
  int checked[$];
  int tcs[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn pf_reads[$];
  fdl_tb_txn all_reads[$];
  holders = '{1, 2, 3};
  checked = '{0, 1, 2, 3};
  tcs = '{0, 4};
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
      reserve_small_reads(0, RESERVE_PF_READS, RESERVE_PF_GAP, tcs, ARRIVAL_PF_ID_BASE, pf_reads);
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

// Throughput of the two streams over a window, only measured
function automatic void reserve_stream_rates(string name, fdl_tb_txn stream_reads[$],
                                             longint window_start, longint window_end);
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
    $display("MEASURED %s: function %0d had %0d host reads of 256 bytes answered in %0d cycles, %0.1f bytes a cycle",
             name, f, answered[f], window_end - window_start, bytes_per_cycle[f]);
  end
  $display("MEASURED %s: the two streams' read data took %0.1f%% of the %0.1f bytes a cycle of TLP space",
           name, 100.0 * (bytes_per_cycle[0] + bytes_per_cycle[1]) / (236.0 * 25.0 / 48.0),
           236.0 * 25.0 / 48.0);
endfunction

// No stall and no writes. The host keeps up to 200 reads of 256 bytes of each of the PF and
// VF 1 open on VC 0, offered as fast as the AR channel takes them. Neither has posted TLPs
// waiting, so their completions may fill all 128 units, and VF 9's reads, one of 128 bytes
// every 200 cycles on VC 0 and VC 1 in turn, wait for units that the streams give back.
// Each must end OKAY within reserve_light_bound() of its issue. The streams' throughput
// is only measured.
task automatic test_reserve_cpl_light();
  int streams[$];
  int checked[$];
  int tcs[$];
  fdl_tb_txn stream_reads[$];
  fdl_tb_txn light_reads[$];
  fdl_tb_txn all_reads[$];
  longint window_start;
  longint window_end;
  int bound;
  streams = '{0, 1};
  checked = '{0, 1, RESERVE_LIGHT_VF};
  tcs = '{0, 4};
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
      reserve_small_reads(RESERVE_LIGHT_VF, RESERVE_LIGHT_READS, RESERVE_LIGHT_GAP, tcs,
                          ARRIVAL_PF_ID_BASE, light_reads);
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
  reserve_stream_rates("reserve_cpl_light", stream_reads, window_start, window_end);

  // The streams must have held more than one share, so that VF 9 met them
  begin
    bit none[];
    int total_max;
    int share_max;
    int posted_max;
    longint posted_at;
    none = new[stream_reads.size()];
    reserve_units_seen(stream_reads, none, 0, total_max, share_max, posted_max, posted_at);
    $display("MEASURED reserve_cpl_light: the streams' reads held up to %0d units as the ports show them",
             total_max);
    tb_check(total_max >= RESERVE_SHARE, $sformatf(
             "reserve_cpl_light: the streams' reads held at most %0d units, so the case was not set up",
             total_max));
  end

  drain(80000);
  all_reads = {stream_reads, light_reads};
  reserve_check_units("reserve_cpl_light", all_reads);
  room_check_held("reserve_cpl_light", checked);
endtask

// As reserve_cpl_light, but the PF and VF 1 also stream strict 128-byte writes on VC 0, so
// they have posted TLPs of VC 0 waiting, and keep up to 96 reads each open. Their reads are
// carried out only while all functions hold at most 112 units, so the last 16 are kept for
// VF 9, which has no writes, and its reads are carried out on arrival. At most 192 reads of
// the streams wait in the dev's receive buffer, fewer than its 240 non-posted VC 0 headers,
// so VF 9's MRds wait for no credit, and its completions wait behind no posted TLP of its
// own. It is then a function that the streams leave untouched, and each of its reads must
// end OKAY within ISO_BOUND of its issue.
task automatic test_reserve_cpl_listed();
  int streams[$];
  int checked[$];
  int tcs[$];
  fdl_tb_txn stream_reads[$];
  fdl_tb_txn light_reads[$];
  fdl_tb_txn all_reads[$];
  longint window_start;
  longint window_end;
  streams = '{0, 1};
  checked = '{0, 1, RESERVE_LIGHT_VF};
  tcs = '{0, 4};
  arrival_bring_up(RESERVE_LIGHT_VF + 1);
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_writes_on = 1;
  arrival_reads_on = 1;

  fork
    arrival_write_stream(streams, 128, 96, 0);
    reserve_read_stream(streams, RESERVE_LISTED_OPEN, stream_reads);
    arrival_watch();
    begin
      wait_cycles(RESERVE_LIGHT_WARM);
      window_start = longint'(cycle);
      reserve_small_reads(RESERVE_LIGHT_VF, RESERVE_LIGHT_READS, RESERVE_LIGHT_GAP, tcs,
                          ARRIVAL_PF_ID_BASE, light_reads);
      wait_cycles(RESERVE_LIGHT_GAP);
      window_end = longint'(cycle);
      arrival_reads_on = 0;
      arrival_wait_answered(light_reads, window_end + longint'(ISO_BOUND));
      stall_check_bound("reserve_cpl_listed reads of VF 9", light_reads, ISO_BOUND);
      arrival_writes_on = 0;
      arrival_wait_answered(stream_reads, longint'(cycle) + longint'(ARRIVAL_TIMEOUT));
      wait_cycles(u_phy.latency + 16);
      arrival_watching = 0;
    end
  join
  reserve_stream_rates("reserve_cpl_listed", stream_reads, window_start, window_end);
  drain(80000);
  all_reads = {stream_reads, light_reads};
  reserve_check_units("reserve_cpl_listed", all_reads);
  room_check_held("reserve_cpl_listed", checked);
endtask

// The PF, VF 1 and VF 2 stream strict 128-byte writes in turn on VC 0 with no shared pool at
// the host. As the host holds its posted VC 0 updates, it reads the PF twice (128 bytes)
// and VF 1 and VF 2 55 times (256 bytes) on VC 0. All three have posted TLPs of VC 0
// waiting, and the 112 units that the reads take fit, so they are carried out before the
// stall is seen and their completions stay behind the held writes. The PF has no posted
// TLPs on VC 1, so its 16 reads of 128 bytes on VC 1, 20 cycles apart, may use the last
// 16 units, and each must end OKAY within RESERVE_PF_BOUND of its issue.
task automatic test_reserve_cpl_other_vc();
  string name;
  int writers[$];
  int holders[$];
  int vc0[$];
  int vc1[$];
  fdl_tb_txn vf_reads[$];
  fdl_tb_txn pf_held_reads[$];
  fdl_tb_txn pf_reads[$];
  fdl_tb_txn all_reads[$];
  name = "reserve_cpl_other_vc";
  writers = '{0, 1, 2};
  holders = '{1, 2};
  vc0 = '{0};
  vc1 = '{4};
  arrival_bring_up(4);
  store_no_shared_pool();
  set_backpressure(0, ARRIVAL_MEMORY);
  arrival_writes_on = 1;

  fork
    arrival_write_stream(writers, 128, 96, 0);
    arrival_watch();
    begin
      int held_reads;
      int held_units;
      int pf_held;
      int pf_units;
      longint last_issue;
      wait_cycles(1000);
      room_hold(1);
      reserve_small_reads(0, RESERVE_OTHER_PF_HELD, 0, vc0, ARRIVAL_PF_ID_BASE + RESERVE_LIGHT_IDS,
                          pf_held_reads);
      reserve_fill_reads(holders, RESERVE_OTHER_VF_READS, vf_reads);
      wait_cycles(800);
      room_check_stopped(name, writers);

      // Setup: the PF's and the VFs' completions wait behind their writes
      arrival_vf_held(pf_held_reads, pf_held, pf_units);
      arrival_vf_held(vf_reads, held_reads, held_units);
      $display("MEASURED %s: %0d host reads of VF 1 and VF 2 at the memory and unanswered with %0d units, %0d of the PF's %0d reads on VC 0",
               name, held_reads, held_units, pf_held, pf_held_reads.size());
      tb_check(pf_held > 0, $sformatf(
               "%s: no completion of the PF on VC 0 waited behind its held writes, so the case was not set up",
               name));
      tb_check(held_units > RESERVE_STALL_ROOM, $sformatf(
               "%s: the reads of VF 1 and VF 2 waiting behind the held writes had only %0d units, so the case was not set up",
               name, held_units));

      reserve_small_reads(0, RESERVE_PF_READS, RESERVE_PF_GAP, vc1, ARRIVAL_PF_ID_BASE, pf_reads);
      last_issue = longint'(cycle);
      arrival_wait_answered(pf_reads, last_issue + longint'(RESERVE_PF_BOUND));
      stall_check_bound({name, " reads of the PF on VC 1"}, pf_reads, RESERVE_PF_BOUND);

      room_hold(0);
      wait_cycles(1000);
      arrival_writes_on = 0;
      all_reads = {vf_reads, pf_held_reads, pf_reads};
      arrival_wait_answered(all_reads, longint'(cycle) + longint'(ARRIVAL_TIMEOUT));
      wait_cycles(u_phy.latency + 16);
      arrival_watching = 0;
    end
  join
  drain(80000);
  reserve_check_units(name, all_reads);
  room_check_held(name, writers);
endtask

`FDL_TOP_TEST(reserve_cpl_three)
`FDL_TOP_TEST(reserve_cpl_light)
`FDL_TOP_TEST(reserve_cpl_listed)
`FDL_TOP_TEST(reserve_cpl_other_vc)
