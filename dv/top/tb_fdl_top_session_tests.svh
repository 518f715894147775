// Link sessions, credit exchanges and non-posted progress under posted streams

// Dev requests of the old session that must not reach the peer in the next one: reads
// still open and writes with no MWr on the wire when the dev went down
fdl_tb_txn session_barred[$];
bit session_leaked[$];
longint session_down_at;

// MWr or MRd headers the dev has sent inside [low, high) since the last clear
function automatic bit session_sent_in(longint unsigned low, longint unsigned high,
                                      output longint unsigned found);
  longint unsigned key;
  key = low;
  if (ref_model.req_hdr[DEV].exists(key)) begin
    found = key;
    return 1;
  end
  if (ref_model.req_hdr[DEV].next(key) == 0) return 0;
  found = key;
  return key < high;
endfunction

function automatic void session_clear_sent(longint unsigned low, longint unsigned high);
  longint unsigned key;
  while (session_sent_in(low, high, key)) ref_model.req_hdr[DEV].delete(key);
endfunction

// Taken at the first cycle of the dev's link down, before anything can be sent again
function automatic void session_mark_barred();
  session_barred.delete();
  session_leaked.delete();
  session_down_at = longint'(cycle);
  foreach (ref_model.all_txns[i]) begin
    fdl_tb_txn txn;
    txn = ref_model.all_txns[i];
    if (txn.side != DEV || txn.aborted || !txn.addr_done) continue;
    if (txn.resp_done || (txn.is_write && txn.tlps_on_wire != 0)) continue;
    session_barred.push_back(txn);
    session_leaked.push_back(0);
    session_clear_sent(txn.addr & ~64'd3, txn.end_addr());
  end
endfunction

// Barred requests that have sent an MRd, or the first MWr, since the link down, each
// reported once. The rest of a write may follow when its first MWr was in the flit that
// the PHY dropped at the link down, because the dev took that flit as sent.
function automatic int session_count_leaks(string how);
  int leaks;
  leaks = 0;
  foreach (session_barred[i]) begin
    fdl_tb_txn txn;
    longint unsigned first;
    longint unsigned addr;
    txn = session_barred[i];
    if (session_leaked[i]) begin
      leaks++;
      continue;
    end
    first = txn.addr & ~64'd3;
    if (!session_sent_in(first, txn.is_write ? first + 4 : txn.end_addr(), addr)) continue;
    session_leaked[i] = 1;
    leaks++;
    tb_error($sformatf(
             "%s: %s at %0h of a request open at the link down left in the next session (expected none, %s): %s",
             how,
             txn.is_write ? "MWr" : "MRd",
             addr,
             txn.is_write ? "no MWr of the write had left before" : "the read fails at the link down",
             txn.describe()
             ));
  end
  return leaks;
endfunction

// Pages that a link down retired go back to their pools once everything on them is over.
// The rounds of a test would run out of pages otherwise.
function automatic void session_recycle_pages();
  foreach (ref_model.pages[number]) begin
    fdl_tb_page page;
    bit busy;
    int target;
    page = ref_model.pages[number];
    if (!page.retired || page.reader != null) continue;
    busy = 0;
    foreach (page.writers[w]) if (!page.writers[w].resp_done) busy = 1;
    if (busy) continue;
    target = (ref_model.cfg[HOST].decode(number << 12) >= 0) ? HOST : DEV;
    page.writers.delete();
    page.ended_reader = null;
    page.retired = 0;
    ref_model.try_release(number, target);
  end
endfunction

// Functions 0 and 1 send writes of one to four beats and reads on every TC, one request
// every gap cycles until gen_stop
int session_gap = 2;

task automatic session_dev_traffic();
  while (!gen_stop[DEV]) begin
    fdl_tb_txn txn;
    bit is_write;
    is_write = traffic_rng[DEV].chance(50);
    txn = make_txn(DEV, is_write, traffic_rng[DEV].range(0, 1), traffic_rng[DEV].range(0, 7),
                   is_write && traffic_rng[DEV].chance(20), traffic_rng[DEV].range(0, 3),
                   128 * traffic_rng[DEV].range(1, 4), 128);
    if (txn == null) begin
      @(posedge clk);
      continue;
    end
    txn.budget = budget_of(txn);
    issue(txn);
    wait_cycles(session_gap);
  end
endtask

// Requests that leave in the new session are reported as they are seen, since the
// simulator may stop on the design's own assertions soon after
task automatic session_settle(string how, int round, ref int total);
  int leaks;
  int waited;
  waited = 0;
  while (!u_phy.is_up()) begin
    @(posedge clk);
    waited++;
    if (waited > 20000) fail_now($sformatf("%s: link not up after 20000 cycles", how));
  end
  ref_model.link_up[DEV]  = 1;
  ref_model.link_up[HOST] = 1;
  for (int c = 0; c < 300; c++) begin
    @(posedge clk);
    void'(session_count_leaks(how));
  end
  ref_model.disrupted = 0;

  // Reads open at the link down fail within 1,024 cycles, as in top_link_down
  wait_cycles(int'(session_down_at + 1024 - longint'(cycle)));
  foreach (session_barred[i]) begin
    if (session_barred[i].is_write || session_barred[i].resp_done) continue;
    tb_error($sformatf(
             "%s: read open at the link down with %0d MRds sent, expected SLVERR within 1024 cycles, no response after %0d: %s",
             how, session_barred[i].tlps_on_wire, longint'(cycle) - session_down_at,
             session_barred[i].describe()));
  end
  drain(60000);
  wait_cycles(200);
  leaks = session_count_leaks(how);

  // Answers that took far longer than a round trip, for the log
  foreach (ref_model.all_txns[i]) begin
    fdl_tb_txn txn;
    txn = ref_model.all_txns[i];
    if (txn.side != DEV || !txn.addr_done || txn.t_addr < session_down_at - 2000) continue;
    if (txn.t_resp - txn.t_addr < 4000) continue;
    $display(
        "%s: answered %0d cycles after its address, which came %0d cycles after the link down, with %0d TLPs sent: %s",
        how, txn.t_resp - txn.t_addr, txn.t_addr - session_down_at, txn.tlps_on_wire,
        txn.describe());
  end
  total += leaks;
  $display(
      "MEASURED %s round %0d: %0d requests open at the link down, %0d of them sent after it (cycle %0d)",
      how, round, session_barred.size(), leaks, cycle);
  session_recycle_pages();
