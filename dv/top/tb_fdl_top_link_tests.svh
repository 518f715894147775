// Receive side at a link down, a flit with too many TLP starts, and the TLPs-received count

// Waits until every write has its B, the peer has acked every new flit of sender, and
// sender has sent nothing new for 100 cycles
task automatic wait_acknowledged(int sender, fdl_tb_txn writes[$], int timeout);
  int waited;
  int unsigned flits_before;
  bit done;
  waited = 0;
  do begin
    flits_before = link_mon[sender].new_flits;
    wait_cycles(100);
    waited += 100;
    done = link_mon[1-sender].ack_sent &&
        link_mon[1-sender].last_ack_seq == link_mon[sender].next_seq &&
        link_mon[sender].new_flits == flits_before;
    foreach (writes[i]) if (!writes[i].resp_done) done = 0;
    if (waited > timeout) fail_now("writes not acknowledged by the peer");
  end while (!done);
endtask

// A write that the receiver holds at a link down must still land, so the disruption is
// taken back for it
function automatic void keep_landing(fdl_tb_txn write);
  write.slverr_ok = 0;
  write.landing_optional = 0;
  write.link_cut = 0;
  for (int i = 0; i < write.nbytes; i++) begin
    ref_model.image[write.target_side].put(write.addr + longint'(i), write.wdata[i]);
  end
endfunction

// Dev writes that the host has acknowledged and holds behind a stalled m_axi write
// channel when the link goes down, and more writes on their way. The held ones must land
// exactly once, the others at most once, and none may be sent again after link up.
task automatic test_link_down_posted();
  fdl_tb_txn held[$];
  fdl_tb_txn moving[$];
  fdl_tb_txn old[$];
  int old_tlps[$];
  int landed;
  int sent;
  bring_up(4);
  u_host_mem.stall_writes = 1;
  max_outstanding[DEV] = 64;

  // Writes that reach the host receive buffer and stay there
  for (int i = 0; i < 20; i++) begin
    fdl_tb_txn txn;
    int tc;
    bit relaxed;
    int size;
    tc = traffic_rng[DEV].range(0, 7);
    relaxed = traffic_rng[DEV].chance(20);
    size = traffic_rng[DEV].range(64, 512);
    txn = make_txn(DEV, 1, i % 4, tc, relaxed, (i / 4) % 4, size, 4);
    if (txn == null) continue;
    issue(txn);
    held.push_back(txn);
  end
  wait_acknowledged(DEV, held, 20000);
  foreach (held[i]) begin
    tb_check(held[i].resp == AXI_RESP_OKAY && !held[i].landed, {
             "write not held at the host before the link down: ", held[i].describe()});
  end

  // Writes on their way, some of them acked by the link down and some still on the wire
  for (int i = 0; i < 8; i++) begin
    fdl_tb_txn txn;
    txn = make_txn(DEV, 1, i % 4, traffic_rng[DEV].range(0, 7), 0, i % 4, 512, 4);
    if (txn == null) continue;
    issue(txn);
    moving.push_back(txn);
  end
  wait_cycles(140);

  // Link down, with the host memory still stalled
  ref_model.disrupt();
  foreach (held[i]) keep_landing(held[i]);
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  old = {held, moving};
  foreach (old[i]) old_tlps.push_back(old[i].tlps_on_wire);
  u_phy.link_request = 0;
  wait_cycles(200);
  u_phy.link_request = 1;
  wait_link_up(20000);
  wait_cycles(500);
  ref_model.disrupted = 0;

  // New traffic both ways queues behind the held writes until the memory takes writes again
  fork
    both_sides(100, 4, 1024, 1);
    begin
      wait_cycles(500);
      u_host_mem.stall_writes = 0;
    end
  join
  drain(80000);

  landed = 0;
  sent   = 0;
  foreach (moving[i]) begin
    if (moving[i].landed) landed++;
    if (old_tlps[held.size()+i] > 0) sent++;
  end
  $display(
      "MEASURED link_down_posted: %0d held writes, %0d landed; %0d writes on their way, %0d of them sent, %0d landed",
      held.size(), held.size() - count_unlanded(held), moving.size(), sent, landed);
  foreach (held[i]) begin
    tb_check(held[i].landed, {"acknowledged write lost at the link down: ", held[i].describe()});
  end
  foreach (old[i]) begin
    tb_check(old[i].tlps_on_wire == old_tlps[i], {
             "write of the old session sent again after link up: ", old[i].describe()});
  end
endtask

function automatic int count_unlanded(fdl_tb_txn writes[$]);
  int count;
  count = 0;
  foreach (writes[i]) if (!writes[i].landed) count++;
  return count;
endfunction

// Memory write of one DW from the host side as the forged flit carries it
function automatic void forged_write(longint unsigned addr, logic [31:0] data,
                                     ref logic [31:0] dws[$]);
  tlp_hdr_t  hdr;
  info_mem_t mem;
  hdr = '0;
  hdr.tlp_type = TLP_MWR;
  hdr.len_dw = 1;
  hdr.first_be = 4'hF;
  mem.addr_dw = addr[63:2];
  mem.at = AT_UNTRANSLATED;
  hdr.info = mem;
  for (int k = 0; k < TLP_HDR_DW; k++) dws.push_back(hdr[32*k+:32]);
  dws.push_back(data);
endfunction

// A host flit with eleven one-DW writes that passes its CRC. The dev must take the first
// eight, drop the rest, log the flit once and retrain. After link up both sides must
// advertise their partitions again and carry the saturating mix at full rate.
task automatic test_rx_too_many_starts();
  localparam int STARTS = 11;
  localparam int KEPT = 8;
  longint unsigned kept_page;
  longint unsigned dropped_page;
  longint unsigned dropped_addr[$];
  logic [31:0] dws[$];
  fdl_tb_txn kept[$];
  fdl_tb_txn trigger;
  logic [31:0] malformed[2];
  int unsigned retrains;
  int waited;
  bring_up(8);
  set_backpressure(0, 2);
  both_sides(100, 4, 1024, 1);
  drain(60000);
  wait_cycles(300);
  apb_read(DEV, REG_STAT + 16'(4 * STAT_MALFORMED), malformed[0]);
  retrains = u_phy.retrains;

  // Everything in flight from here on meets a link down
  ref_model.disrupt();
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;

  kept_page = longint'(ref_model.alloc_page(DEV, 0, traffic_rng[HOST]));
  dropped_page = longint'(ref_model.alloc_page(DEV, 0, traffic_rng[HOST]));
  for (int i = 0; i < STARTS; i++) begin
    longint unsigned addr;
    logic [31:0] data;
    addr = (((i < KEPT) ? kept_page : dropped_page) << 12) + longint'(128 * i) +
        longint'(4 * traffic_rng[HOST].range(0, 31));
    data = traffic_rng[HOST].next32();
    forged_write(addr, data, dws);
    if (i >= KEPT) begin
      dropped_addr.push_back(addr);
      continue;
    end

    // The first eight are received as usual, so they must land like acked host writes
    begin
      fdl_tb_txn txn;
      txn = new(HOST, 1);
      txn.set_write_range(addr, 4);
      txn.wdata = new[4];
      foreach (txn.wdata[b]) txn.wdata[b] = data[8*b+:8];
      txn.axi_id = '0;
      txn.func = 0;
      txn.tc = 0;
      ref_model.register(txn);
      keep_landing(txn);
      txn.t_addr = longint'(cycle);
      txn.addr_done = 1;
      txn.resp_done = 1;
      txn.resp = AXI_RESP_OKAY;
      txn.t_resp = longint'(cycle);
      kept.push_back(txn);
    end
  end

  // The next host payload flit, which carries the trigger write alone, is replaced
  forge_host_flit(dws);
  trigger = make_txn(HOST, 1, 0, 0, 0, 0, 4, 4);
  issue(trigger);
  waited = 0;
  while (u_phy.forged_at < 0) begin
    @(posedge clk);
    waited++;
    if (waited > 5000) fail_now("the trigger write never left the host in a flit");
  end
  tb_check(u_phy.forged_clean, "the replaced host flit did not hold whole TLPs only");

  // The dev must ask for a retrain
  waited = 0;
  while (phy_retrain[DEV] !== 1'b1 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (phy_retrain[DEV] === 1'b1) begin
    $display(
        "MEASURED rx_too_many_starts: dev requested a retrain %0d cycles after the flit arrived",
        longint'(cycle) - u_phy.forged_at - longint'(u_phy.latency));
  end else begin
    tb_error("dev did not request a retrain within 2,000 cycles of a flit with 11 TLP starts");
    u_phy.link_request = 0;
    wait_cycles(200);
    u_phy.link_request = 1;
  end
  wait_link_up(20000);
  wait_cycles(500);
  drain(60000);
  ref_model.disrupted = 0;

  // The first eight landed once each, the others nowhere
  foreach (kept[i])
    tb_check(kept[i].landed, {"write of the first eight lost: ", kept[i].describe()});
  foreach (dropped_addr[i]) begin
    for (int b = 0; b < 4; b++) begin
      tb_check(!u_dev_mem.mem.exists(dropped_addr[i] + longint'(b)), $sformatf(
               "write %0d of the flit, past the eighth start, reached dev memory at %0h",
               KEPT + i + 1,
               dropped_addr[i]
               ));
    end
  end

  // One malformed flit without a function, and a retrain
  apb_read(DEV, REG_STAT + 16'(4 * STAT_MALFORMED), malformed[1]);
  tb_check(malformed[1] - malformed[0] == 1, $sformatf(
           "dev counted %0d malformed TLPs for one flit with 11 starts", malformed[1] - malformed[0]
           ));
  tb_check(u_phy.retrains == retrains + 1, $sformatf(
           "%0d retrains for one flit with 11 starts", u_phy.retrains - retrains));
  ref_model.err[DEV].log_event(-1, ERR_MALFORMED, '0, 1);
  err_check(DEV);
  err_check(HOST);

  // Both sides advertise their whole partition again
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);

  // The saturating mix both ways at full rate, then the partitions once idle
  max_outstanding[DEV]  = 256;
  max_outstanding[HOST] = 256;
  fork
    both_sides(100000, 64, 512, 4);
    begin
      wait_cycles(2000);
      link_mon[DEV].start_window();
      link_mon[HOST].start_window();
      wait_cycles(6000);
      link_mon[DEV].measuring = 0;
      link_mon[HOST].measuring = 0;
      gen_stop[DEV] = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(60000);
  for (int s = 0; s < 2; s++) begin
    $display(
        "MEASURED rx_too_many_starts efficiency %s->%s after the retrain: %0.2f%% of TLP space",
        side_name(s), side_name(1 - s), 100.0 * link_mon[s].efficiency());
    tb_check(link_mon[s].efficiency() >= 0.97, $sformatf(
             "%s TLP-space efficiency %0.2f%% below 97%% after the retrain",
             side_name(
                 s
             ),
             100.0 * link_mon[s].efficiency()
             ));
  end
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
endtask

// Error events for a TLP of sender that the receiver got the start of and not the end.
// The receiver knows the requester only when the whole header came before the cut.
function automatic void expect_cut_event(int sender, int unsigned received, fdl_tb_tlp_span span);
  fdl_tb_err_model model;
  bit header_received;
  model = ref_model.err[1-sender];
  header_received = span.first_flit < received || span.start_dw + TLP_HDR_DW <= TLP_SPACE_DW;
  if (span.header_seen && header_received) begin
    model.log_event(int'(req_function(span.hdr.req_id)), ERR_MALFORMED, span.hdr, 1);
    return;
  end
  model.allow_event(-1, ERR_MALFORMED);
  for (int f = 0; f < active_funcs; f++) model.allow_event(f, ERR_MALFORMED);
endfunction

// No byte of a cut memory write may reach the far memory
function automatic void expect_nothing_landed(tlp_hdr_t hdr);
  info_mem_t mem;
  longint unsigned addr;
  longint unsigned last;
  fdl_tb_page page;
  if (hdr.tlp_type != TLP_MWR) return;
  mem  = info_mem_t'(hdr.info);
  addr = {mem.addr_dw, 2'b00};
  last = addr + longint'(hdr.len_dw) * 4;
  if (!ref_model.pages.exists(addr >> 12)) return;
  page = ref_model.pages[addr>>12];
  foreach (page.writers[w]) begin
    fdl_tb_txn write;
    write = page.writers[w];
    for (longint unsigned a = addr; a < last; a++) begin
      if (a < write.addr || a >= write.end_addr()) continue;
      if (write.far_seen[a-write.addr]) begin
        tb_error($sformatf(
                 "byte %0h of a TLP cut off by a link down was written: %s", a, write.describe()));
        break;
      end
    end
  end
endfunction

// Writes of one side at a time, cut by link downs. The PHY stops delivering that side's
// flits a while before each link down, so the receiver has long finished with the flits
// it got. Each TLP that started in them and ended in a lost flit must be logged as
// malformed, counted as dropped by the link down and kept away from the far memory.
task automatic test_link_down_cut_off();
  localparam int ROUNDS = 6;
  int total_cut;
  bring_up(4);
  set_backpressure(0, 2);
  write_percent = 100;
  link_mon[DEV].keep_spans = 1;
  link_mon[HOST].keep_spans = 1;
  total_cut = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    int sender;
    int receiver;
    int unsigned received;
    int cut;
    logic [31:0] dropped[2];
    logic [31:0] malformed[2];
    sender   = round % 2;
    receiver = 1 - sender;
    apb_read(receiver, REG_STAT + 16'(4 * STAT_DROP_LINKDOWN), dropped[0]);
    apb_read(receiver, REG_STAT + 16'(4 * STAT_MALFORMED), malformed[0]);
    apb_write(receiver, REG_FIRST_INFO, 32'h1);
    ref_model.err[receiver].clear_first();
    link_mon[sender].spans.delete();
    received = 0;
    gen_stop[sender] = 0;
    fork
      traffic(sender, 100000, 256, 512, 4);
      begin
        wait_cycles(400 + 97 * round);

        // Every flit handed to the PHY before this point is delivered, none after it
        received = link_mon[sender].new_flits;
        u_phy.blackout[sender] = 1;
        gen_stop[sender] = 1;
        wait_cycles(u_phy.latency + 200);

        ref_model.disrupt();
        ref_model.link_up[DEV]  = 0;
        ref_model.link_up[HOST] = 0;
        for (int f = 0; f < active_funcs; f++) ref_model.err[sender].allow_event(f, ERR_LINK_DOWN);
        u_phy.link_request = 0;
        wait_cycles(200);
        u_phy.blackout[sender] = 0;
        u_phy.link_request = 1;
      end
    join
    wait_link_up(20000);
    wait_cycles(500);
    drain(60000);
    ref_model.disrupted = 0;

    cut = 0;
    foreach (link_mon[sender].spans[i]) begin
      fdl_tb_tlp_span span;
      span = link_mon[sender].spans[i];
      if (span.first_flit > received || span.last_flit <= received) continue;
      cut++;
      $display(
          "cycle %0d: %s TLP type %02h of function %0d cut after flit %0d (DW %0d of flit %0d to flit %0d)",
          cycle, side_name(sender), span.hdr.tlp_type, req_function(span.hdr.req_id), received,
          span.start_dw, span.first_flit, span.last_flit);
      expect_cut_event(sender, received, span);
      expect_nothing_landed(span.hdr);
    end
    total_cut += cut;

    apb_read(receiver, REG_STAT + 16'(4 * STAT_DROP_LINKDOWN), dropped[1]);
    apb_read(receiver, REG_STAT + 16'(4 * STAT_MALFORMED), malformed[1]);
    $display(
        "MEASURED link_down_cut_off round %0d: %s cut %0d TLPs, counted %0d dropped and %0d malformed",
        round, side_name(receiver), cut, dropped[1] - dropped[0], malformed[1] - malformed[0]);
    tb_check(dropped[1] - dropped[0] == 32'(cut), $sformatf(
             "%s counted %0d TLPs dropped by the link down, %0d were cut off",
             side_name(
                 receiver
             ),
             dropped[1] - dropped[0],
             cut
             ));
    tb_check(malformed[1] == malformed[0], $sformatf(
             "%s counted %0d malformed TLPs at a link down",
             side_name(
                 receiver
             ),
             malformed[1] - malformed[0]
             ));
    err_check(receiver);
  end
  $display("MEASURED link_down_cut_off: %0d TLPs cut off in %0d link downs", total_cut, ROUNDS);
  tb_check(total_cut >= ROUNDS / 2, $sformatf(
           "only %0d of %0d link downs cut a TLP", total_cut, ROUNDS));

  // Checked traffic both ways afterwards
  write_percent  = 50;
  gen_stop[DEV]  = 0;
  gen_stop[HOST] = 0;
  both_sides(100, 4, 1024, 1);
  drain(60000);
  err_check(DEV);
  err_check(HOST);
endtask

// Small writes and reads at full rate both ways bring TLPs to each receiver faster than
// one a cycle. The TLPs-received counter must match every TLP that the other side sent,
// since no flit is lost here.
task automatic test_rx_count_dense();
  localparam int WINDOW = 4000;
  logic [31:0] counted[2];
  int unsigned sent_before[2];
  int unsigned window_tlps[2];
  real best_rate;
  bring_up(8);
  set_backpressure(0, 2);
  write_percent = 50;
  max_outstanding[DEV] = 256;
  max_outstanding[HOST] = 256;
  budget_by_kind = 1;
  wait_cycles(200);
  // The configuration traffic of the bring-up arrives slowly, and it counts in full
  for (int s = 0; s < 2; s++) begin
    apb_read(s, REG_STAT + 16'(4 * STAT_TLP_RX), counted[s]);
    sent_before[1-s] = link_mon[1-s].tlps;
    tb_check(counted[s] == sent_before[1-s], $sformatf(
             "%s counted %0d TLPs received during bring-up, %0d arrived",
             side_name(
                 s
             ),
             counted[s],
             sent_before[1-s]
             ));
  end

  fork
    both_sides(100000, 4, 64, 4);
    begin
      wait_cycles(2000);
      for (int s = 0; s < 2; s++) window_tlps[s] = link_mon[s].tlps;
      wait_cycles(WINDOW);
      for (int s = 0; s < 2; s++) window_tlps[s] = link_mon[s].tlps - window_tlps[s];
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(60000);
  wait_cycles(300);

  best_rate = 0.0;
  for (int s = 0; s < 2; s++) begin
    logic [31:0] value;
    int unsigned sent;
    real rate;
    apb_read(s, REG_STAT + 16'(4 * STAT_TLP_RX), value);
    sent = link_mon[1-s].tlps - sent_before[1-s];
    rate = real'(window_tlps[1-s]) / real'(WINDOW);
    if (rate > best_rate) best_rate = rate;
    $display(
        "MEASURED rx_count_dense %s: counter moved by %0d for %0d TLPs received, %0.2f TLPs a cycle in the window, %0d flits with eight starts",
        side_name(s), value - counted[s], sent, rate, link_mon[1-s].flits_by_starts[8]);
    tb_check(value - counted[s] == sent, $sformatf(
             "%s TLPs-received counter moved by %0d, %0d TLPs arrived",
             side_name(
                 s
             ),
             value - counted[s],
             sent
             ));
  end
  tb_check(best_rate > 1.0, $sformatf(
           "no receiver got more than one TLP a cycle (best %0.2f)", best_rate));
endtask
