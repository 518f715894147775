// Review rows V-4, V-5 and V-7, and a reclaim exchange started in Init

// Reset partition of the register specification, by credit update counter
function automatic void reset_allotments(output int allotment[NUM_CU_SEL]);
  for (int vc = 0; vc < 2; vc++) begin
    allotment[4*vc]   = 48;
    allotment[4*vc+1] = 24;
    allotment[4*vc+2] = 48;
    allotment[4*vc+3] = 8;
  end
  allotment[CU_SH_HDR]  = 192;
  allotment[CU_SH_DATA] = 192;
endfunction

// Limits the dev advertises never leave more than the allotment to the host
bit limit_watch = 0;
bit limit_watch_stalled = 0;
int limit_watch_expected[NUM_CU_SEL];
int limit_watch_over = 0;
int limit_watch_most[NUM_CU_SEL];

task automatic watch_dev_limits();
  foreach (limit_watch_most[sel]) limit_watch_most[sel] = 0;
  while (limit_watch) begin
    @(posedge clk);
    for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
      int available;
      if (!link_mon[HOST].limit_known[sel]) continue;
      available = link_mon[HOST].available(sel);
      if (available > limit_watch_most[sel]) limit_watch_most[sel] = available;

      // While nothing leaves the dev buffer, the cumulative limit is all it ever gave
      if (available > limit_watch_expected[sel] ||
          (limit_watch_stalled && link_mon[HOST].limit[sel] > limit_watch_expected[sel])) begin
        if (limit_watch_over < 5) begin
          tb_error($sformatf(
                   "cycle %0d: dev advertises limit %0d of counter %0d, %0d available, allotment %0d",
                   cycle,
                   link_mon[HOST].limit[sel],
                   sel,
                   available,
                   limit_watch_expected[sel]
                   ));
        end
        limit_watch_over++;
      end
    end
  end
endtask

