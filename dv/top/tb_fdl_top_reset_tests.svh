// APB reset, first-cycle access and containment tests of the top level

localparam logic [15:0] REG_LINK_STATUS = 16'h000C;
localparam logic [15:0] REG_TC_VC_MAP = 16'h0010;
localparam logic [15:0] REG_BAR_SIZE = 16'h0014;
localparam logic [15:0] REG_PART_P1 = 16'h002C;
localparam logic [15:0] REG_IRQ_STAT = 16'h0040;
localparam logic [15:0] REG_IRQ_EN = 16'h0044;
localparam logic [15:0] REG_GLOBAL_ERR = 16'h0048;
localparam logic [15:0] REG_FIRST_INFO = 16'h0050;
localparam logic [15:0] REG_FIRST_HDR = 16'h0054;
localparam logic [15:0] REG_CONTAIN_EN = 16'h0100;
localparam logic [15:0] REG_CONTAINED = 16'h0108;
localparam logic [15:0] REG_PENDING = 16'h0118;

// Requests issued only while hold_issue of their side is clear
bit hold_issue[2] = '{0, 0};

function automatic bit issue_blocked(int side);
  if (gen_stop[side]) return 0;
  return hold_issue[side] || mgr_inflight(side) >= max_outstanding[side];
endfunction

task automatic held_traffic(int side, int size_low, int size_high);
  fdl_tb_txn txn;
  while (!gen_stop[side]) begin
    random_request(side, size_low, size_high, 1, txn);
    if (txn == null) break;
    while (issue_blocked(side)) @(posedge clk);
    if (gen_stop[side]) begin
      ref_model.unclaim(txn);
      break;
    end
    ref_model.register(txn);
    if (side == DEV) u_dev_dma.push(txn);
    else u_host_mmio.push(txn);
  end
endtask

// Holds new requests back until both s_axi ports and the message port of side
// are idle, while the requests already issued go on
task automatic quiesce_ports(int side);
  int waited;
  hold_issue[DEV] = 1;
  hold_issue[HOST] = 1;
  waited = 0;
  while (!(u_dev_dma.idle() && u_host_mmio.idle() &&
           ((side == DEV) ? u_dev_msg.idle() : u_host_msg.idle()))) begin
    @(posedge clk);
    waited++;
    if (waited > 20000) fail_now("request ports never went idle");
  end
endtask

function automatic fdl_tb_cfg_req cfg_read_req(int target, int reg_num);
  fdl_tb_cfg_req req;
  logic [31:0] value;
  bit accepted;
  req = new(0, 0, reg_num, '0, 4'hF);
  accepted = ref_model.cfg[target].read_value(0, reg_num, value);
  req.check_data = 1;
  req.exp_data = value;
  req.exp_status = accepted ? CPL_SC : CPL_UR;
  return req;
endfunction

// Stages a DMA write and read on s_axi of side, a write and a read from the
// peer toward the m_axi port of side, and a message port request of side. The
// agents drive them at the next clock edge, and the edge after it samples
// them. With must_fail every AXI request must end with SLVERR.
task automatic stage_every_port(int side, bit must_fail, bit msg_status_any,
                                output fdl_tb_cfg_req request);
  fdl_tb_txn offers[4];
  int func;
  func = rng.range(0, active_funcs - 1);
  offers[0] = make_txn(side, 1, (side == DEV) ? func : 0, 0, 0, (side == DEV) ? 0 : func, 256, 4);
  offers[1] = make_txn(side, 0, (side == DEV) ? func : 0, 0, 0, (side == DEV) ? 0 : func, 256, 4);
  offers[2] =
      make_txn(1 - side, 1, (side == DEV) ? 0 : func, 0, 0, (side == DEV) ? func : 0, 256, 4);
  offers[3] =
      make_txn(1 - side, 0, (side == DEV) ? 0 : func, 0, 0, (side == DEV) ? func : 0, 256, 4);
  foreach (offers[i]) begin
    if (offers[i] == null) fail_now("no free page for a first-cycle request");
    if (must_fail) offers[i].expect_slverr = 1;
    ref_model.register(offers[i]);
    if (must_fail) offers[i].slverr_ok = 0;
  end
  request = cfg_read_req(1 - side, fdl_tb_cfg_model::REG_ID);
  request.status_any = msg_status_any;
  if (side == DEV) begin
    u_dev_dma.offer_next(offers[0]);
    u_dev_dma.offer_next(offers[1]);
    u_host_mmio.offer_next(offers[2]);
    u_host_mmio.offer_next(offers[3]);
    u_dev_msg.offer_next(request);
  end else begin
    u_host_mmio.offer_next(offers[0]);
    u_host_mmio.offer_next(offers[1]);
    u_dev_dma.offer_next(offers[2]);
    u_dev_dma.offer_next(offers[3]);
    u_host_msg.offer_next(request);
  end
