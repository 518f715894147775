// Function reset, partition and link down tests of the top level

localparam logic [15:0] REG_PART_SHARED = 16'h0020;
localparam logic [15:0] REG_PART_COMMIT = 16'h0038;
localparam logic [15:0] REG_FUNC_RESET0 = 16'h0110;

// Available credits as advertised by receiver, against its partition registers
task automatic expect_partition(int receiver, int timeout);
  logic [31:0] part[5];
  int expected[NUM_CU_SEL];
  int waited;
  bit same;
  for (int r = 0; r < 5; r++) apb_read(receiver, REG_PART_SHARED + 16'(4 * r), part[r]);
  for (int r = 0; r < 4; r++) begin
    expected[2*r] = int'(part[r+1][8:0]);
    expected[2*r+1] = int'(part[r+1][24:16]);
  end
  expected[CU_SH_HDR] = int'(part[0][8:0]);
  expected[CU_SH_DATA] = int'(part[0][24:16]);
  waited = 0;
  do begin
    same = 1;
    for (int sel = 0; sel < NUM_CU_SEL; sel++)
    if (link_mon[1-receiver].available(sel) != expected[sel]) same = 0;
    if (!same) wait_cycles(16);
    waited += 16;
  end while (!same && waited < timeout);
  for (int sel = 0; sel < NUM_CU_SEL; sel++) begin
    tb_check(link_mon[1-receiver].available(sel) == expected[sel], $sformatf(
             "%s advertises %0d credits of counter %0d when idle, its partition holds %0d",
             side_name(receiver), link_mon[1-receiver].available(sel), sel, expected[sel]));
  end
endtask

// Core cycles from the start of an APB read to its completion
task automatic apb_read_time(int side, output int cycles);
  logic [31:0] value;
  longint begun;
  begun = longint'(cycle);
  apb_read(side, REG_FUNC_RESET0, value);
  cycles = int'(longint'(cycle) - begun);
endtask

task automatic wait_for_memory_read(fdl_tb_txn read);
  int waited;
  waited = 0;
  while (!read.far_ar_seen) begin
    @(posedge clk);
    waited++;
    if (waited > 20000) fail_now({"read never reached the far memory: ", read.describe()});
  end
  $display("cycle %0d: read at the far memory: %s", cycle, read.describe());
endtask

// Starts a reset of func on side and returns the cycle it reached the far PHY port
task automatic func_reset_start(int side, int func, logic [3:0] code, output longint start);
  longint sent_before;
  sent_before = link_mon[1-side].last_cfg_write;
  ref_model.func_disrupt(side, func);
  cfg_write(side, func, fdl_tb_cfg_model::REG_DEVCTL, 32'h8000 | 32'(code));
  while (link_mon[1-side].last_cfg_write == sent_before) begin
    @(posedge clk);
    if (u_dev_msg.pending() == 0 && u_host_msg.pending() == 0)
      fail_now("the configuration write was answered but never seen on the link");
  end
  start = longint'(link_mon[1-side].last_cfg_write) + longint'(u_phy.latency);
endtask