// Design review row V-4. With the link down, the dev shrinks posted VC0 from 48 headers and
// 24 lines to 16 and 12 and gives the rest to the shared pool. The next session must start
// from the new partition. The dev memory takes no writes until the host has used what it
// got, so a credit advertised above the new allotment would show in the limits.
task automatic test_partition_commit_down();
  localparam logic [31:0] NEW_SHARED = 32'h00CC_00E0;
  localparam logic [31:0] NEW_P0 = 32'h000C_0010;
  int expected[NUM_CU_SEL];
  int first_limit[NUM_CU_SEL];
  bit first_seen[NUM_CU_SEL];
  int sent_lines;
  int drops;
  int waited;
  reset_allotments(expected);
  expected[0] = 16;
  expected[1] = 12;
  expected[CU_SH_HDR] = 224;
  expected[CU_SH_DATA] = 204;
  bring_up(4);
  set_backpressure(0, 2);
  both_sides(60, 4, 1024, 1);
  drain(60000);
  wait_cycles(300);

  // Link down, then the commit
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  drops = u_phy.link_drops;
  u_phy.link_request = 0;
  while (u_phy.link_drops == drops) @(posedge clk);
  wait_cycles(100);
  apb_write(DEV, REG_PART_SHARED, NEW_SHARED);
  apb_write(DEV, REG_PART_P0, NEW_P0);
  apb_write(DEV, REG_PART_COMMIT, 32'h1);
  tb_check(phy_link_up[DEV] === 1'b0, "the dev link was not down when the partition was committed");
  apb_expect(DEV, REG_PART_SHARED, NEW_SHARED, 1'b0);
  apb_expect(DEV, REG_PART_P0, NEW_P0, 1'b0);
  u_dev_mem.stall_writes = 1;
  wait_cycles(100);

  // First value of every counter in the new session
  limit_watch_expected = expected;
  limit_watch_stalled = 1;
  limit_watch_over = 0;
  limit_watch = 1;
  foreach (first_seen[sel]) first_seen[sel] = 0;
  fork
    watch_dev_limits();
    begin
      u_phy.link_request = 1;
      waited = 0;
      while (!link_mon[HOST].limits_complete()) begin
        @(posedge clk);
        for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
          if (!first_seen[sel] && link_mon[HOST].limit_known[sel]) begin
            first_seen[sel]  = 1;
            first_limit[sel] = link_mon[HOST].limit[sel];
          end
        end
        waited++;
        if (waited > 20000) fail_now("the dev did not advertise every counter after link up");
      end
      for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
        $display("MEASURED partition_commit_down: counter %0d first advertised %0d, allotment %0d",
                 sel, first_limit[sel], expected[sel]);
        tb_check(first_limit[sel] == expected[sel], $sformatf(
                 "dev first advertised %0d credits of counter %0d in the new session, the partition committed in Down gives %0d",
                 first_limit[sel],
                 sel,
                 expected[sel]
                 ));
      end
      wait_link_up(20000);

      // Host writes on VC0 until the credits of the session are used up
      write_percent = 100;
      tc_max = 0;
      max_outstanding[HOST] = 128;
      link_mon[HOST].dedicated_exhausted = 0;
      link_mon[HOST].shared_used = 0;
      fork
        traffic(HOST, 100000, 256, 512, 4);
        begin
          waited = 0;
          while (!(link_mon[HOST].dedicated_exhausted && link_mon[HOST].shared_used) &&
                 waited < 6000) begin
            @(posedge clk);
            waited++;
          end
          wait_cycles(500);
          sent_lines = 0;
          for (int sel = 1; sel < NUM_CU_SEL; sel += 2) sent_lines += link_mon[HOST].consumed[sel];
          $display(
              "MEASURED partition_commit_down: host sent %0d headers and %0d lines of posted VC0 and %0d lines in all into the stalled dev buffer",
              link_mon[HOST].consumed[0], link_mon[HOST].consumed[1], sent_lines);
          tb_check(link_mon[HOST].dedicated_exhausted && link_mon[HOST].shared_used,
                   "the host did not use up posted VC0 and borrow from the shared pool");
          tb_check(link_mon[HOST].consumed[0] <= expected[0] &&
                       link_mon[HOST].consumed[1] <= expected[1], $sformatf(
                   "host sent %0d headers and %0d lines of posted VC0 into a buffer that frees nothing, the allotment is %0d and %0d",
                   link_mon[HOST].consumed[0],
                   link_mon[HOST].consumed[1],
                   expected[0],
                   expected[1]
                   ));
          tb_check(link_mon[HOST].consumed[0] > 0, "no posted VC0 write used the new allotment");
          tb_check(sent_lines <= 256, $sformatf("%0d lines sent into a 256-line buffer", sent_lines));
          gen_stop[HOST] = 1;
          limit_watch_stalled = 0;
          u_dev_mem.stall_writes = 0;
        end
      join
      drain(80000);
      gen_stop[HOST] = 0;
      write_percent = 50;
      tc_max = 7;

      // The new partition stays in force under mixed traffic
      both_sides(100, 4, 1024, 1);
      drain(60000);
      wait_cycles(1000);
      limit_watch = 0;
    end
  join
  for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
    $display("MEASURED partition_commit_down: counter %0d at most %0d available to the host",
             sel, limit_watch_most[sel]);
  end
  tb_check(limit_watch_over == 0, $sformatf(
           "dev advertised more than the new partition on %0d counter cycles", limit_watch_over));
  expect_partition(DEV, 4000);
  for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
    tb_check(link_mon[HOST].available(sel) == expected[sel], $sformatf(
             "dev advertises %0d credits of counter %0d when idle, the new partition gives %0d",
             link_mon[HOST].available(sel),
             sel,
             expected[sel]
             ));
  end
endtask

// One session of the dev that opens while a reclaim request of its peer arrives. The host
// comes up alone and repeats its counters in Init, and the PHY model puts the request into
// the first host NOP flit that reaches the dev offset cycles into its session. The host never
// asked, so the dev's confirmations are taken out on their way back. The turn must still
// send the ten counters in order at their allotments, with each confirmation in between.
task automatic reclaim_round(int offset, int req_sel, int counter, int id, int keep,
                             int allotment[NUM_CU_SEL], output bit inside_turn);
  credit_update_t request;
  flit_hdr_t hdr;
  longint target;
  longint dev_up_at;
  longint arrival;
  longint first_confirm;
  longint turn_end;
  int drops;
  int next_sel;
  int confirmations;
  int turn_headers;
  int idle_headers;

  // Both ends down, then the host alone up
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  drops = u_phy.link_drops;
  u_phy.link_request = 0;
  while (u_phy.link_drops == drops) @(posedge clk);
  wait_cycles(200);
  u_phy.side_up[DEV] = 0;
  u_phy.link_request = 1;
  while (phy_link_up[HOST] !== 1'b1) @(posedge clk);
  wait_cycles(300);

  // The dev sees its link up in the cycle after side_up rises, and a flit in the cycle
  // after the PHY model delivers it
  request.cu_valid = 1'b1;
  request.cu_sel = cu_sel_e'(req_sel);
  request.cu_value = {3'(counter), 1'(id), 8'(keep)};
  link_mon[DEV].sent_headers.delete();
  link_mon[DEV].sent_header_cycles.delete();
  link_mon[DEV].keep_headers = 1;
  u_phy.drop_confirmations[DEV] = 1'b1;
  target = longint'(cycle) + 20;
  u_phy.send_update_at(HOST, target + longint'(offset), request);
  while (longint'(cycle) < target) @(negedge clk);
  u_phy.side_up[DEV] = 1;
  while (phy_link_up[DEV] !== 1'b1) @(posedge clk);
  dev_up_at = longint'(cycle);
  wait_cycles(400);
  link_mon[DEV].keep_headers = 0;
  tb_check(u_phy.update_delivered_at[HOST] >= 0, "the reclaim request was never delivered");
  arrival = u_phy.update_delivered_at[HOST] + 1 - dev_up_at;

  // The dev's headers from the first of its session
  next_sel = 0;
  confirmations = 0;
  turn_headers = 0;
  idle_headers = 0;
  first_confirm = -1;
  turn_end = -1;
  foreach (link_mon[DEV].sent_headers[i]) begin
    int sel;
    longint at;
    hdr = link_mon[DEV].sent_headers[i];
    at  = longint'(link_mon[DEV].sent_header_cycles[i]) - dev_up_at;
    sel = int'(hdr.cu_sel);
    if (next_sel < NUM_CU_SEL) turn_headers++;
    if (!hdr.cu_valid) begin
      if (next_sel < NUM_CU_SEL) idle_headers++;
      continue;
    end
    tb_check(sel < 10 || sel >= 12, $sformatf(
             "dev sent a reclaim request (cu_sel %0d) without a partition change", sel));
    if (sel >= 12) begin
      tb_check(
          sel[0] == req_sel[0] && sel[1] == id[0] && int'(hdr.cu_value[11:9]) == counter &&
               int'(hdr.cu_value[8:0]) <= keep,
          $sformatf(
          "dev confirmation cu_sel %0d value %03h for a request cu_sel %0d of counter %0d, id %0d, keeping %0d",
          sel,
          hdr.cu_value,
          req_sel,
          counter,
          id,
          keep
          ));
      if (first_confirm < 0) first_confirm = at;
      if (next_sel < NUM_CU_SEL) confirmations++;
      continue;
    end
    if (next_sel >= NUM_CU_SEL) continue;
    tb_check(sel == next_sel, $sformatf(
             "dev opening turn sent counter %0d where counter %0d was next", sel, next_sel));
    tb_check(int'(hdr.cu_value) == allotment[sel], $sformatf(
             "dev opening turn sent %0d for counter %0d, allotment %0d with nothing held",
             hdr.cu_value,
             sel,
             allotment[sel]
             ));
    next_sel = sel + 1;
    if (next_sel == NUM_CU_SEL) turn_end = at;
  end
  $display(
      "MEASURED reclaim_opening_turn offset %0d: request cu_sel %0d value %03h at cycle %0d of the dev session, first confirmation at %0d, turn ended at %0d after %0d headers with %0d confirmations and %0d without an update",
      offset, req_sel, request.cu_value, arrival, first_confirm, turn_end, turn_headers,
      confirmations, idle_headers);
  tb_check(arrival >= longint'(offset) && arrival <= longint'(offset) + 2, $sformatf(
           "the request reached the dev at cycle %0d of its session, %0d planned", arrival, offset));
  tb_check(next_sel == NUM_CU_SEL, "the dev's opening turn did not reach every counter");
  tb_check(first_confirm >= 0, "the dev never confirmed the reclaim request");
  tb_check(u_phy.confirmations_in_payload[DEV] == 0,
           "a dev confirmation rode in a payload flit, which the link checks do not allow for");
  inside_turn = confirmations > 0;

  // The host's next update of the counter gives the credits back, and both sides come up
  wait_link_up(20000);
  u_phy.drop_confirmations[DEV] = 1'b0;
endtask

// Design review row V-5, at three points of the dev's opening turn, on three counters and
// both exchange identifiers
task automatic test_reclaim_opening_turn();
  int allotment[NUM_CU_SEL];
  bit inside_turn;
  int reached;
  reset_allotments(allotment);
  bring_up(4);
  set_backpressure(0, 2);
  both_sides(40, 4, 1024, 1);
  drain(60000);
  wait_cycles(300);
  reached = 0;
  for (int round = 0; round < 3; round++) begin
    unique case (round)
      0: reclaim_round(2, 10, 2, 0, 16, allotment, inside_turn);
      1: reclaim_round(8, 11, 1, 1, 4, allotment, inside_turn);
      default: reclaim_round(14, 10, 4, 0, 32, allotment, inside_turn);
    endcase
    if (inside_turn) reached++;
    wait_cycles(500);
    expect_partition(HOST, 4000);
    expect_partition(DEV, 4000);
  end
  $display("MEASURED reclaim_opening_turn: %0d of 3 rounds confirmed inside the opening turn",
           reached);
  tb_check(reached > 0,
           "no confirmation fell inside the dev's opening turn, so the case was not reached");

  // Both VCs carry traffic afterwards
  both_sides(100, 4, 1024, 1);
  drain(60000);
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
endtask

// Design review row V-7. The host leaves the dev two posted VC0 headers and two shared ones,
// fewer than the three a class needs to be eligible, so posted VC0 cannot send at the dev and the invalidation completions of functions 0 to 2 wait
// in their posted queues. VF 2 is reset while its completion waits. The completion must be
// dropped with the function's other posted TLPs and the reset must end within its bound
// while the credits are still held. Once the host gives the credits back, function 1's two
// completions and function 0's follow, in arrival order per function.
task automatic test_inv_cpl_func_reset();
  localparam int VF = 2;
  localparam int OTHER = 1;
  fdl_tb_txn warm[3];
  fdl_tb_txn after;
  fdl_tb_inv first_other;
  fdl_tb_inv doomed;
  fdl_tb_inv second_other;
  fdl_tb_inv pf_inv;
  fdl_tb_inv again;
  fdl_tb_inv held[4];
  longint start;
  longint finish;
  int completed_before;
  int read_time;
  int waited;
  bit all_arrived;
  ats_bring_up(4, 3);
  set_backpressure(0, 2);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  // A cached translation for each function, so each invalidation removes one
  for (int f = 0; f < 3; f++) begin
    warm[f] = xlat_txn(1, f, 256, 12);
    issue(warm[f]);
  end
  drain(20000);

  // Posted VC0 closed at the dev
  apb_write(HOST, REG_PART_P0, 32'h0008_0002);
  apb_write(HOST, REG_PART_SHARED, 32'h0008_0002);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  wait_cycles(1000);
  tb_check(link_mon[DEV].available(0) < 3 && link_mon[DEV].available(int'(CU_SH_HDR)) < 3, $sformatf(
           "the host still gives the dev %0d posted VC0 and %0d shared headers after shrinking both to 2",
           link_mon[DEV].available(0),
           link_mon[DEV].available(int'(CU_SH_HDR))
           ));

  inv_send(OTHER, warm[OTHER].axi_addr & ~64'hFFF, 12, first_other);
  inv_send(VF, warm[VF].axi_addr & ~64'hFFF, 12, doomed);
  inv_send(OTHER, (warm[OTHER].axi_addr & ~64'hFFF) + 64'h1000, 12, second_other);
  inv_send(0, warm[0].axi_addr & ~64'hFFF, 12, pf_inv);
  held = '{first_other, doomed, second_other, pf_inv};

  // With no DMA in flight each completion is handed to the transmit queues soon after its
  // walk, so a wait of 1,000 cycles after arrival leaves them all queued there
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    all_arrived = 1;
    foreach (held[i]) if (!held[i].arrived) all_arrived = 0;
  end while (!all_arrived && waited < 4000);
  tb_check(all_arrived, "the invalidations did not reach the dev");
  wait_cycles(1000);
  foreach (held[i]) begin
    tb_check(!held[i].done && !held[i].on_wire, {
             "invalidation completed while posted VC0 was closed: ", held[i].describe()});
  end

  // Reset of VF 2 while the credits stay closed
  completed_before = ats_host.inv_completed;
  ats_host.discard_invalidations(VF);
  func_reset_start(DEV, VF, 4'd0, start);
  func_reset_wait(DEV, VF, read_time, 6000, finish);
  $display("MEASURED inv_cpl_func_reset: reset %0d cycles with posted VC0 closed (bound %0d)",
           finish - start, 1024 + 512);
  tb_check(finish >= 0 && finish - start <= 1024 + 512, $sformatf(
           "VF reset with an invalidation completion queued took %0d cycles, bound %0d",
           finish - start,
           1024 + 512
           ));
  tb_check(ats_host.inv_completed == completed_before,
           "an invalidation completion was sent while posted VC0 was closed");

  // The host gives the credits back
  apb_write(HOST, REG_PART_P0, 32'h0018_0030);
  apb_write(HOST, REG_PART_SHARED, 32'h00C0_00C0);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  inv_wait(first_other, 8000);
  inv_wait(second_other, 8000);
  inv_wait(pf_inv, 8000);
  wait_cycles(2000);
  tb_check(first_other.done && second_other.done && pf_inv.done,
           "an invalidation of another function was discarded by the reset of VF 2");
  tb_check(first_other.t_done <= second_other.t_done, $sformatf(
           "function 1's invalidation completions came back at %0d and %0d, against arrival order",
           first_other.t_done,
           second_other.t_done
           ));
  tb_check(!doomed.on_wire && !doomed.done, {
           "the reset VF's queued invalidation completion was sent: ", doomed.describe()});
  $display(
      "MEASURED inv_cpl_func_reset: function 1 completions at cycles %0d and %0d, function 0 at %0d, %0d completions after the reset began",
      first_other.t_done, second_other.t_done, pf_inv.t_done,
      ats_host.inv_completed - completed_before);
  tb_check(ats_host.inv_completed - completed_before == 3, $sformatf(
           "%0d invalidation completions after the reset began, 3 expected",
           ats_host.inv_completed - completed_before
           ));

  // VF 2 translates and completes invalidations again, with nothing left over from before
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_ATS_CTL, 32'd1);
  cfg_wait(10000);
  inv_send(VF, warm[VF].axi_addr & ~64'hFFF, 12, again);
  inv_wait(again, 8000);
  tb_check(again.done, "a new invalidation of VF 2 did not complete after its reset");
  after = xlat_txn(1, VF, 256, 12);
  issue(after);
  wait_response(after, 8000);
  drain(20000);
  tb_check(after.resp == AXI_RESP_OKAY && after.landed, {
           "translated write of VF 2 after its reset failed: ", after.describe()});
  both_sides(60, 4, 1024, 1);
  drain(40000);
  wait_cycles(1000);
  expect_partition(HOST, 4000);
  ats_finish(20000);
endtask

// The documents apply a committed partition at the next flit boundary in every link state but
// Down, and have the receiver ask for an idle class's credits as soon as it shrinks. Here the
// host is alone in Init, with the dev's link held down, when it shrinks its idle posted VC1
// headers from 48 to 24. Its request must go in place of counter 4 within a turn.
task automatic test_reclaim_in_init();
  flit_hdr_t hdr;
  longint committed_at;
  int drops;
  int requests_in_init;
  int updates_in_init;
  int requests_after;
  bring_up(4);
  set_backpressure(0, 2);
  both_sides(40, 4, 1024, 1);
  drain(60000);
  wait_cycles(300);

  // Both ends down, then the host alone up
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  drops = u_phy.link_drops;
  u_phy.link_request = 0;
  while (u_phy.link_drops == drops) @(posedge clk);
  wait_cycles(200);
  u_phy.side_up[DEV] = 0;
  u_phy.link_request = 1;
  while (phy_link_up[HOST] !== 1'b1) @(posedge clk);
  wait_cycles(300);

  link_mon[HOST].sent_headers.delete();
  link_mon[HOST].sent_header_cycles.delete();
  link_mon[HOST].keep_headers = 1;
  apb_write(HOST, REG_PART_P1, 32'h0018_0018);
  apb_write(HOST, REG_PART_SHARED, 32'h00C0_00D8);
  apb_write(HOST, REG_PART_COMMIT, 32'h1);
  committed_at = longint'(cycle);
  wait_cycles(400);

  requests_in_init = 0;
  updates_in_init = 0;
  foreach (link_mon[HOST].sent_headers[i]) begin
    hdr = link_mon[HOST].sent_headers[i];
    if (longint'(link_mon[HOST].sent_header_cycles[i]) < committed_at || !hdr.cu_valid) continue;
    if (int'(hdr.cu_sel) == 10 && int'(hdr.cu_value[11:9]) == 2) requests_in_init++;
    if (int'(hdr.cu_sel) == 4) updates_in_init++;
  end
  $display(
      "MEASURED reclaim_in_init: in 400 cycles of Init after the commit the host sent %0d reclaim requests and %0d limits of counter 4",
      requests_in_init, updates_in_init);
  tb_check(requests_in_init > 0, $sformatf(
           "host in Init sent no reclaim request in 400 cycles after shrinking idle posted VC1 headers, and sent counter 4 %0d times",
           updates_in_init));

  // With the dev up the exchange must finish and the new partition hold
  link_mon[HOST].sent_headers.delete();
  link_mon[HOST].sent_header_cycles.delete();
  u_phy.side_up[DEV] = 1;
  wait_link_up(20000);
  wait_cycles(2000);
  link_mon[HOST].keep_headers = 0;
  requests_after = 0;
  foreach (link_mon[HOST].sent_headers[i]) begin
    hdr = link_mon[HOST].sent_headers[i];
    if (hdr.cu_valid && int'(hdr.cu_sel) == 10 && int'(hdr.cu_value[11:9]) == 2) requests_after++;
  end
  $display("MEASURED reclaim_in_init: %0d reclaim requests once the dev was up", requests_after);
  expect_partition(HOST, 4000);
  both_sides(100, 4, 1024, 1);
  drain(60000);
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
endtask