endtask

// Called at the first edge after a reset of side ends: the staged requests
// must be presented there
task automatic check_every_port(int side);
  tb_check(rst_n[side] === 1'b1 && preset_n[side] === 1'b1,
           "first-cycle requests sampled while a reset is on");
  if (side == DEV) begin
    tb_check(
        s_axi_dev.awvalid === 1'b1 && s_axi_dev.wvalid === 1'b1 &&
             s_axi_dev.arvalid === 1'b1 && msg_dev.tx_valid === 1'b1 &&
             s_axi_host.awvalid === 1'b1 && s_axi_host.arvalid === 1'b1,
        "a dev first-cycle request was not presented in the first cycle");
  end else begin
    tb_check(
        s_axi_host.awvalid === 1'b1 && s_axi_host.wvalid === 1'b1 &&
             s_axi_host.arvalid === 1'b1 && msg_host.tx_valid === 1'b1 &&
             s_axi_dev.awvalid === 1'b1 && s_axi_dev.arvalid === 1'b1,
        "a host first-cycle request was not presented in the first cycle");
  end
endtask

// Returns just after the clock edge two periods before the first edge at or
// after deadline
task automatic before_last_edge(realtime deadline, realtime period);
  @(posedge clk);
  while ($realtime + 2 * period < deadline) @(posedge clk);
  #1;
endtask

