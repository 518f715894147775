// Review cases without a test of their own: held credits across a retrain, misses behind
// strict writes, a malformed TLP in Init, held inbound requests and lookups after link down

// Partition allotments of receiver, by credit update counter
task automatic read_allotments(int receiver, output int allotment[NUM_CU_SEL]);
  logic [31:0] part[5];
  for (int r = 0; r < 5; r++) apb_read(receiver, REG_PART_SHARED + 16'(4 * r), part[r]);
  for (int r = 0; r < 4; r++) begin
    allotment[2*r]   = int'(part[r+1][8:0]);
    allotment[2*r+1] = int'(part[r+1][24:16]);
  end
  allotment[CU_SH_HDR]  = int'(part[0][8:0]);
  allotment[CU_SH_DATA] = int'(part[0][24:16]);
endtask

// Memory write from the host side as a forged flit carries it
function automatic tlp_hdr_t forged_block(longint unsigned addr, byte unsigned data[],
                                          ref logic [31:0] dws[$]);
  tlp_hdr_t hdr;
  info_mem_t mem;
  int count;
  count = data.size() / 4;
  hdr = '0;
  hdr.tlp_type = TLP_MWR;
  hdr.len_dw = 10'(count);
  hdr.first_be = 4'hF;
  hdr.last_be = (count > 1) ? 4'hF : 4'h0;
  mem.addr_dw = addr[63:2];
  mem.at = AT_UNTRANSLATED;
  hdr.info = mem;
  for (int k = 0; k < TLP_HDR_DW; k++) dws.push_back(hdr[32*k+:32]);
  for (int k = 0; k < count; k++) begin
    dws.push_back({data[4*k+3], data[4*k+2], data[4*k+1], data[4*k]});
  end
  return hdr;
endfunction

// A write that the forged flit delivers, registered like a host write that has its B
function automatic fdl_tb_txn forged_txn(longint unsigned addr, byte unsigned data[]);
  fdl_tb_txn txn;
  txn = new(HOST, 1);
  txn.set_write_range(addr, data.size());
  txn.wdata = data;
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
  return txn;
endfunction

// Every byte of data is in dev memory at addr. A page may hold bytes of earlier tests, so
// a write counts as arrived only when all of its own bytes are there.
function automatic bit in_dev_memory(longint unsigned addr, byte unsigned data[]);
  foreach (data[b]) begin
    if (!u_dev_mem.mem.exists(addr + longint'(b))) return 0;
    if (u_dev_mem.mem[addr+longint'(b)] != data[b]) return 0;
  end
  return 1;
endfunction

// The next host payload flit is replaced, and the link properties skip its session
task automatic forge_host_flit(logic [31:0] dws[$]);
  u_phy.forge_next(HOST, dws);
`ifndef FDL_GATE_LEVEL
  u_props_host_to_dev.forged = 1'b1;
`endif
endtask

task automatic wait_forged(int timeout);
  int waited;
  waited = 0;
  while (u_phy.forged_at < 0) begin
    @(posedge clk);
    waited++;
    if (waited > timeout) fail_now("the trigger write never left the host in a flit");
  end
  tb_check(u_phy.forged_clean, "the replaced host flit did not hold whole TLPs only");
endtask

// Design review row T-3. A host flit with eleven one-DW writes makes the dev retrain while
// its memory takes no writes, so the first eight stay in the dev across the link down. The
// new session must advertise each allotment less what they hold, the host then fills every
// credit it gets while they are still held, and every write lands once.
task automatic test_retrain_held_credits();
  localparam int STARTS = 11;
  localparam int KEPT = 8;
  localparam int WRITE_BYTES = 4;
  longint unsigned kept_page;
  longint unsigned dropped_page;
  longint unsigned dropped_addr[$];
  byte unsigned dropped_data[$][];
  logic [31:0] dws[$];
  fdl_tb_txn kept[$];
  fdl_tb_txn trigger;
  int allotment[NUM_CU_SEL];
  int first_limit[NUM_CU_SEL];
  int up_limit[NUM_CU_SEL];
  bit first_seen[NUM_CU_SEL];
  logic [31:0] malformed[2];
  int unsigned drops;
  int held_headers;
  int held_lines;
  int sent_lines;
  int waited;
  bring_up(4);
  set_backpressure(0, 2);
  both_sides(60, 4, 1024, 1);
  drain(60000);
  wait_cycles(300);
  read_allotments(DEV, allotment);
  apb_read(DEV, REG_STAT_MALFORMED, malformed[0]);

  // The dev memory takes nothing from here until the new session is full
  u_dev_mem.stall_writes = 1;
  ref_model.disrupt();
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;

  // Eleven writes of one DW each, the last three past the eighth start
  kept_page = longint'(ref_model.alloc_page(DEV, 0, traffic_rng[HOST]));
  dropped_page = longint'(ref_model.alloc_page(DEV, 0, traffic_rng[HOST]));
  for (int i = 0; i < STARTS; i++) begin
    longint unsigned addr;
    byte unsigned data[];
    addr = (((i < KEPT) ? kept_page : dropped_page) << 12) + longint'(128 * i) +
        longint'(4 * traffic_rng[HOST].range(0, 31));
    data = new[WRITE_BYTES];
    foreach (data[b]) data[b] = 8'(traffic_rng[HOST].next32());
    void'(forged_block(addr, data, dws));
    if (i < KEPT) kept.push_back(forged_txn(addr, data));
    else begin
      dropped_addr.push_back(addr);
      dropped_data.push_back(data);
    end
  end
  tb_check(dws.size() <= TLP_SPACE_DW, "the eleven writes do not fit one flit");

  drops = u_phy.link_drops;
  forge_host_flit(dws);
  trigger = make_txn(HOST, 1, 0, 0, 0, 0, 4, 4);
  issue(trigger);
  wait_forged(5000);

  // The retrain ends in a link down
  waited = 0;
  while (u_phy.link_drops == drops && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  if (u_phy.link_drops == drops) fail_now("the dev did not retrain after a flit with 11 starts");

  // First value of every counter the dev advertises in the new session
  foreach (first_seen[sel]) first_seen[sel] = 0;
  waited = 0;
  while (!link_mon[HOST].limits_complete()) begin
    for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
      if (!first_seen[sel] && link_mon[HOST].limit_known[sel]) begin
        first_seen[sel]  = 1;
        first_limit[sel] = link_mon[HOST].available(sel);
      end
    end
    @(posedge clk);
    waited++;
    if (waited > 20000) fail_now("the dev did not advertise every counter after the retrain");
  end
  for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
    up_limit[sel] = link_mon[HOST].available(sel);
    if (!first_seen[sel]) first_limit[sel] = up_limit[sel];
    $display(
        "MEASURED retrain_held_credits: counter %0d first advertised %0d, %0d once every counter was known, allotment %0d",
        sel, first_limit[sel], up_limit[sel], allotment[sel]);
  end

  // Only posted VC0 holds old TLPs. Lines may have left the buffer for the AXI manager, which
  // the ports do not show, so the test takes the held count from the limits.
  held_headers = allotment[0] - up_limit[0];
  held_lines   = allotment[1] - up_limit[1];
  $display(
      "MEASURED retrain_held_credits: posted VC0 advertised %0d headers and %0d lines against an allotment of %0d and %0d, with %0d one-DW writes held",
      up_limit[0], up_limit[1], allotment[0], allotment[1], KEPT);
  for (int sel = 2; sel < NUM_CU_SEL; sel++) begin
    tb_check(first_limit[sel] == allotment[sel] && up_limit[sel] == allotment[sel], $sformatf(
             "dev advertised %0d and then %0d credits of counter %0d, its allotment is %0d and no old TLP holds any",
             first_limit[sel],
             up_limit[sel],
             sel,
             allotment[sel]
             ));
  end
  tb_check(first_limit[0] <= up_limit[0] && first_limit[1] <= up_limit[1], $sformatf(
           "dev first advertised %0d headers and %0d lines of posted VC0, more than the %0d and %0d that followed",
           first_limit[0],
           first_limit[1],
           up_limit[0],
           up_limit[1]
           ));
  tb_check(held_headers >= 0 && held_headers <= KEPT && held_lines == held_headers, $sformatf(
           "dev first advertised posted VC0 less %0d headers and %0d lines, while %0d one-DW writes were held",
           held_headers,
           held_lines,
           KEPT
           ));

  // Host writes from the first cycle of Up, until its credits run out
  wait_link_up(20000);
  ref_model.disrupted = 0;
  link_mon[HOST].dedicated_exhausted = 0;
  link_mon[HOST].shared_used = 0;
  write_percent = 100;
  max_outstanding[HOST] = 128;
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
          "MEASURED retrain_held_credits: host sent %0d lines into the stalled dev buffer after link up",
          sent_lines);
      tb_check(link_mon[HOST].dedicated_exhausted && link_mon[HOST].shared_used,
               "the host did not use up the credits of the new session");
      gen_stop[HOST] = 1;
      u_dev_mem.stall_writes = 0;
    end
  join
  drain(80000);
  gen_stop[HOST] = 0;
  write_percent  = 50;

  foreach (kept[i])
    tb_check(kept[i].landed, {"write held across the retrain lost: ", kept[i].describe()});
  foreach (dropped_addr[i]) begin
    tb_check(!in_dev_memory(dropped_addr[i], dropped_data[i]), $sformatf(
             "write %0d of the flit, past the eighth start, reached dev memory at %0h",
             KEPT + i + 1,
             dropped_addr[i]
             ));
  end
  apb_read(DEV, REG_STAT_MALFORMED, malformed[1]);
  tb_check(malformed[1] - malformed[0] == 1, $sformatf(
           "dev counted %0d malformed TLPs for one flit with 11 starts", malformed[1] - malformed[0]
           ));
  ref_model.err[DEV].log_event(-1, ERR_MALFORMED, '0, 1);
  err_check(DEV);
  err_check(HOST);

  // The held credits come back as the old writes leave
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
endtask

// Design review row P-6. A write of a function misses, and 63 strict one-line writes of the
// same function and VC that hit wait behind it, so the function holds all 64 write entries it
// may hold but only 64 of its 80 blocks. The other functions stream beside it. Once on an
// idle link and once with host writes keeping busy the direction the answer takes.
task automatic short_writes_round(int func, fdl_tb_txn warm, fdl_tb_txn other_warm[$],
                                  int other_func, bit busy);
  string phase;
  fdl_tb_txn miss;
  fdl_tb_txn shorts[$];
  fdl_tb_txn all[$];
  bit all_done;
  longint total_wait;
  longint worst_wait;
  int waited;
  phase = busy ? "busy link" : "idle link";

  // A natural miss: its page is new, and the host answers it after its usual delay
  if (busy) link_mon[HOST].start_window();
  held_miss(1, func, 64, 0, miss);
  release_one(miss);
  issue(miss);
  all.push_back(miss);
  for (int i = 1; i < FUNC_WRITE_ENTRIES; i++) begin
    fdl_tb_txn txn;
    txn = hit_txn(warm, 1, 64 * i, 64, 1 + i % 14);
    shorts.push_back(txn);
    all.push_back(txn);
    issue(txn);
  end
  if (!busy) other_stream(other_func, other_warm, 64, "behind a miss");
  wait_done(all, 8000, all_done);
  if (busy) begin
    link_mon[HOST].measuring = 0;
    $display("MEASURED ats_short_writes_behind_miss %s: host to dev TLP space %0.2f%% full", phase,
             100.0 * link_mon[HOST].efficiency());
  end
  tb_check(
      all_done, $sformatf(
      "%s: %0d of %0d writes of function %0d finished", phase, count_finished(all), all.size(), func
      ));

  // The host may still be writing, so wait for these writes alone
  waited = 0;
  while (count_unlanded(
      all
  ) > 0 && waited < 8000) begin
    @(posedge clk);
    waited++;
  end

  // Responses, then the figures
  total_wait = 0;
  worst_wait = 0;
  foreach (shorts[i]) begin
    longint stall;
    tb_check(shorts[i].resp == AXI_RESP_OKAY && shorts[i].landed, {
             phase, ": short write behind the miss failed: ", shorts[i].describe()});
    stall = shorts[i].t_resp - shorts[i].t_addr;
    total_wait += stall;
    if (stall > worst_wait) worst_wait = stall;
  end
  tb_check(miss.resp == AXI_RESP_OKAY && miss.landed, {phase, ": the miss failed: ", miss.describe()
           });
  tb_check(page_requests(miss) >= 1, {
           phase, ": the miss asked for no translation: ", miss.describe()});
  $display(
      "MEASURED ats_short_writes_behind_miss %s: the miss took %0d cycles from AW to B (about 343, or about 397 with a saturated link), its %0d strict one-line writes waited %0d cycles on average and %0d at most from AW to B",
      phase, miss.t_resp - miss.t_addr, shorts.size(), total_wait / longint'(shorts.size()),
      worst_wait);
endtask

task automatic test_ats_short_writes_behind_miss();
  localparam int FUNC = 1;
  localparam int OTHER = 0;
  fdl_tb_txn warm[$];
  fdl_tb_txn other_warm[$];
  ats_bring_up(4, 2);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 256;
  ref_model.answer_before_response = 1;
  warm_pages(FUNC, 1, warm);
  warm_pages(OTHER, 25, other_warm);
  short_writes_round(FUNC, warm[0], other_warm, OTHER, 0);

  // Host writes fill the host to dev direction, where the translation completion travels
  write_percent = 100;
  max_outstanding[HOST] = 128;
  fork
    traffic(HOST, 100000, 256, 512, 4);
    begin
      wait_cycles(1500);
      short_writes_round(FUNC, warm[0], other_warm, OTHER, 1);
      gen_stop[HOST] = 1;
    end
  join
  gen_stop[HOST] = 0;
  write_percent  = 50;
  ats_finish(20000);
endtask

// Design review row P-7. Function 1 sends 32 strict writes to one page it has never used
// while the host holds the answer. The misses share one translation request, and function
// 0's hits go through before the answer. After it, the 32 writes land in AW order.
task automatic test_ats_one_page_misses();
  localparam int FUNC = 1;
  localparam int OTHER = 0;
  localparam int WRITES = 32;
  fdl_tb_txn first;
  fdl_tb_txn writes[$];
  fdl_tb_txn other_warm[$];
  bit all_done;
  ats_bring_up(4, 2);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 256;
  ref_model.answer_before_response = 1;
  warm_pages(OTHER, 25, other_warm);

  held_miss(1, FUNC, 64, 0, first);
  place(first, 0, 64);
  writes.push_back(first);
  for (int i = 1; i < WRITES; i++) writes.push_back(page_txn(first, 1, 64 * i, 64));
  foreach (writes[i]) begin
    writes[i].axi_id = AXI_ID_W'(i % 16);
    writes[i].expect_miss = 1;
    issue(writes[i]);
  end
  wait_requests(first, 1, 4000);
  wait_cycles(300);
  tb_check(page_requests(first) == 1, $sformatf(
           "%0d translation requests for one page while its answer was held", page_requests(first)
           ));
  foreach (writes[i]) expect_progress(writes[i], $sformatf("write %0d to the missing page", i));

  // Another function's hits finish while the answer is still held
  other_stream(OTHER, other_warm, 64, "32 misses to one page");
  tb_check(ats_host.answer_pending(first.func, first.axi_addr),
           "the held translation was answered before the other function finished");
  $display(
      "MEASURED ats_one_page_misses: %0d translation request for %0d writes to one page, %0d of them finished while the answer was held",
      page_requests(first), WRITES, count_finished(writes));
  tb_check(count_finished(writes) == 0, "a write to the missing page finished before its answer");

  release_one(first);
  wait_done(writes, 8000, all_done);
  tb_check(all_done, "writes to the missing page did not finish after the answer");
  drain(40000);
  foreach (writes[i]) begin
    tb_check(writes[i].resp == AXI_RESP_OKAY && writes[i].landed, {
             "write to the missing page failed: ", writes[i].describe()});
    if (i > 0) begin
      tb_check(writes[i].t_landed >= writes[i-1].t_landed, $sformatf(
               "strict writes %0d and %0d of one function and VC landed out of AW order", i - 1, i
               ));
    end
  end
  ats_finish(20000);
endtask

// A weakness of the known issues. The host reaches Up while none of its flits reach the dev,
// and its first payload flit, which the dev takes in Init, carries a malformed write in place
// of a host write of the same credits. The dev must drop and log it and return its credits,
// so that its advertised totals match its partition once it is idle.
task automatic test_malformed_in_init();
  longint unsigned base;
  logic [31:0] dws[$];
  byte unsigned bad_data[];
  tlp_hdr_t bad_hdr;
  fdl_tb_txn trigger;
  logic [31:0] malformed[2];
  flit_hdr_t presented;
  int limits_at_arrival;
  int waited;
  bring_up(4);
  set_backpressure(0, 2);
  both_sides(40, 4, 1024, 1);
  drain(60000);
  wait_cycles(300);
  apb_read(DEV, REG_STAT_MALFORMED, malformed[0]);

  // A link down with nothing in flight, then a session in which the dev hears nothing
  ref_model.link_up[DEV] = 0;
  ref_model.link_up[HOST] = 0;
  u_phy.link_request = 0;
  wait_cycles(200);
  u_phy.blackout[HOST] = 1'b1;
  u_phy.link_request = 1;
  waited = 0;
  while (!link_mon[HOST].limits_complete()) begin
    @(posedge clk);
    waited++;
    if (waited > 5000) fail_now("the host did not receive the dev's credit limits");
  end
  wait_cycles(40);
  tb_check(!link_mon[DEV].limits_complete(), "the dev received the host's limits in the blackout");

  // A two-DW write at offset 124 touches two lines, and so does the malformed two-DW write
  // across the 512-byte boundary that replaces it
  trigger = make_txn(HOST, 1, 0, 0, 0, 0, 8, 4);
  if (trigger == null) fail_now("no free dev page");
  base = trigger.addr & ~64'hFFF;
  trigger.set_write_range(base + 124, 8);
  trigger.wdata = new[8];
  foreach (trigger.wdata[i]) trigger.wdata[i] = 8'(traffic_rng[HOST].next32());
  trigger.target_dropped = 1;
  bad_data = new[8];
  foreach (bad_data[i]) bad_data[i] = 8'(traffic_rng[HOST].next32());
  bad_hdr = forged_block(base + 508, bad_data, dws);
  forge_host_flit(dws);
  ref_model.link_up[HOST] = 1;
  issue(trigger);

  // The blackout ends with the host's first payload flit, so it is the first the dev gets
  waited = 0;
  while (u_phy.blackout[HOST]) begin
    @(negedge clk);
    presented = flit_header(deinterleave(phy_tx_flit[HOST]));
    if (phy_tx_valid[HOST] === 1'b1 && phy_tx_ready[HOST] && presented.flit_type == FLIT_PAYLOAD)
      u_phy.blackout[HOST] = 1'b0;
    waited++;
    if (waited > 5000) fail_now("the host sent no payload flit after reaching Up");
  end
  wait_forged(100);
  tb_check(link_mon[HOST].consumed[0] == 1 && link_mon[HOST].consumed[1] == 2, $sformatf(
           "the replaced host write took %0d headers and %0d lines of posted VC0, 1 and 2 expected",
           link_mon[HOST].consumed[0],
           link_mon[HOST].consumed[1]
           ));
  wait_cycles(u_phy.latency + 1);
  limits_at_arrival = 0;
  for (int sel = 0; sel < NUM_CU_SEL; sel++)
    if (link_mon[DEV].limit_known[sel]) limits_at_arrival++;
  $display("MEASURED malformed_in_init: the dev had %0d of %0d host limits when the flit arrived",
           limits_at_arrival, NUM_CU_SEL);
  tb_check(!link_mon[DEV].limits_complete(), "the dev was Up before the malformed write arrived");

  wait_link_up(20000);
  wait_cycles(500);
  drain(20000);

  // Dropped, logged on the requester's function, counted once
  apb_read(DEV, REG_STAT_MALFORMED, malformed[1]);
  tb_check(malformed[1] - malformed[0] == 1, $sformatf(
           "dev counted %0d malformed TLPs for one", malformed[1] - malformed[0]));
  tb_check(!in_dev_memory(base + 508, bad_data), $sformatf(
           "the malformed write reached dev memory at %0h", base + 508));
  ref_model.err[DEV].log_event(int'(req_function(bad_hdr.req_id)), ERR_MALFORMED, bad_hdr, 1);
  err_check(DEV);
  err_check(HOST);

  // Every credit is back once the dev is idle, in this session and after more traffic
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
  both_sides(60, 4, 1024, 1);
  drain(40000);
  wait_cycles(1000);
  expect_partition(DEV, 4000);
endtask

// A weakness of the known issues. A host write and read to VF 2 wait in the dev behind a
// write of function 1 whose AW the dev memory does not take, through a whole reset of VF 2.
// Both reach the head of their queue after the reset has ended, so the write is dropped and
// the read answered UR, and neither is logged. The other functions' requests are served.
task automatic test_func_reset_held_inbound();
  localparam int VF = 2;
  localparam int OTHER = 1;
  localparam int SPARE = 3;
  localparam int VC1_TC = 4;
  fdl_tb_txn blocker;
  fdl_tb_txn write;
  fdl_tb_txn read;
  fdl_tb_txn other_read;
  fdl_tb_txn after[$];
  longint start;
  longint finish;
  int read_time;
  int waited;
  bit read_in_reset;
  tlp_hdr_t hdr;
  bring_up(4);
  set_backpressure(0, 2);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  // Function 1's write holds AW on the dev's m_axi
  u_dev_mem.stall_writes = 1;
  blocker = make_txn(HOST, 1, 0, 0, 0, OTHER, 128, 128);
  issue(blocker);
  waited = 0;
  while (!(m_axi_dev.awvalid === 1'b1 && int'(m_axi_dev.awuser[5:0]) == OTHER)) begin
    @(posedge clk);
    waited++;
    if (waited > 3000) fail_now("the write of function 1 never reached the dev's m_axi");
  end

  write = make_txn(HOST, 1, 0, 0, 0, VF, 128, 128);
  read = make_txn(HOST, 0, 0, 0, 0, VF, 128, 128);
  other_read = make_txn(HOST, 0, 0, VC1_TC, 0, SPARE, 128, 128);
  if (write == null || read == null || other_read == null) fail_now("no free dev page");
  write.target_dropped = 1;
  read.expect_slverr   = 1;
  issue(write);
  issue(read);
  waited = 0;
  while (!(ref_model.req_hdr[HOST].exists(
      write.addr
  ) && ref_model.req_hdr[HOST].exists(
      read.addr
  ))) begin
    @(posedge clk);
    waited++;
    if (waited > 3000) fail_now("the host never sent the write and read of VF 2");
  end
  wait_cycles(u_phy.latency + 200);
  issue(other_read);

  // The whole reset passes while the memory still refuses AW
  func_reset_start(DEV, VF, 4'd0, start);
  func_reset_wait(DEV, VF, read_time, 40000, finish);
  $display("MEASURED func_reset_held_inbound: reset %0d cycles (bound %0d)", finish - start,
           1024 + 512);
  tb_check(finish >= 0 && finish - start <= 1024 + 512, $sformatf(
           "VF reset with a write and read held at the AXI manager took %0d cycles, bound %0d",
           finish - start,
           1024 + 512
           ));
  read_in_reset = read.resp_done;
  $display("MEASURED func_reset_held_inbound: the VC1 read of function 3 %s while AW was held",
           other_read.resp_done ? "finished" : "did not finish");

  u_dev_mem.stall_writes = 0;
  wait_response(read, 8000);
  drain(20000);
  $display("MEASURED func_reset_held_inbound: the read of VF 2 was answered %s the reset ended",
           read_in_reset ? "before" : "after");
  tb_check(blocker.landed, {"write of function 1 lost: ", blocker.describe()});
  tb_check(other_read.resp == AXI_RESP_OKAY && other_read.slverr_beats == 0, {
           "read of function 3 failed: ", other_read.describe()});
  tb_check(read.slverr_beats == read.beats && !read.far_ar_seen, {
           "read of VF 2 queued before its reset not answered UR: ", read.describe()});
  tb_check(!in_dev_memory(write.addr, write.wdata), {
           "write of VF 2 queued before its reset reached the memory: ", write.describe()});

  // Nothing logged on VF 2 for a request handled after its reset, and UR logged at the host
  if (read_in_reset) ref_model.err[DEV].allow_event(VF, ERR_UNSUPPORTED);
  tb_check(bad_cpl_for(DEV, 0, hdr), "no UR completion seen for the read of VF 2");
  ref_model.err[HOST].log_event(0, ERR_CPL_STATUS, hdr, 1);
  err_check(DEV);
  err_check(HOST);

  // VF 2 serves again once enabled, and the others carry on
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(10000);
  after.push_back(make_txn(HOST, 1, 0, 0, 0, VF, 256, 4));
  after.push_back(make_txn(HOST, 0, 0, 0, 0, VF, 256, 4));
  foreach (after[i]) begin
    if (after[i] == null) fail_now("no free page of VF 2");
    issue(after[i]);
    wait_response(after[i], 8000);
  end
  both_sides(60, 4, 1024, 1);
  drain(40000);
  foreach (after[i]) begin
    tb_check(after[i].resp == AXI_RESP_OKAY && after[i].slverr_beats == 0, {
             "request to VF 2 after its reset failed: ", after[i].describe()});
  end
endtask

// Design review row D-7. Function 1 holds its 16 write lookup ids with misses whose answers
// the host holds, and a 17th write waits for an id when the link goes down. Every one of them
// fails with SLVERR and sends nothing. The waiting write may still look up and ask the host
// in the next session, but nothing may be sent with that answer.
task automatic test_ats_marked_lookup_link_down();
  localparam int FUNC = 1;
  fdl_tb_txn held[$];
  fdl_tb_txn waiting;
  fdl_tb_txn again;
  int requests_at_up;
  ats_bring_up(4, 2);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 64;
  for (int i = 0; i < FUNC_WRITE_LOOKUPS; i++) begin
    fdl_tb_txn txn;
    held_miss(1, FUNC, 64, i % 15, txn);
    held.push_back(txn);
    issue(txn);
  end
  wait_cycles(800);
  tb_check(count_requested(held) == FUNC_WRITE_LOOKUPS, $sformatf(
           "%0d of %0d held misses asked the host", count_requested(held), FUNC_WRITE_LOOKUPS));
  held_miss(1, FUNC, 64, 15, waiting);
  release_one(waiting);
  issue(waiting);
  wait_cycles(400);
  tb_check(page_requests(waiting) == 0 && waiting.addr_done, {
           "the write beyond the lookup limit did not wait for an id: ", waiting.describe()});

  foreach (held[i]) held[i].expect_slverr = 1;
  waiting.expect_slverr = 1;
  ref_model.disrupt();
  ref_model.link_up[DEV]  = 0;
  ref_model.link_up[HOST] = 0;
  ats_host.discard_invalidations(-1);
  u_phy.link_request = 0;
  wait_cycles(200);
  release_held(held);
  u_phy.link_request = 1;
  wait_link_up(20000);
  requests_at_up = page_requests(waiting);
  wait_cycles(2000);
  drain(40000);
  ref_model.disrupted = 0;
  $display(
      "MEASURED ats_marked_lookup_link_down: %0d translation requests for the waiting write's page before link up, %0d after",
      requests_at_up, page_requests(waiting) - requests_at_up);
  foreach (held[i]) begin
    tb_check(held[i].resp_done && held[i].resp == AXI_RESP_SLVERR && held[i].tlps_on_wire == 0, {
             "missing write not failed at link down: ", held[i].describe()});
  end
  tb_check(waiting.resp_done && waiting.resp == AXI_RESP_SLVERR && waiting.tlps_on_wire == 0, {
           "write waiting for a lookup id not failed at link down: ", waiting.describe()});

  // The page works as usual in the new session
  again = page_txn(waiting, 1, 1024, 256);
  again.axi_id = AXI_ID_W'(3);
  issue(again);
  wait_response(again, 8000);
  drain(20000);
  tb_check(again.resp == AXI_RESP_OKAY && again.landed, {
           "write to the page after link up failed: ", again.describe()});
  both_sides(60, 4, 1024, 1);
  drain(40000);
  ats_finish(20000);
endtask