// Polls the function's reset bit until it clears; the end is the completion of the
// read that saw it clear, less the measured read time
task automatic func_reset_wait(int side, int func, int read_time, int timeout, output longint finish);
  logic [31:0] value;
  longint begun;
  begun = longint'(cycle);
  finish = -1;
  do begin
    apb_read(side, REG_FUNC_RESET0 + 16'(4 * (func / 32)), value);
  end while (!value[func%32] && longint'(cycle) - begun < 3000);
  tb_check(value[func%32], "the function was never seen in reset");
  while (longint'(cycle) - begun < longint'(timeout)) begin
    apb_read(side, REG_FUNC_RESET0 + 16'(4 * (func / 32)), value);
    if (!value[func%32]) begin
      finish = longint'(cycle) - longint'(read_time);
      break;
    end
  end
  cfg_wait(20000);
  ref_model.cfg[side].reset_function(func);
  ref_model.unsure[side][func] = 0;
endtask

// Bytes moved by func of the device in a window: its own DMA and host requests to it
function automatic longint func_bytes(int func, longint from, longint to);
  longint total;
  total = 0;
  foreach (ref_model.all_txns[i]) begin
    fdl_tb_txn txn;
    txn = ref_model.all_txns[i];
    if (!txn.resp_done || txn.resp != AXI_RESP_OKAY || txn.slverr_beats != 0) continue;
    if (txn.t_resp < from || txn.t_resp >= to) continue;
    if ((txn.side == DEV && txn.func == func) || (txn.side == HOST && txn.target_func == func))
      total += longint'(txn.nbytes);
  end
  return total;
endfunction

// Requests from every function in turn, so that each gets an equal share
task automatic rotate_traffic(int side, int size);
  fdl_tb_txn txn;
  for (int i = 0; !gen_stop[side]; i++) begin
    int func;
    func = (i / 2) % active_funcs;
    txn = (side == DEV) ? make_txn(DEV, i % 2 == 1, func, 0, 0, func, size, 4) :
        make_txn(HOST, i % 2 == 1, 0, 0, 0, func, size, 4);
    if (txn == null) begin
      @(posedge clk);
      continue;
    end
    txn.axi_id = AXI_ID_W'(i % 15);
    issue(txn);
  end
endtask

// Reset of one VF while the other 63 run full traffic both ways. A read of the VF
// is held in host memory, so the reset runs up to its completion timeout.
task automatic test_func_reset_target();
  localparam int VF = 37;
  localparam logic [3:0] CODE = 4'd3;
  fdl_tb_txn held;
  longint start;
  longint finish;
  int bound;
  int read_time;
  real worst;
  real control;
  int worst_func;
  longint total_earlier;
  longint total_during;
  int slowed;
  bring_up(64);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(CODE));
  cfg_wait(10000);
  set_backpressure(0, 2);
  max_outstanding[DEV]  = 256;
  max_outstanding[HOST] = 256;
  apb_read_time(DEV, read_time);
  fork
    rotate_traffic(DEV, 256);
    rotate_traffic(HOST, 256);
    begin
      wait_cycles(18000);
      held = make_txn(DEV, 0, VF, 0, 0, 0, 256, 256);
      held.axi_id = AXI_ID_W'(15);
      u_host_mem.held_reads.push_back('{held.addr & ~64'hFFF, (held.addr & ~64'hFFF) + 4096,
                                       AXI_RESP_OKAY});
      // Pushed past the outstanding limit, which the traffic threads keep full
      ref_model.register(held);
      u_dev_dma.push(held);
      wait_for_memory_read(held);
      func_reset_start(DEV, VF, CODE, start);
      $display("cycle %0d: reset of VF %0d started at %0d", cycle, VF, start);
      func_reset_wait(DEV, VF, read_time, 40000, finish);
      bound = (1 << (10 + CODE)) + 512;
      $display("MEASURED func_reset_target: reset %0d cycles (bound %0d, APB read time %0d subtracted)",
               finish - start, bound, read_time);
      tb_check(finish >= 0 && finish - start <= longint'(bound), $sformatf(
               "VF reset took %0d cycles, bound %0d", finish - start, bound));
      if (finish < start) finish = start + 1;
      wait_cycles(int'(finish - start) + 200);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  u_host_mem.release_reads(held.addr);
  drain(80000);

  // Two equal windows before the reset show how much the figure varies without one
  control = 2.0;
  for (int f = 0; f < 64; f++) begin
    longint first;
    longint second;
    if (f == VF) continue;
    first  = func_bytes(f, 3 * start - 2 * finish, 2 * start - finish);
    second = func_bytes(f, 2 * start - finish, start);
    if (first > 0 && real'(second) / real'(first) < control) control = real'(second) / real'(first);
  end
  $display("MEASURED func_reset_target: lowest ratio of two equal windows before the reset %0.3f",
           control);

  // Equal windows before and during the reset
  worst = 2.0;
  worst_func = -1;
  total_earlier = 0;
  total_during = 0;
  slowed = 0;
  for (int f = 0; f < 64; f++) begin
    longint earlier;
    longint during;
    real ratio;
    if (f == VF) continue;
    earlier = func_bytes(f, 2 * start - finish, start);
    during = func_bytes(f, start, finish);
    ratio  = (earlier == 0) ? 0.0 : real'(during) / real'(earlier);
    total_earlier += earlier;
    total_during += during;
    $display("function %0d: %0d bytes before, %0d during, ratio %0.3f", f, earlier, during, ratio);
    if (ratio < worst) begin
      worst = ratio;
      worst_func = f;
    end
    if (ratio < 0.9) slowed++;
  end
  $display("MEASURED func_reset_target: lowest throughput ratio %0.3f (function %0d), all 63 %0.3f",
           worst, worst_func, real'(total_during) / real'(total_earlier));
  tb_check(slowed == 0, $sformatf(
           "%0d functions moved less than 90%% of their earlier bytes during the reset", slowed));
endtask

task automatic write_burst(int side, int func, int tc, int target_func, int count);
  fdl_tb_txn txn;
  for (int i = 0; i < count && !gen_stop[side]; i++) begin
    txn = make_txn(side, 1, func, tc, 0, target_func, 512, 4);
    if (txn == null) @(posedge clk);
    else issue(txn);
  end
endtask

// A VF with borrowed shared credits both ways is reset; the pools come back whole
task automatic test_func_reset_shared();
  localparam int VF = 3;
  longint start;
  longint finish;
  int read_time;
  bring_up(4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  apb_read_time(DEV, read_time);
  u_host_mem.stall_writes = 1;
  u_dev_mem.stall_writes = 1;
  write_percent = 100;
  fork
    write_burst(DEV, VF, 0, 0, 120);
    write_burst(HOST, 1, 4, VF, 120);
    begin
      wait_cycles(3000);
      tb_check(link_mon[DEV].shared_used && link_mon[HOST].shared_used,
               "the VF did not borrow from both shared pools");
      func_reset_start(DEV, VF, 4'd0, start);
      func_reset_wait(DEV, VF, read_time, 40000, finish);
      $display("MEASURED func_reset_shared: reset %0d cycles (bound %0d)", finish - start,
               1024 + 512);
      tb_check(finish >= 0 && finish - start <= 1024 + 512, $sformatf(
               "VF reset with borrowed credits took %0d cycles, bound %0d", finish - start,
               1024 + 512));
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
      u_host_mem.stall_writes = 0;
      u_dev_mem.stall_writes = 0;
    end
  join
  drain(60000);
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
  gen_stop[DEV] = 0;
  gen_stop[HOST] = 0;
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(10000);
  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask

// Link down with requests at every stage, a full receive buffer and WREADY low
task automatic link_down_test(int how);
  longint down_at;
  int drops;
  int advertised;
  fdl_tb_txn open_requests[$];
  bring_up(4);
  u_host_mem.stall_w = 1;
  max_outstanding[DEV] = 64;
  fork
    both_sides(300, 4, 1024, 1);
    begin
      wait_cycles(2500);
      ref_model.disrupt();
      drops = u_phy.link_drops;
      if (how == 0) u_phy.link_request = 0;
      if (how == 2) apb_write(DEV, REG_CTRL, 32'h2);
      if (how == 1) begin
        apb_write(DEV, REG_CTRL, 32'h1);
        apb_write(HOST, REG_CTRL, 32'h1);
      end else begin
        while (u_phy.link_drops == drops) @(posedge clk);
      end
      down_at = longint'(cycle);
      ref_model.link_up[DEV]  = 0;
      ref_model.link_up[HOST] = 0;
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
      wait_cycles(200);
      if (how == 0) u_phy.link_request = 1;
      // The PHY stays up under a software link down, so the monitors are told
      // that a new session starts
      if (how == 1) begin
        u_phy.drop_all();
        apb_write(DEV, REG_CTRL, 32'h0);
        apb_write(HOST, REG_CTRL, 32'h0);
      end
    end
  join

  // The tracker sweep fails what the link down left open within 515 cycles
  wait_cycles(int'(down_at + 1024 - longint'(cycle)));
  expect_answered(down_at, open_requests);

  // The first advertisement leaves out what the held writes occupy
  wait_link_up(20000);
  advertised = 0;
  for (int sel = 1; sel < NUM_CU_SEL; sel += 2) advertised += link_mon[DEV].available(sel);
  $display("MEASURED link_down: host advertised %0d data lines with %0d write bursts held",
           advertised, u_host_mem.write_bursts.size());
  if (u_host_mem.write_bursts.size() > 0)
    tb_check(advertised < 256, $sformatf(
             "host advertised %0d lines while old writes hold its buffer", advertised));
  ref_model.disrupted = 0;
  gen_stop[DEV] = 0;
  gen_stop[HOST] = 0;
  fork
    both_sides(100, 4, 1024, 1);
    begin
      wait_cycles(500);
      u_host_mem.stall_w = 0;
    end
  join
  drain(80000);
  report_open(open_requests, down_at);
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
endtask

task automatic test_link_down_phy();
  link_down_test(0);
endtask

task automatic test_link_down_software();
  link_down_test(1);
endtask

task automatic test_link_down_retrain();
  link_down_test(2);
endtask

// Shared lines move to posted VC0 while the host buffer is full behind a stalled manager
task automatic test_partition_full();
  int consumed;
  bring_up(4);
  u_host_mem.stall_writes = 1;
  u_host_mem.stall_reads = 1;
  write_percent = 100;
  max_outstanding[DEV] = 64;
  fork
    traffic(DEV, 200, 256, 512, 4);
    begin
      wait_cycles(3000);
      tb_check(link_mon[DEV].shared_used && link_mon[DEV].dedicated_exhausted,
               "the host buffer did not fill");
      apb_write(HOST, REG_PART_SHARED, 32'h0020_0060);
      apb_write(HOST, REG_PART_SHARED + 16'h4, 32'h0080_0070);
      apb_write(HOST, REG_PART_COMMIT, 32'h1);
      wait_cycles(3000);

      // Nothing has left the host buffer, so the device has sent at most 256 lines
      consumed = 0;
      for (int sel = 1; sel < NUM_CU_SEL; sel += 2) consumed += link_mon[DEV].consumed[sel];
      $display("MEASURED partition_full: %0d lines sent into the stalled host buffer", consumed);
      tb_check(consumed <= 256, $sformatf("%0d lines sent into a 256-line buffer", consumed));
      u_host_mem.stall_writes = 0;
      u_host_mem.stall_reads  = 0;
    end
  join
  drain(60000);
  wait_cycles(1000);
  expect_partition(HOST, 6000);
endtask

// An idle class shrinks while the others run, and the shared pool grows by its space
task automatic test_partition_idle_shrink();
  bring_up(4);
  tc_max = 3;
  fork
    both_sides(200, 4, 1024, 1);
    begin
      wait_cycles(1500);
      apb_write(HOST, REG_PART_SHARED, 32'h00D0_00E0);
      apb_write(HOST, REG_PART_SHARED + 16'hC, 32'h0008_0010);
      apb_write(HOST, REG_PART_COMMIT, 32'h1);
    end
  join
  drain(60000);
  wait_cycles(1000);
  expect_partition(HOST, 6000);
endtask

// A read of a VF is held in host memory until it has failed, by its completion
// timeout or by a reset of the VF, and its tag has gone to a new read of the VF
task automatic late_completion_test(bit by_reset);
  localparam int VF = 2;
  fdl_tb_txn old_read;
  longint start;
  longint finish;
  int read_time;
  int tag;
  int uses;
  int waited;
  bit reused;
  logic [31:0] status;
  logic [31:0] global_status;
  bring_up(4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  apb_read_time(DEV, read_time);

  old_read = make_txn(DEV, 0, VF, 0, 0, 0, 256, 256);
  old_read.axi_id = AXI_ID_W'(15);
  old_read.expect_slverr = !by_reset;
  u_host_mem.held_reads.push_back('{old_read.addr & ~64'hFFF, (old_read.addr & ~64'hFFF) + 4096,
                                   AXI_RESP_OKAY});
  issue(old_read);
  ref_model.pages[old_read.addr>>12].retired = 1;
  wait_for_memory_read(old_read);
  tag  = link_mon[DEV].tag_of_addr[old_read.addr];
  uses = link_mon[DEV].tag_uses[tag];
  $display("held read of VF %0d has tag %0d", VF, tag);
  if (by_reset) begin
    func_reset_start(DEV, VF, 4'd0, start);
    func_reset_wait(DEV, VF, read_time, 40000, finish);
    $display("MEASURED late_completion: reset %0d cycles (bound %0d)", finish - start, 1024 + 512);
    tb_check(finish >= 0 && finish - start <= 1024 + 512, $sformatf(
             "VF reset with a held completion took %0d cycles, bound %0d", finish - start,
             1024 + 512));
    cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
    cfg_wait(10000);
  end
  waited = 0;
  while (!old_read.resp_done && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  tb_check(old_read.resp_done && old_read.slverr_beats == old_read.beats,
           "the held read did not fail on every beat");

  // New reads of the VF until one goes out with the old tag, then the old completion.
  // A tag orphaned by the reset may wait for the timeout of the reset value (code 6),
  // so a second round of reads starts once that much time has passed.
  probe_for_tag(VF, tag, uses, 1000, reused);
  if (!reused) begin
    wait_cycles(int'(old_read.t_addr + (1 << 16) + 1024 - longint'(cycle)));
    probe_for_tag(VF, tag, uses, 1500, reused);
  end
  $display("MEASURED late_completion: tag %0d %s %0d cycles after the held read was sent", tag,
           reused ? "reused" : "still not reused", longint'(cycle) - old_read.t_addr);
  tb_check(reused, $sformatf("tag %0d was never given to a new read", tag));
  u_host_mem.release_reads(old_read.addr);
  drain(40000);
  apb_read(DEV, REG_FUNC_ERR + 16'(4 * VF), status);
  apb_read(DEV, 16'h0048, global_status);
  tb_check(status[5'(ERR_UNEXPECTED_CPL)] || global_status[5'(ERR_UNEXPECTED_CPL)],
           "the late completion was not logged as unexpected");
  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask

task automatic probe_for_tag(int func, int tag, int uses, int count, output bit reused);
  fdl_tb_txn probe;
  int waited;
  reused = 0;
  for (int i = 0; i < count && !reused; i++) begin
    probe = make_txn(DEV, 0, func, 0, 0, 0, 256, 256);
    if (probe != null) begin
      probe.axi_id = AXI_ID_W'(i % 15);
      issue(probe);
    end
    @(posedge clk);
    reused = link_mon[DEV].tag_uses[tag] > uses;
  end
  waited = 0;
  while (!reused && waited < 2000) begin
    @(posedge clk);
    waited++;
    reused = link_mon[DEV].tag_uses[tag] > uses;
  end
endtask

task automatic test_late_cpl_timeout();
  late_completion_test(0);
endtask

task automatic test_late_cpl_reset();
  late_completion_test(1);
endtask

// A completion that comes back after its read timed out, before the tag is used again.
// The read is no longer outstanding, so the completion must be dropped and logged.
task automatic test_late_cpl_early();
  localparam int VF = 2;
  fdl_tb_txn old_read;
  int waited;
  logic [31:0] status;
  logic [31:0] global_status;
  bring_up(4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);

  old_read = make_txn(DEV, 0, VF, 0, 0, 0, 256, 256);
  old_read.axi_id = AXI_ID_W'(15);
  old_read.expect_slverr = 1;
  u_host_mem.held_reads.push_back('{old_read.addr & ~64'hFFF, (old_read.addr & ~64'hFFF) + 4096,
                                   AXI_RESP_OKAY});
  issue(old_read);
  ref_model.pages[old_read.addr>>12].retired = 1;
  wait_for_memory_read(old_read);
  $display("held read of VF %0d has tag %0d", VF, link_mon[DEV].tag_of_addr[old_read.addr]);

  waited = 0;
  while (!old_read.resp_done && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  tb_check(old_read.resp_done && old_read.slverr_beats == old_read.beats,
           "the held read did not fail on every beat");

  // Completion released 2,000 cycles after the timeout answer
  wait_cycles(2000);
  $display("cycle %0d: late completion released", cycle);
  u_host_mem.release_reads(old_read.addr);
  drain(40000);
  wait_cycles(200);
  apb_read(DEV, REG_FUNC_ERR + 16'(4 * VF), status);
  apb_read(DEV, 16'h0048, global_status);
  tb_check(status[5'(ERR_UNEXPECTED_CPL)] || global_status[5'(ERR_UNEXPECTED_CPL)],
           "the completion after the timeout was not logged as unexpected");
  both_sides(60, 4, 1024, 1);
  drain(40000);
endtask

// Host requests to the device's first funcs functions only
task automatic host_to_funcs(int count, int funcs);
  fdl_tb_txn txn;
  for (int i = 0; i < count; i++) begin
    txn = make_txn(HOST, rng.chance(write_percent), 0, rng.range(0, tc_max), 0,
                   rng.range(0, funcs - 1), rng.range(4, 1024), 1);
    if (txn == null) @(posedge clk);
    else issue(txn);
  end
endtask

// VF count lowered and raised and VF enable cleared, each under traffic. Requests of a
// function whose configuration is changing may go either way until the change is applied.
task automatic vf_settle(int first, int last, bit begin_change);
  for (int f = first; f <= last; f++) begin
    if (begin_change) ref_model.func_disrupt(DEV, f);
    else ref_model.unsure[DEV][f] = 0;
  end
endtask

task automatic test_vf_count();
  bring_up(8);

  // Count lowered from 7 to 4 while the host uses the device's first five functions
  fork
    traffic(DEV, 200, 4, 1024, 1);
    host_to_funcs(200, 5);
    begin
      wait_cycles(1000);
      vf_settle(5, 7, 1);
      cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF, 32'd4);
      cfg_wait(20000);
      wait_cycles(2000);
      vf_settle(5, 7, 0);
      cfg_read(DEV, 4, fdl_tb_cfg_model::REG_ID);
      cfg_read(DEV, 5, fdl_tb_cfg_model::REG_ID);
      cfg_read(DEV, 7, fdl_tb_cfg_model::REG_COMMAND);
      cfg_read(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF);
      cfg_wait(20000);
    end
  join
  drain(60000);

  // Raised back to 7, the VFs return at their reset values
  fork
    traffic(DEV, 200, 4, 1024, 1);
    host_to_funcs(200, 5);
    begin
      wait_cycles(1000);
      vf_settle(5, 7, 1);
      cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_NUMVF, 32'd7);
      cfg_wait(20000);
      for (int f = 5; f < 8; f++) begin
        cfg_read(DEV, f, fdl_tb_cfg_model::REG_COMMAND);
        cfg_read(DEV, f, fdl_tb_cfg_model::REG_DEVCTL);
      end
      cfg_wait(20000);
      for (int f = 5; f < 8; f++) cfg_write(DEV, f, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
      cfg_wait(20000);
      wait_cycles(500);
      vf_settle(5, 7, 0);
    end
  join
  drain(60000);

  // VF enable cleared while the host uses the PF only, then set again
  fork
    traffic(DEV, 200, 4, 1024, 1);
    host_to_funcs(200, 1);
    begin
      wait_cycles(1000);
      vf_settle(1, 7, 1);
      cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_CTL, 32'd0);
      cfg_wait(20000);
      wait_cycles(2000);
      vf_settle(1, 7, 0);
      cfg_read(DEV, 1, fdl_tb_cfg_model::REG_ID);
      cfg_read(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_CTL);
      cfg_wait(20000);
      vf_settle(1, 7, 1);
      cfg_write(DEV, 0, fdl_tb_cfg_model::REG_SRIOV_CTL, 32'd1);
      cfg_wait(20000);
      for (int f = 1; f < 8; f++) cfg_write(DEV, f, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
      cfg_wait(20000);
      wait_cycles(500);
      vf_settle(1, 7, 0);
    end
  join
  drain(60000);
  both_sides(100, 4, 1024, 1);
  drain(60000);
endtask

// Core reset of one side in mid-traffic, then an APB read and a request on
// every other port offered in the first cycle after it
task automatic reset_first_cycle_test(int side);
  fdl_tb_cfg_req request;
  bring_up(4);
  fork
    both_sides(150, 4, 1024, 1);
    begin
      wait_cycles(1500);
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
      core_reset_begin(side);
      wait_cycles(20);
      core_reset_release(side, request);
    end
  join
  cfg_wait(20000);
  $display("message port request after the reset completed with status %0d", request.status);
  wait_link_up(20000);
  wait_cycles(500);
  ref_model.disrupted = 0;
  configure(side, 4);
  gen_stop[DEV]  = 0;
  gen_stop[HOST] = 0;
  both_sides(100, 4, 1024, 1);
  drain(60000);
endtask

task automatic test_reset_first_cycle_dev();
  reset_first_cycle_test(DEV);
endtask

task automatic test_reset_first_cycle_host();
  reset_first_cycle_test(HOST);
endtask

// Link down from the PHY while a VF reset waits for a held completion
task automatic test_link_down_func_reset();
  localparam int VF = 2;
  fdl_tb_txn held;
  longint start;
  longint finish;
  int read_time;
  int drops;
  bring_up(4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);
  apb_read_time(DEV, read_time);
  held = make_txn(DEV, 0, VF, 0, 0, 0, 256, 256);
  held.axi_id = AXI_ID_W'(15);
  u_host_mem.held_reads.push_back('{held.addr & ~64'hFFF, (held.addr & ~64'hFFF) + 4096,
                                   AXI_RESP_OKAY});
  issue(held);
  wait_for_memory_read(held);
  fork
    both_sides(200, 4, 1024, 1);
    begin
      func_reset_start(DEV, VF, 4'd0, start);
      wait_cycles(300);
      ref_model.disrupt();
      drops = u_phy.link_drops;
      u_phy.link_request = 0;
      while (u_phy.link_drops == drops) @(posedge clk);
      ref_model.link_up[DEV]  = 0;
      ref_model.link_up[HOST] = 0;
      wait_cycles(200);
      u_phy.link_request = 1;
      func_reset_wait(DEV, VF, read_time, 40000, finish);
      $display("MEASURED link_down_func_reset: reset %0d cycles (bound %0d)", finish - start,
               1024 + 512);
      tb_check(finish >= 0 && finish - start <= 1024 + 512, $sformatf(
               "VF reset across a link down took %0d cycles, bound %0d", finish - start,
               1024 + 512));
      gen_stop[DEV]  = 1;
      gen_stop[HOST] = 1;
    end
  join
  u_host_mem.release_reads(held.addr);
  wait_link_up(20000);
  wait_cycles(500);
  ref_model.disrupted = 0;
  gen_stop[DEV] = 0;
  gen_stop[HOST] = 0;
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
  cfg_wait(10000);
  both_sides(100, 4, 1024, 1);
  drain(80000);
  wait_cycles(1000);
  expect_partition(DEV, 4000);
  expect_partition(HOST, 4000);
endtask

// Link down from the PHY right after a partition commit, with the host buffer full
task automatic test_link_down_partition();
  int drops;
  bring_up(4);
  u_host_mem.stall_writes = 1;
  write_percent = 100;
  max_outstanding[DEV] = 64;
  fork
    traffic(DEV, 200, 256, 512, 4);
    begin
      wait_cycles(3000);
      apb_write(HOST, REG_PART_SHARED, 32'h0020_0060);
      apb_write(HOST, REG_PART_SHARED + 16'h4, 32'h0080_0070);
      apb_write(HOST, REG_PART_COMMIT, 32'h1);
      ref_model.disrupt();
      drops = u_phy.link_drops;
      u_phy.link_request = 0;
      while (u_phy.link_drops == drops) @(posedge clk);
      ref_model.link_up[DEV]  = 0;
      ref_model.link_up[HOST] = 0;
      gen_stop[DEV] = 1;
      wait_cycles(200);
      u_phy.link_request = 1;
    end
  join
  wait_link_up(20000);
  wait_cycles(500);
  ref_model.disrupted = 0;
  gen_stop[DEV] = 0;
  fork
    traffic(DEV, 100, 256, 512, 4);
    begin
      wait_cycles(500);
      u_host_mem.stall_writes = 0;
    end
  join
  drain(80000);
  wait_cycles(1000);
  expect_partition(HOST, 6000);
endtask

// One logged error of a known function: status words, pending vector, first-error
// log and the interrupt, then their clears
task automatic test_error_irq();
  localparam int FUNC = 2;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0040;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0044;
  localparam logic [15:0] REG_FIRST_ERR_INFO = 16'h0050;
  localparam logic [15:0] REG_ERR_PENDING0 = 16'h0118;
  fdl_tb_txn txn;
  logic [31:0] value;
  bring_up(4);
  apb_write(DEV, REG_IRQ_ENABLE, 32'h5);
  wait_cycles(20);
  tb_check(irq[DEV] === 1'b0, "interrupt high with nothing logged");

  // A FIXED burst of function 2 is refused and logged on it
  txn = make_txn(DEV, 1, FUNC, 0, 0, 0, 256, 128);
  txn.burst = 2'b00;
  issue(txn);
  drain(20000);
  wait_cycles(20);
  tb_check(irq[DEV] === 1'b1, "interrupt low after an error was logged");
  for (int f = 0; f < 64; f++) begin
    apb_expect(DEV, REG_FUNC_ERR + 16'(4 * f),
               (f == FUNC) ? (32'h1 << int'(ERR_AXI_SUB_BURST)) : 32'h0, 1'b0);
  end
  apb_expect(DEV, REG_ERR_PENDING0, 32'h1 << FUNC, 1'b0);
  apb_expect(DEV, REG_ERR_PENDING0 + 16'h4, 32'h0, 1'b0);
  apb_expect(DEV, REG_IRQ_STATUS, 32'h5, 1'b0);
  apb_read(DEV, REG_FIRST_ERR_INFO, value);
  tb_check(value[0] && value[1] && value[7:4] == 4'(ERR_AXI_SUB_BURST) && value[13:8] == 6'(FUNC),
           $sformatf("first error log %08h, function %0d code %0d expected", value, FUNC,
                     ERR_AXI_SUB_BURST));

  // Clears
  apb_write(DEV, REG_FUNC_ERR + 16'(4 * FUNC), 32'hFFFF_FFFF);
  apb_write(DEV, REG_FIRST_ERR_INFO, 32'h1);
  apb_write(DEV, REG_IRQ_STATUS, 32'h7);
  wait_cycles(20);
  tb_check(irq[DEV] === 1'b0, "interrupt still high after the causes were cleared");
  apb_expect(DEV, REG_FUNC_ERR + 16'(4 * FUNC), 32'h0, 1'b0);
  apb_expect(DEV, REG_ERR_PENDING0, 32'h0, 1'b0);
  apb_expect(DEV, REG_FIRST_ERR_INFO, 32'h0, 1'b0);
  apb_expect(DEV, REG_IRQ_STATUS, 32'h0, 1'b0);
  both_sides(60, 4, 1024, 1);
  drain(40000);
  tb_check(irq[DEV] === 1'b0 && irq[HOST] === 1'b0, "interrupt raised by error-free traffic");
endtask