// Ends a core reset of side on a clock edge at which the peer's s_axi is idle,
// then offers an APB read and a request on every other port in the first cycle.
// The link is down then, so every AXI request must end with SLVERR, and the
// message port request only has to complete.
task automatic core_reset_release(int side, output fdl_tb_cfg_req request);
  int waited;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    if (waited > 20000) fail_now("peer s_axi never went idle during a core reset");
  end while (!((side == DEV) ? u_host_mmio.idle() : u_dev_dma.idle()));
  #1;
  stage_every_port(side, 1, 1, request);
  @(posedge clk);
  rst_n[side] <= 1'b1;
  fork
    apb_expect(side, REG_ID, BLOCK_ID, 1'b0);
    begin
      @(posedge clk);
      check_every_port(side);
    end
  join
endtask

task automatic apb_raw(int side, bit write, logic [15:0] addr, logic [31:0] wdata,
                       output logic [31:0] rdata, output logic slverr, output bit completed,
                       output bit aborted);
  if (side == DEV) begin
    u_dev_apb.access(write, addr, wdata, rdata, slverr, completed);
    aborted = u_dev_apb.aborted;
  end else begin
    u_host_apb.access(write, addr, wdata, rdata, slverr, completed);
    aborted = u_host_apb.aborted;
  end
endtask

// APB cycles of an ordinary read, from its start on a pclk edge to its end
task automatic apb_latency(int side, output int cycles);
  logic [31:0] rdata;
  logic slverr;
  bit completed;
  bit aborted;
  realtime begun;
  realtime period;
  @(posedge pclk);
  begun = $realtime;
  @(posedge pclk);
  period = $realtime - begun;
  begun  = $realtime;
  apb_raw(side, 0, REG_ID, '0, rdata, slverr, completed, aborted);
  cycles = int'(($realtime - begun) / period);
  tb_check(completed && !slverr && rdata == BLOCK_ID, "ordinary APB read of ID failed");
endtask

// Error, containment and interrupt registers of side against the model
task automatic err_check(int side);
  fdl_tb_err_model model;
  logic [31:0] words[NUM_FUNCTIONS];
  logic [31:0] value;
  logic [31:0] irq_status;
  int expected;
  model = ref_model.err[side];
  for (int f = 0; f < NUM_FUNCTIONS; f++) begin
    apb_read(side, REG_FUNC_ERR + 16'(4 * f), words[f]);
    tb_check(((words[f] ^ model.status[f]) & ~model.maybe[f]) == 0, $sformatf(
             "%s status word of function %0d is %08h, expected %08h (open bits %08h)",
             side_name(
                 side
             ),
             f,
             words[f],
             model.status[f],
             model.maybe[f]
             ));
  end
  apb_read(side, REG_GLOBAL_ERR, value);
  tb_check(((value ^ model.global_status) & ~model.global_maybe) == 0, $sformatf(
           "%s global status %08h, expected %08h", side_name(side), value, model.global_status));
  for (int w = 0; w < 2; w++) begin
    apb_read(side, REG_PENDING + 16'(4 * w), value);
    for (int b = 0; b < 32; b++) begin
      expected = model.pending(32 * w + b);
      if (expected < 0) expected = int'(words[32*w+b] != 0);
      tb_check(value[b] == expected[0], $sformatf(
               "%s pending bit of function %0d is %0d, expected %0d",
               side_name(
                   side
               ),
               32 * w + b,
               value[b],
               expected
               ));
    end
    apb_expect(side, REG_CONTAIN_EN + 16'(4 * w), model.contain_word(w, 1), 1'b0);
    apb_expect(side, REG_CONTAINED + 16'(4 * w), model.contain_word(w, 0), 1'b0);
  end
  apb_read(side, REG_FIRST_INFO, value);
  if (model.first_known) begin
    tb_check(value == model.first_info(), $sformatf(
             "%s FIRST_ERR_INFO %08h, expected %08h", side_name(side), value, model.first_info()));
    for (int h = 0; h < 4; h++) begin
      logic [31:0] hdr_word;
      if (model.first_valid && !model.first_hdr_known) continue;
      apb_read(side, REG_FIRST_HDR + 16'(4 * h), hdr_word);
      tb_check(hdr_word == (model.first_valid ? model.first_hdr[32*h+:32] : 32'h0), $sformatf(
               "%s FIRST_ERR_HDR%0d %08h, expected %08h",
               side_name(
                   side
               ),
               h,
               hdr_word,
               model.first_valid ? model.first_hdr[32*h+:32] : 32'h0
               ));
    end
  end
  apb_read(side, REG_IRQ_STAT, irq_status);
  tb_check(irq_status[31:3] == 0 && ((irq_status[2:0] ^ model.irq_status) & ~model.irq_maybe) == 0,
           $sformatf(
           "%s IRQ_STATUS %08h, expected %0h", side_name(side), irq_status, model.irq_status));
  apb_expect(side, REG_IRQ_EN, {29'd0, model.irq_enable}, 1'b0);
  expected = model.irq_line();
  if (expected < 0) expected = int'((irq_status[2:0] & model.irq_enable) != 0);
  tb_check(irq[side] === expected[0], $sformatf(
           "%s irq_o %b, expected %0d", side_name(side), irq[side], expected));
endtask

// One APB reset of side with an access in flight, cut after cut APB cycles.
// The access is a write of CONTAIN_EN1 or a read. While preset_ni is low a
// manager outside that reset offers another write, which must not be taken.
task automatic apb_reset_round(int side, bit write, int cut, logic [31:0] abandoned,
                               logic [31:0] refused, ref logic [31:0] contain_hi);
  fdl_tb_cfg_req request;
  logic [31:0] rdata;
  logic slverr;
  bit completed;
  bit aborted;
  bit irq_before;
  bit irq_moved;
  int ready_seen;
  logic [31:0] old_value;
  int unsigned flits_before[2];
  realtime release_at;
  realtime pclk_period;
  realtime clk_period;
  quiesce_ports(side);
  @(posedge pclk);
  pclk_period = $realtime;
  @(posedge pclk);
  pclk_period = $realtime - pclk_period;
  @(posedge clk);
  clk_period = $realtime;
  @(posedge clk);
  clk_period = $realtime - clk_period;
  old_value  = contain_hi;
  irq_before = irq[side];
  irq_moved  = 0;
  @(posedge pclk);
  fork
    apb_raw(side, write, write ? REG_CONTAIN_EN + 16'h4 : REG_FUNC_ERR + 16'h8, abandoned, rdata,
            slverr, completed, aborted);
    begin
      repeat (cut) @(posedge pclk);
      #700;
      preset_n[side] = 1'b0;
      for (int s = 0; s < 2; s++) flits_before[s] = link_mon[s].new_flits;
    end
  join
  tb_check(!completed && aborted, $sformatf(
           "%s APB %s cut after %0d cycles was not in flight when preset_ni fell",
           side_name(
               side
           ),
           write ? "write" : "read",
           cut
           ));

  // In reset: the core runs on and the APB port takes nothing
  fork
    begin
      repeat (2) @(posedge pclk);
      if (side == DEV) u_dev_apb.offer_write(REG_CONTAIN_EN + 16'h4, refused, 6, ready_seen);
      else u_host_apb.offer_write(REG_CONTAIN_EN + 16'h4, refused, 6, ready_seen);
      repeat (2) @(posedge pclk);
    end
    repeat (50) begin
      @(posedge clk);
      if (irq[side] !== irq_before) irq_moved = 1;
    end
  join
  tb_check(
      ready_seen == 0, $sformatf(
      "%s APB port answered a write %0d times while preset_ni was low", side_name(side), ready_seen
      ));
  tb_check(!irq_moved, $sformatf("%s irq_o changed during an APB reset", side_name(side)));
  for (int s = 0; s < 2; s++) begin
    tb_check(link_mon[s].new_flits > flits_before[s], $sformatf(
             "no %s payload flit sent during an APB reset", side_name(s)));
  end

  // The first cycle after the reset: an APB access and a request on every other
  // port, staged so that the first clock edge after the release samples it
  @(posedge pclk);
  release_at = $realtime + pclk_period;
  fork
    begin
      before_last_edge(release_at, clk_period);
      stage_every_port(side, 0, 0, request);
      while ($realtime < release_at) @(posedge clk);
      check_every_port(side);
    end
    begin
      @(posedge pclk);
      preset_n[side] <= 1'b1;
      if (write) begin
        apb_raw(side, 0, REG_CONTAIN_EN + 16'h4, '0, rdata, slverr, completed, aborted);
        tb_check(completed && !slverr && (rdata == old_value || rdata == abandoned), $sformatf(
                 "%s CONTAIN_EN1 reads %08h after an abandoned write of %08h, before it %08h",
                 side_name(
                     side
                 ),
                 rdata,
                 abandoned,
                 old_value
                 ));
        contain_hi = rdata;
        $display("cycle %0d: %s write cut after %0d APB cycles %s", cycle, side_name(side), cut,
                 (rdata == abandoned && rdata != old_value) ? "took effect" : "left no trace");
      end else begin
        apb_raw(side, 1, REG_CONTAIN_EN + 16'h4, abandoned, rdata, slverr, completed, aborted);
        tb_check(completed && !slverr, $sformatf(
                 "%s APB write in the first cycle after an APB reset failed", side_name(side)));
        contain_hi = abandoned;
        apb_expect(side, REG_CONTAIN_EN + 16'h4, contain_hi, 1'b0);
      end
    end
  join
  for (int f = 32; f < NUM_FUNCTIONS; f++) ref_model.err[side].contain_en[f] = contain_hi[f-32];
  hold_issue[DEV]  = 0;
  hold_issue[HOST] = 0;
endtask

// APB reset of one side, four times in mid-traffic, each cutting an access at
// another point, then the registers, the link and the counters checked
task automatic apb_reset_test(int side);
  localparam int F_BURST = 2;
  localparam logic [31:0] CONTAIN_LOW = 32'hA5A5_0000;
  fdl_tb_txn txn;
  fdl_tb_err_model model;
  logic [31:0] contain_hi;
  logic [31:0] value;
  int latency;
  int cuts[4];
  int drops;
  bring_up(4);
  model = ref_model.err[side];

  // Register contents to keep: enables, a shadow partition value and one logged error
  apb_write(side, REG_IRQ_EN, 32'h5);
  model.irq_enable = 3'h5;
  apb_write(side, REG_CONTAIN_EN, CONTAIN_LOW);
  for (int f = 0; f < 32; f++) model.contain_en[f] = CONTAIN_LOW[f];
  contain_hi = 32'h0F0F_3C3C;
  apb_write(side, REG_CONTAIN_EN + 16'h4, contain_hi);
  for (int f = 32; f < NUM_FUNCTIONS; f++) model.contain_en[f] = contain_hi[f-32];
  apb_write(side, REG_PART_P1, 32'h0010_0020);
  txn = make_txn(side, 1, F_BURST, 0, 0, (side == DEV) ? 0 : 1, 256, 128);
  txn.burst = 2'b00;
  issue(txn);
  drain(20000);
  model.log_event(F_BURST, ERR_AXI_SUB_BURST, '0, 0);
  err_check(side);
  apb_latency(side, latency);
  $display("APB read takes %0d APB cycles on %s", latency, side_name(side));
  tb_check(latency >= 4, "APB read shorter than the cuts need");
  cuts  = '{0, 1, 2, latency - 2};
  drops = u_phy.link_drops;

  fork
    held_traffic(DEV, 4, 1024);
    held_traffic(HOST, 4, 1024);
    begin
      wait_cycles(1000);
      for (int round = 0; round < 4; round++) begin
        apb_reset_round(side, round % 2 == 0, cuts[round], 32'h1111_0000 * (round + 1) + 32'h55,
                        32'hDEAD_0000 + 32'(round), contain_hi);
        wait_cycles(400);
      end
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(60000);

  // The core kept its registers, its link and its counters
  err_check(side);
  apb_expect(side, REG_PART_P1, 32'h0010_0020, 1'b0);
  apb_expect(side, REG_TC_VC_MAP, 32'h0000_00F0, 1'b0);
  apb_expect(side, REG_BAR_SIZE, 32'h0000_1014, 1'b0);
  apb_expect(side, REG_LINK_STATUS, 32'h0000_0002, 1'b0);
  apb_read(side, REG_CONTAIN_EN + 16'h4, value);
  tb_check(value == contain_hi, $sformatf("CONTAIN_EN1 %08h, last written %08h", value, contain_hi
           ));
  tb_check(u_phy.link_drops == drops, "the link went down during an APB reset");
  for (int s = 0; s < 2; s++) begin
    tb_check(
        link_mon[s].replay_flits == 0 && link_mon[s].snak_count == 0 && link_mon[s].gbn_count == 0,
        $sformatf("%s replayed or nak'd flits around an APB reset", side_name(s)));
  end
  check_counters(1, 0);
endtask

task automatic test_reset_dev_apb();
  apb_reset_test(DEV);
endtask

task automatic test_reset_host_apb();
  apb_reset_test(HOST);
endtask

// Containment

task automatic wait_response(fdl_tb_txn txn, int timeout);
  int waited;
  waited = 0;
  while (!txn.resp_done) begin
    @(posedge clk);
    waited++;
    if (waited > timeout) fail_now({"no response: ", txn.describe()});
  end
endtask

// Requests of the given device functions only, both ways, until gen_stop
task automatic func_traffic(int side, int funcs[$]);
  fdl_tb_txn txn;
  int func;
  while (!gen_stop[side]) begin
    func = funcs[rng.range(0, funcs.size()-1)];
    if (side == DEV)
      txn = make_txn(DEV, rng.chance(50), func, rng.range(0, 7), 0, 0, rng.range(4, 1024), 1);
    else txn = make_txn(HOST, rng.chance(50), 0, rng.range(0, 7), 0, func, rng.range(4, 1024), 1);
    if (txn == null) begin
      @(posedge clk);
      continue;
    end
    issue(txn);
    wait_cycles(rng.range(0, 40));
  end
endtask

// The first completion with an error status that from_side sent to func since
// the first-error log of the other side was last cleared
int bad_cpl_mark[2] = '{0, 0};

function automatic bit bad_cpl_for(int from_side, int func, output tlp_hdr_t hdr);
  for (int i = bad_cpl_mark[1-from_side]; i < ref_model.bad_cpl_hdr[from_side].size(); i++) begin
    if (int'(req_function(ref_model.bad_cpl_hdr[from_side][i].req_id)) == func) begin
      hdr = ref_model.bad_cpl_hdr[from_side][i];
      return 1;
    end
  end
  hdr = '0;
  return 0;
endfunction

// Sends a TLP of the test's making from the message port of side
task automatic send_raw(int side, tlp_hdr_t hdr);
  int unsigned sent;
  sent = (side == DEV) ? u_dev_msg.raw_sent : u_host_msg.raw_sent;
  if (side == DEV) u_dev_msg.push_raw(hdr, '0);
  else u_host_msg.push_raw(hdr, '0);
  while (((side == DEV) ? u_dev_msg.raw_sent : u_host_msg.raw_sent) == sent) @(posedge clk);
endtask

task automatic first_clear(int side);
  apb_write(side, REG_FIRST_INFO, 32'h1);
  ref_model.err[side].clear_first();
  bad_cpl_mark[side] = ref_model.bad_cpl_hdr[1-side].size();
endtask

// A DMA read of func that the host memory answers with an error, or holds
// until the read times out
task automatic failing_read(int func, bit hold, output fdl_tb_txn txn);
  longint unsigned page;
  txn = make_txn(DEV, 0, func, 0, 0, 0, 256, 256);
  page = txn.addr & ~64'hFFF;
  ref_model.pages[page>>12].retired = 1;
  if (hold) u_host_mem.held_reads.push_back('{page, page + 4096, AXI_RESP_OKAY});
  else u_host_mem.error_regions.push_back('{page, page + 4096, AXI_RESP_SLVERR});
  txn.expect_slverr = 1;
  issue(txn);
  wait_response(txn, 8000);
  wait_cycles(50);
endtask

// One DMA write and read of func, then one host write to it and then one host
// read, each a single TLP, all checked by the model, which knows whether func
// is contained. The host requests go one after the other, so that the order
// in which they are logged is known.
task automatic func_probe(int func);
  fdl_tb_txn txns[4];
  bit contained;
  contained = ref_model.err[DEV].contained[func];
  txns[0]   = make_txn(DEV, 1, func, 0, 0, 0, 256, 256);
  txns[1]   = make_txn(DEV, 0, func, 0, 0, 0, 256, 256);
  txns[2]   = make_txn(HOST, 1, 0, 0, 0, func, 256, 256);
  txns[3]   = make_txn(HOST, 0, 0, 0, 0, func, 256, 256);
  foreach (txns[i]) if (txns[i] == null) fail_now("no free page for a probe");
  for (int i = 0; i < 3; i++) issue(txns[i]);
  for (int i = 0; i < 3; i++) wait_response(txns[i], 8000);
  wait_cycles(400);

  // A write dropped by a contained completer and a read it answers UR are logged on it
  if (contained) begin
    tb_check(txns[0].resp == AXI_RESP_SLVERR && txns[1].slverr_beats == txns[1].beats, $sformatf(
             "DMA of contained function %0d not refused", func));
    tb_check(ref_model.req_hdr[HOST].exists(txns[2].addr), "host write to a probe never sent");
    ref_model.err[DEV].log_event(func, ERR_UNSUPPORTED, ref_model.req_hdr[HOST][txns[2].addr], 1);
  end
  issue(txns[3]);
  wait_response(txns[3], 8000);
  wait_cycles(50);
  if (contained) begin
    ref_model.err[DEV].log_event(func, ERR_UNSUPPORTED, ref_model.req_hdr[HOST][txns[3].addr], 1);
  end
endtask

// Uncorrectable and correctable events on chosen device functions, with
// containment enabled on some; traffic of the other functions runs throughout
task automatic test_containment();
  localparam int F_CA_ON = 1;
  localparam int F_BURST_ON = 2;
  localparam int F_TIMEOUT_OFF = 3;
  localparam int F_TIMEOUT_ON = 4;
  localparam int F_MGR_ON = 5;
  localparam int F_CA_OFF = 6;
  localparam int F_SPARE_ON = 7;
  localparam int F_XLAT_ON = 8;
  localparam logic [31:0] CONTAIN_MASK = 32'h0000_01B6;
  int clean[$] = '{0, F_CA_OFF, F_SPARE_ON};
  fdl_tb_err_model dev_err;
  fdl_tb_err_model host_err;
  fdl_tb_txn txn;
  fdl_tb_xlat_map entry;
  tlp_hdr_t hdr;
  tlp_hdr_t mgr_hdr;
  info_mem_t mem;
  info_cpl_t cpl;
  logic [31:0] value;
  longint unsigned page;
  longint start;
  longint finish;
  int read_time;
  bring_up(9);
  dev_err  = ref_model.err[DEV];
  host_err = ref_model.err[HOST];
  cfg_write(DEV, F_TIMEOUT_OFF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_write(DEV, F_TIMEOUT_ON, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  ats_enable(F_XLAT_ON);
  cfg_wait(10000);
  apb_read_time(DEV, read_time);
  apb_write(DEV, REG_CONTAIN_EN, CONTAIN_MASK);
  for (int f = 0; f < 32; f++) dev_err.contain_en[f] = CONTAIN_MASK[f];
  apb_write(DEV, REG_IRQ_EN, 32'h2);
  dev_err.irq_enable = 3'h2;
  err_check(DEV);
  err_check(HOST);

  fork
    func_traffic(DEV, clean);
    func_traffic(HOST, clean);
    begin
      wait_cycles(500);

      // A correctable event of a function with containment enabled
      first_clear(DEV);
      txn = make_txn(DEV, 1, F_BURST_ON, 0, 0, 0, 256, 128);
      txn.burst = 2'b00;
      issue(txn);
      wait_response(txn, 8000);
      wait_cycles(50);
      dev_err.log_event(F_BURST_ON, ERR_AXI_SUB_BURST, '0, 0);
      err_check(DEV);
      func_probe(F_BURST_ON);

      // A message-port request refused for its tag, correctable, on a function
      // with containment enabled
      first_clear(DEV);
      hdr = '0;
      hdr.tlp_type = TLP_MRD;
      hdr.len_dw = LEN_W'(1);
      hdr.req_id = 16'(F_SPARE_ON);
      hdr.tag = TAG_W'(600);
      hdr.first_be = 4'hF;
      mem = '0;
      mem.addr_dw = 62'(HOST_PF_BASE >> 2);
      hdr.info = mem;
      send_raw(DEV, hdr);
      wait_cycles(50);
      dev_err.log_event(F_SPARE_ON, ERR_UNSUPPORTED, hdr, 1);
      err_check(DEV);

      // An unexpected completion to it, also correctable. Whether it is logged on
      // the function named by its requester ID or without a function is left open,
      // so the global status word tells which.
      first_clear(DEV);
      hdr = '0;
      hdr.tlp_type = TLP_CPL;
      hdr.req_id = 16'(F_SPARE_ON);
      hdr.tag = ATS_TAG_BASE;
      cpl = '0;
      cpl.status = CPL_SC;
      cpl.byte_count = 13'd8;
      hdr.info = cpl;
      send_raw(HOST, hdr);
      wait_cycles(2 * u_phy.latency + 200);
      apb_read(DEV, REG_GLOBAL_ERR, value);
      dev_err.log_event(value[5'(ERR_UNEXPECTED_CPL)] ? -1 : F_SPARE_ON, ERR_UNEXPECTED_CPL, hdr,
                        1);
      $display("unexpected completion logged %s",
               value[5'(ERR_UNEXPECTED_CPL)] ? "without a function" : "on its requester function");
      err_check(DEV);
      func_probe(F_SPARE_ON);

      // An error completion of a function without containment. Whether the host
      // logs the AXI error of a read it answers CA is left open.
      first_clear(DEV);
      failing_read(F_CA_OFF, 0, txn);
      tb_check(bad_cpl_for(HOST, F_CA_OFF, hdr), "no error completion seen for function 6");
      dev_err.log_event(F_CA_OFF, ERR_CPL_STATUS, hdr, 1);
      host_err.allow_event(0, ERR_AXI_MGR_RESP);
      err_check(DEV);
      err_check(HOST);

      // The same with containment enabled
      first_clear(DEV);
      failing_read(F_CA_ON, 0, txn);
      tb_check(bad_cpl_for(HOST, F_CA_ON, hdr), "no error completion seen for function 1");
      dev_err.log_event(F_CA_ON, ERR_CPL_STATUS, hdr, 1);
      host_err.allow_event(0, ERR_AXI_MGR_RESP);
      err_check(DEV);

      // Its requests fail and requests to it are refused, which logs UR on both sides
      first_clear(DEV);
      first_clear(HOST);
      func_probe(F_CA_ON);
      tb_check(bad_cpl_for(DEV, 0, hdr), "no UR completion seen for the host read");
      host_err.log_event(0, ERR_CPL_STATUS, hdr, 1);
      err_check(DEV);
      err_check(HOST);

      // Completion timeouts, with and without containment
      first_clear(DEV);
      failing_read(F_TIMEOUT_ON, 1, txn);
      dev_err.log_event(F_TIMEOUT_ON, ERR_CPL_TIMEOUT, '0, 0);
      err_check(DEV);
      first_clear(DEV);
      failing_read(F_TIMEOUT_OFF, 1, txn);
      dev_err.log_event(F_TIMEOUT_OFF, ERR_CPL_TIMEOUT, '0, 0);
      err_check(DEV);
      func_probe(F_TIMEOUT_OFF);

      // A translation answered with the fault bit
      first_clear(DEV);
      txn = xlat_txn(0, F_XLAT_ON, 256, 12);
      if (txn == null) fail_now("no free host page");
      place(txn, 0, 256);
      entry = ats_host.lookup(F_XLAT_ON, txn.axi_addr);
      entry.fault = 1;
      issue(txn);
      wait_response(txn, 8000);
      tb_check(txn.slverr_beats == txn.beats, "read on a faulting translation not failed");
      wait_cycles(50);
      dev_err.log_event(F_XLAT_ON, ERR_TRANS_FAULT, '0, 0);
      err_check(DEV);
      func_probe(F_XLAT_ON);

      // An AXI manager error on a host write to a function with containment enabled
      first_clear(DEV);
      txn = make_txn(HOST, 1, 0, 0, 0, F_MGR_ON, 128, 128);
      page = txn.addr & ~64'hFFF;
      ref_model.pages[page>>12].retired = 1;
      u_dev_mem.error_regions.push_back('{page, page + 4096, AXI_RESP_SLVERR});
      issue(txn);
      wait_response(txn, 8000);
      while (!txn.landed) @(posedge clk);
      wait_cycles(50);
      // The manager keeps only the type and VC of a write whose B response fails
      mgr_hdr = '0;
      mgr_hdr.tlp_type = ref_model.req_hdr[HOST][txn.addr].tlp_type;
      mgr_hdr.vc = ref_model.req_hdr[HOST][txn.addr].vc;
      dev_err.log_event(F_MGR_ON, ERR_AXI_MGR_RESP, mgr_hdr, 1);
      err_check(DEV);
      first_clear(HOST);
      func_probe(F_MGR_ON);
      tb_check(bad_cpl_for(DEV, 0, hdr), "no UR completion seen for the host read");
      host_err.log_event(0, ERR_CPL_STATUS, hdr, 1);
      err_check(DEV);
      err_check(HOST);

      // Software ends the containment of function 1, and the interrupt cause
      apb_write(DEV, REG_CONTAINED, 32'h1 << F_CA_ON);
      dev_err.contained[F_CA_ON] = 0;
      apb_write(DEV, REG_IRQ_STAT, 32'h2);
      dev_err.clear_irq(3'h2);
      err_check(DEV);
      func_probe(F_CA_ON);
      func_probe(F_TIMEOUT_ON);

      // A function reset ends the containment of function 5
      func_reset_start(DEV, F_MGR_ON, 4'd0, start);
      func_reset_wait(DEV, F_MGR_ON, read_time, 40000, finish);
      dev_err.func_reset(F_MGR_ON);
      cfg_write(DEV, F_MGR_ON, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
      cfg_wait(10000);
      err_check(DEV);
      func_probe(F_MGR_ON);

      // And software ends that of function 4
      apb_write(DEV, REG_CONTAINED, 32'h1 << F_TIMEOUT_ON);
      dev_err.contained[F_TIMEOUT_ON] = 0;
      func_probe(F_TIMEOUT_ON);
      apb_write(DEV, REG_CONTAINED, 32'h1 << F_XLAT_ON);
      dev_err.contained[F_XLAT_ON] = 0;
      func_probe(F_XLAT_ON);
      func_probe(F_SPARE_ON);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(60000);
  err_check(DEV);
  err_check(HOST);
  gen_stop[DEV]  = 0;
  gen_stop[HOST] = 0;
  both_sides(60, 4, 1024, 1);
  drain(60000);
  err_check(DEV);
endtask