endtask

task automatic session_setup_traffic();
  bring_up(4);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 48;
  budget_by_kind = 1;
endtask

// Link downs of 64 cycles down to one from the PHY, each after 500 cycles of traffic. The
// short ones come last because the design's assertions may end the run there.
task automatic test_session_phy_blip();
  int lengths[10] = '{64, 32, 16, 12, 8, 6, 4, 3, 2, 1};
  int total;
  session_setup_traffic();
  total = 0;
  foreach (lengths[round]) begin
    string how;
    how = $sformatf("link down of %0d cycles", lengths[round]);
    gen_stop[DEV] = 0;
    fork
      session_dev_traffic();
      begin
        wait_cycles(500);

        // The PHY drops the link at the next edge and takes nothing more
        #500;
        ref_model.disrupt();
        ref_model.link_up[DEV] = 0;
        ref_model.link_up[HOST] = 0;
        session_mark_barred();
        u_phy.link_delay = lengths[round];
        u_phy.link_request = 0;
        gen_stop[DEV] = 1;
        @(posedge clk);
        #500;
        u_phy.link_request = 1;
        begin
          int unsigned flits;
          longint down_at;
          down_at = longint'(cycle);
          flits = link_mon[DEV].flits;
          while (link_mon[DEV].flits == flits) @(posedge clk);
          $display("round %0d: the dev sent nothing for %0d cycles", round,
                   longint'(cycle) - down_at);
        end
      end
    join
    session_settle(how, round, total);
    u_phy.link_delay = 32;
  end
  $display("MEASURED session_phy_blip: %0d requests of an old session sent in a new one", total);
endtask

// CTRL.LINK_DOWN set and cleared by two back-to-back APB writes on both sides while the PHY
// stays up. Flits of the old session are not delivered, as a PHY that retrained would lose them.
// In odd rounds the host memory takes no W beats for the last 250 cycles before the pulse,
// so the dev runs out of posted credits and its posted queues fill up.
task automatic test_session_software_pulse();
  int total;
  session_setup_traffic();
  session_gap = 1;
  max_outstanding[DEV] = 96;
  total = 0;
  for (int round = 0; round < 14; round++) begin
    gen_stop[DEV] = 0;
    fork
      session_dev_traffic();
      begin
        wait_cycles(250);
        u_host_mem.stall_w = (round % 2) != 0;
        wait_cycles(250);
        ref_model.disrupt();
        ref_model.link_up[DEV] = 0;
        ref_model.link_up[HOST] = 0;
        u_phy.cut_pending[DEV] = 1'b1;
        u_phy.cut_pending[HOST] = 1'b1;
        fork
          begin
            apb_write(DEV, REG_CTRL, 32'h1);
            apb_write(DEV, REG_CTRL, 32'h0);
          end
          begin
            apb_write(HOST, REG_CTRL, 32'h1);
            apb_write(HOST, REG_CTRL, 32'h0);
          end
          begin
            int unsigned flits;
            while (u_phy.cut_pending[DEV]) @(posedge clk);
            session_mark_barred();
            gen_stop[DEV] = 1;
            flits = link_mon[DEV].flits;
            while (link_mon[DEV].flits == flits) @(posedge clk);
            $display("round %0d: the dev left slots empty for %0d cycles", round,
                     longint'(cycle) - u_phy.cut_at[DEV]);
          end
        join
      end
    join
    tb_check(!u_phy.cut_pending[HOST], "the host never stopped sending during its link-down pulse");
    u_host_mem.stall_w = 0;
    session_settle("software link-down pulse", round, total);
  end
  $display("MEASURED session_software_pulse: %0d requests of an old session sent in a new one",
           total);
endtask

// Function 0 keeps AW and W busy with strict 512-byte writes on TC 0 and reads 512 bytes on
// TC 0 every 400 cycles. A read waits only for the writes of its function and VC accepted
// before it, so its first MRd must leave within twice the link time of what they still had
// to send, plus 500 cycles for credit returns.
bit session_writes_on = 0;

task automatic session_write_stream(bit relaxed);
  while (session_writes_on) begin
    fdl_tb_txn txn;
    txn = make_txn(DEV, 1, 0, 0, relaxed, 0, 512, 512);
    if (txn == null) begin
      @(posedge clk);
      continue;
    end
    txn.budget = budget_of(txn);
    issue(txn);
  end
endtask

// Link cycles for the MWrs of writes of function 0 on VC 0 accepted up to now and not sent
function automatic longint session_posted_ahead(output int tlps);
  int dws;
  int flits;
  dws  = 0;
  tlps = 0;
  foreach (ref_model.all_txns[i]) begin
    fdl_tb_txn write;
    write = ref_model.all_txns[i];
    if (write.side != DEV || !write.is_write || write.func != 0 || write.tc != 0) continue;
    if (!write.addr_done || write.aborted || write.tlps_on_wire >= write.blocks) continue;
    for (int b = write.tlps_on_wire; b < write.blocks; b++) begin
      dws += TLP_HDR_DW + 32 * write.block_lines(b);
      tlps++;
    end
  end
  flits = (dws + TLP_SPACE_DW - 1) / TLP_SPACE_DW;
  return (longint'(flits) * 48 + 24) / 25;
endfunction

task automatic session_reads_behind_writes(bit relaxed);
  localparam int READS = 16;
  fdl_tb_txn reads[$];
  longint bound[READS];
  longint sent_after[READS];
  int ahead[READS];
  int late;
  bring_up(1);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 128;
  budget_by_kind = 1;
  session_writes_on = 1;
  foreach (bound[i]) begin
    bound[i] = -1;
    sent_after[i] = -1;
  end

  // The reads take their pages first, as the writes would hold every free one
  for (int i = 0; i < READS; i++) begin
    fdl_tb_txn read;
    read = make_txn(DEV, 0, 0, 0, 0, 0, 512, 512);
    if (read == null) fail_now("no free page for a read");
    read.budget = budget_of(read);
    reads.push_back(read);
  end
  fork
    session_write_stream(relaxed);
    begin
      wait_cycles(1000);
      foreach (reads[i]) begin
        issue(reads[i]);
        wait_cycles(400);
      end
      session_writes_on = 0;
    end

    // Bounds taken in the cycle each AR is accepted, MRds watched every cycle
    while (session_writes_on) begin
      @(posedge clk);
      foreach (reads[i]) begin
        longint waited;
        if (!reads[i].addr_done) continue;
        if (bound[i] < 0) bound[i] = 2 * session_posted_ahead(ahead[i]) + 500;
        waited = longint'(cycle) - reads[i].t_addr;
        if (sent_after[i] < 0 && reads[i].tlps_on_wire > 0) sent_after[i] = waited;
        if (sent_after[i] >= 0 || waited != bound[i] + 1) continue;
        tb_error($sformatf(
                 "%s 512-byte writes from function 0 on TC 0: read %0d had %0d MWrs of its function and VC ahead at its AR, so its first MRd was expected within %0d cycles, none has left: %s",
                 relaxed ? "relaxed" : "strict", i, ahead[i], bound[i], reads[i].describe()));
      end
    end
  join
  drain(60000);

  late = 0;
  foreach (reads[i]) begin
    $display(
        "MEASURED session read %0d: %0d MWrs ahead at AR, bound %0d cycles, first MRd after %0d cycles",
        i, ahead[i], bound[i], sent_after[i]);
    if (sent_after[i] < 0 || sent_after[i] > bound[i]) late++;
    if (sent_after[i] > bound[i])
      tb_error($sformatf("read %0d sent its first MRd %0d cycles after its AR, bound %0d: %s", i,
                         sent_after[i], bound[i], reads[i].describe()));
  end
  $display("MEASURED session reads behind writes: %0d of %0d reads late", late, reads.size());
endtask

task automatic test_session_read_behind_writes();
  session_reads_behind_writes(0);
endtask

task automatic test_session_read_behind_relaxed();
  session_reads_behind_writes(1);
endtask

// The host's PHY side asks for the dev's posted VC0 data credits with nothing kept, while
// function 0 streams strict 512-byte writes on VC 0. After the confirmation no MWr may use a
// line beyond the limit that it carried, which the monitor rebuilds from the TLPs it saw.
// The host gives posted VC0 200 lines, more than a round trip of the stream takes, so the
// dev holds unused credits of the counter when a request comes.
task automatic test_session_reclaim_in_flight();
  localparam int ROUNDS = 40;
  int overruns;
  int confirmed;
  int drops;
  bring_up(1);
  set_backpressure(0, 2);

  // The new partition applies at once while the link is down
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  drops = u_phy.link_drops;
  u_phy.link_request = 0;
  while (u_phy.link_drops == drops) @(posedge clk);
  wait_cycles(50);
  apb_write(HOST, REG_PART_SHARED, 32'h001C_00C0);
  apb_write(HOST, REG_PART_P0, 32'h00C8_0030);
  apb_write(HOST, REG_PART_P1, 32'h000C_0030);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  u_phy.link_request = 1;
  wait_link_up(20000);
  expect_partition(HOST, 4000);
  max_outstanding[DEV] = 128;
  u_phy.drop_confirmations[DEV] = 1'b1;
  session_writes_on = 1;
  overruns = 0;
  confirmed = 0;
  fork
    session_write_stream(0);
    begin
      wait_cycles(1500);
      for (int round = 0; round < ROUNDS; round++) begin
        int waited;
        int limit;
        int previous;
        bit over;

        // A new start phase each round, and the identifier alternates
        wait_cycles(300 + round);
        u_phy.start_reclaim(HOST, 0, 1'b1, 1'(round), 0);
        waited = 0;
        while (u_phy.reclaim_confirmed_at[HOST] < 0 && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        if (u_phy.reclaim_confirmed_at[HOST] < 0) begin
          tb_error($sformatf("round %0d: the dev never confirmed a reclaim of posted VC0 data",
                             round));
          u_phy.reclaim_active[HOST] = 1'b0;
          continue;
        end
        confirmed++;
        limit = u_phy.reclaim_limit[HOST];
        previous = u_phy.reclaim_limit_before[HOST];
        $display(
            "cycle %0d: round %0d, request for posted VC0 data keeping 0 first delivered at cycle %0d with the dev's limit at %0d, confirmed at cycle %0d with limit %0d after %0d lines on the wire",
            cycle, round, u_phy.reclaim_first_at[HOST], previous, u_phy.reclaim_confirmed_at[HOST],
            limit, u_phy.reclaim_consumed[HOST]);
        tb_check(((limit - u_phy.reclaim_consumed[HOST]) & 32'hFFF) < 2048, $sformatf(
                 "round %0d: confirmed posted VC0 data limit %0d is below the %0d lines already sent",
                 round, limit, u_phy.reclaim_consumed[HOST]));
        tb_check(((previous - limit) & 32'hFFF) < 2048, $sformatf(
                 "round %0d: confirmed posted VC0 data limit %0d is above the limit %0d it had",
                 round, limit, previous));

        // Nothing beyond the confirmed limit while the host holds the counter there
        over = 0;
        for (int c = 0; c < 400 && !over; c++) begin
          int used;
          used = link_mon[DEV].consumed[CU_P_DATA_VC0];
          if (((limit - used) & 32'hFFF) >= 2048) begin
            over = 1;
            overruns++;
            tb_error($sformatf(
                     "round %0d: reclaim of posted VC0 data keeping 0, limit was %0d, confirmed %0d (%0d lines sent before the confirmation); %0d cycles later the dev had used %0d lines (expected at most %0d)",
                     round,
                     previous,
                     limit,
                     u_phy.reclaim_consumed[HOST],
                     longint'(cycle) - u_phy.reclaim_confirmed_at[HOST],
                     used,
                     limit
                     ));
          end
          @(posedge clk);
        end
        $display(
            "MEASURED session_reclaim_in_flight round %0d: limit %0d, confirmed %0d with %0d lines sent, %0d requests and %0d held updates",
            round, previous, limit, u_phy.reclaim_consumed[HOST], u_phy.reclaim_sent[HOST],
            u_phy.reclaim_held[HOST]);

        // The host's next update of the counter gives the credits back
        u_phy.reclaim_active[HOST] = 1'b0;
      end
      session_writes_on = 0;
    end
  join
  drain(60000);
  u_phy.drop_confirmations[DEV] = 1'b0;
  $display("MEASURED session_reclaim_in_flight: %0d of %0d rounds confirmed, %0d overran the limit",
           confirmed, ROUNDS, overruns);
  tb_check(confirmed == ROUNDS, $sformatf("only %0d of %0d reclaim requests confirmed", confirmed,
                                          ROUNDS));
endtask

// Counts dev flits handed over while its link is down, from the third cycle on. The first two
// cycles after phy_link_up_i falls carry what the state and output registers held.
bit session_watch_down = 0;
int session_sent_down = 0;

task automatic session_watch_tx();
  int low_cycles;
  low_cycles = 0;
  while (session_watch_down) begin
    @(posedge clk);
    if (phy_link_up[DEV] === 1'b1) begin
      low_cycles = 0;
      continue;
    end
    low_cycles++;
    if (low_cycles > 2 && phy_tx_valid[DEV] === 1'b1 && phy_tx_ready[DEV] === 1'b1) begin
      session_sent_down++;
      if (session_sent_down <= 4)
        tb_error($sformatf("dev presented a flit %0d cycles after phy_link_up_i fell", low_cycles));
    end
  end
endtask

// With nothing in flight, the host's side asks for one dev counter in every other header.
// The link falls 16 to 70 cycles after the first request reaches the dev, while its
// confirmation is on its way or repeated. Nothing may be sent while Down, and the next
// session must advertise and carry traffic as usual.
task automatic test_session_reclaim_link_down();
  localparam int ROUNDS = 10;
  int confirmed;
  bring_up(4);
  set_backpressure(0, 2);
  both_sides(40, 4, 1024, 1);
  drain(60000);
  wait_cycles(300);
  u_phy.drop_confirmations[DEV] = 1'b1;
  session_watch_down = 1;
  confirmed = 0;
  fork
    session_watch_tx();
    begin
      for (int round = 0; round < ROUNDS; round++) begin
        int counter;
        int offset;
        int waited;
        int drops;
        bit data;
        counter = round % 5;
        data = 1'((round / 5) ^ round);
        offset = 16 + 6 * round;
        u_phy.start_reclaim(HOST, counter, data, 1'(round), 2 * round);
        waited = 0;
        while (u_phy.reclaim_first_at[HOST] < 0 && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        tb_check(u_phy.reclaim_first_at[HOST] >= 0, "the reclaim request was never delivered");
        wait_cycles(offset);
        if (u_phy.reclaim_confirmed_at[HOST] >= 0) confirmed++;
        $display(
            "MEASURED session_reclaim_link_down round %0d: counter %0d %s, link down %0d cycles after the first request, confirmation %s",
            round, counter, data ? "data" : "header", offset,
            u_phy.reclaim_confirmed_at[HOST] >= 0 ? $sformatf(
            "left %0d cycles after it", u_phy.reclaim_confirmed_at[HOST] - u_phy.reclaim_first_at[HOST]
            ) : "not yet sent");

        ref_model.link_up[DEV] = 0;
        ref_model.link_up[HOST] = 0;
        drops = u_phy.link_drops;
        u_phy.link_request = 0;
        while (u_phy.link_drops == drops) @(posedge clk);
        wait_cycles(100);
        u_phy.link_request = 1;
        wait_link_up(20000);
        wait_cycles(300);
        expect_partition(DEV, 4000);
        expect_partition(HOST, 4000);
      end
      session_watch_down = 0;
    end
  join
  u_phy.drop_confirmations[DEV] = 1'b0;
  $display("MEASURED session_reclaim_link_down: %0d of %0d link downs after the confirmation left",
           confirmed, ROUNDS);
  tb_check(session_sent_down == 0, $sformatf("dev presented %0d flits while its link was down",
                                             session_sent_down));

  // Checked traffic both ways afterwards
  both_sides(100, 4, 1024, 1);
  drain(60000);
endtask

`FDL_TOP_TEST(session_phy_blip)
`FDL_TOP_TEST(session_software_pulse)
`FDL_TOP_TEST(session_read_behind_writes)
`FDL_TOP_TEST(session_read_behind_relaxed)
`FDL_TOP_TEST(session_reclaim_in_flight)
`FDL_TOP_TEST(session_reclaim_link_down)
