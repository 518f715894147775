// Throughput of the other functions while one VF is reset again and again

localparam int SHARE_WINDOW = 3000;
localparam int SHARE_DEPTH = 4;

// The reset VF is left out of the rotation from share_off_from until share_on_from
longint share_off_from = -1;
longint share_on_from = -1;

function automatic bit share_skipped(int func, int vf);
  return func == vf && share_off_from >= 0 && longint'(cycle) >= share_off_from &&
      longint'(cycle) < share_on_from;
endfunction

// A 512-byte write of func on TC 0 to a page of any host function with one free
function automatic fdl_tb_txn share_write(int func);
  fdl_tb_txn txn;
  int target;
  txn = null;
  target = traffic_rng[DEV].range(0, NUM_FUNCTIONS - 1);
  for (int i = 0; i < NUM_FUNCTIONS && txn == null; i++) begin
    txn = make_txn(DEV, 1, func, 0, 0, (target + i) % NUM_FUNCTIONS, 512, 512);
  end
  if (txn != null) txn.axi_id = AXI_ID_W'(func % 16);
  return txn;
endfunction

// The held read of the reset VF, issued by share_writes from share_read_at on
longint share_read_at = -1;
fdl_tb_txn share_read;

// A read of func whose completion the host never sends, so it ends in SLVERR by its
// completion timeout or by the reset of func
function automatic fdl_tb_txn share_held_read(int func);
  fdl_tb_txn read;
  read = make_txn(DEV, 0, func, 0, 0, 0, 256, 256);
  if (read == null) return null;
  read.axi_id = AXI_ID_W'(func % 16);
  read.expect_slverr = 1;
  u_host_mem.held_reads.push_back('{read.addr & ~64'hFFF, (read.addr & ~64'hFFF) + 4096,
                                    AXI_RESP_OKAY});
  ref_model.register(read);
  ref_model.pages[read.addr>>12].retired = 1;
  u_dev_dma.push(read);
  return read;
endfunction

// Writes of every function in turn, kept SHARE_DEPTH ahead of s_axi on AW and W so that
// AWVALID and WVALID stay high. This task draws every page and random value of the test,
// and it samples the handshakes at the clock edge, so that both simulators draw the same
// ones whatever order they wake the agent, the test and this task in.
task automatic share_writes(int vf);
  int func;
  int aw_left;
  int w_left;
  func = 0;
  aw_left = 0;
  w_left = 0;
  while (!gen_stop[DEV]) begin
    if (s_axi_dev.awvalid && s_axi_dev.awready) aw_left--;
    if (s_axi_dev.wvalid && s_axi_dev.wready && s_axi_dev.wlast) w_left--;
    if (share_read_at >= 0 && longint'(cycle) >= share_read_at) begin
      share_read = share_held_read(vf);
      if (share_read == null) fail_now("no free page for the held read");
      share_read_at = -1;
    end
    while (aw_left < SHARE_DEPTH || w_left < SHARE_DEPTH) begin
      fdl_tb_txn txn;
      if (share_skipped(func, vf)) func = (func + 1) % NUM_FUNCTIONS;
      txn = share_write(func);
      if (txn == null) break;
      ref_model.register(txn);
      u_dev_dma.push(txn);
      aw_left++;
      w_left++;
      func = (func + 1) % NUM_FUNCTIONS;
    end
    @(posedge clk);
  end
endtask

// Asks share_writes for a held read at the next clock edge
task automatic share_issue_read();
  share_read = null;
  share_read_at = longint'(cycle) + 1;
  repeat (2) @(posedge clk);
  if (share_read == null) fail_now("the held read was not issued");
endtask

// MWr bytes of each function sent by the dev in [from, from + SHARE_WINDOW)
function automatic void share_add_bytes(longint from, ref longint bytes[NUM_FUNCTIONS]);
  foreach (link_mon[DEV].write_cycles[i]) begin
    longint sent;
    tlp_hdr_t hdr;
    sent = longint'(link_mon[DEV].write_cycles[i]);
    if (sent < from || sent >= from + longint'(SHARE_WINDOW)) continue;
    hdr = link_mon[DEV].write_headers[i];
    bytes[int'(req_function(hdr.req_id))] += 4 * longint'(hdr.len_dw);
  end
endfunction

// Every function streams 512-byte writes in turn while VF 33, with a read held in host
// memory, is reset twelve times. Each function's bytes on the link are summed over the
// windows before the resets and over those that start with them, and every other
// function must keep 90% of its earlier bytes. A single window moves by a few writes
// without any reset, which is why the windows are summed.
task automatic test_func_reset_share();
  localparam int VF = 33;
  localparam logic [3:0] CODE = 4'd2;
  localparam int RESETS = 12;
  localparam int WARMUP = 1500;
  localparam int SETTLE = 1000;
  longint before_from[$];
  longint during_from[$];
  longint durations[$];
  longint bytes_before[NUM_FUNCTIONS];
  longint bytes_during[NUM_FUNCTIONS];
  longint start;
  longint finish;
  longint total_before;
  longint total_during;
  longint longest;
  int bound;
  int read_time;
  int late;
  int slowed;
  int worst_func;
  real worst;
  bound = (1 << (10 + int'(CODE))) + 512;
  // Without backpressure only the link timing varies the figure, so the seed draws it
  u_phy.latency = rng.range(56, 72);
  $display("PHY latency %0d cycles each way", u_phy.latency);
  bring_up(64);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(CODE));
  cfg_wait(10000);
  set_backpressure(0, 2);
  apb_read_time(DEV, read_time);
  link_mon[DEV].keep_writes = 1;

  fork
    share_writes(VF);
    begin
      share_issue_read();
      wait_cycles(WARMUP);
      for (int r = 0; r < RESETS; r++) begin
        // VF back in service
        if (r > 0) begin
          cfg_write(DEV, VF, fdl_tb_cfg_model::REG_COMMAND, 32'h6);
          cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'(CODE));
          cfg_wait(10000);
          share_issue_read();
          share_on_from = longint'(cycle) + 1;
          wait_cycles(SETTLE);
        end
        tb_check(share_read.far_ar_seen, {"the held read never reached the host memory: ",
                                          share_read.describe()});

        // Window before the reset
        before_from.push_back(longint'(cycle));
        u_dev_dma.measuring = 1;
        wait_cycles(SHARE_WINDOW);

        // Window from the first cycle of the reset, when the VF leaves the rotation
        func_reset_start(DEV, VF, CODE, start);
        share_on_from = longint'(64'h7FFF_FFFF_FFFF_FFFF);
        share_off_from = (start > longint'(cycle)) ? start : longint'(cycle) + 1;
        during_from.push_back(start);
        fork
          wait (longint'(cycle) >= start + longint'(SHARE_WINDOW));
          func_reset_wait(DEV, VF, read_time, 2 * bound, finish);
        join
        u_dev_dma.measuring = 0;
        if (finish < 0) fail_now($sformatf("reset %0d of VF %0d did not end in %0d cycles", r, VF,
                                           2 * bound));
        durations.push_back(finish - start);
        $display("cycle %0d: reset %0d of VF %0d took %0d cycles", cycle, r, VF, finish - start);
      end
      gen_stop[DEV] = 1;
    end
  join
  drain(80000);

  // Resets within the bound
  late = 0;
  longest = 0;
  foreach (durations[i]) begin
    if (durations[i] > longest) longest = durations[i];
    if (durations[i] > longint'(bound)) late++;
  end
  $display("MEASURED func_reset_share: longest of %0d resets %0d cycles (bound %0d, APB read time %0d subtracted)",
           RESETS, longest, bound, read_time);
  tb_check(late == 0, $sformatf("%0d of %0d resets of VF %0d took longer than %0d cycles", late,
                                RESETS, VF, bound));

  // Write offers on every cycle of the windows
  $display("dev s_axi offered AW on %0d and W on %0d of %0d cycles", u_dev_dma.aw_offered,
           u_dev_dma.w_offered, u_dev_dma.measured_cycles);
  tb_check(u_dev_dma.aw_offered == u_dev_dma.measured_cycles &&
               u_dev_dma.w_offered == u_dev_dma.measured_cycles,
           "the test did not offer a write on every cycle");

  // Bytes before against bytes during
  foreach (bytes_before[f]) begin
    bytes_before[f] = 0;
    bytes_during[f] = 0;
  end
  foreach (before_from[i]) share_add_bytes(before_from[i], bytes_before);
  foreach (during_from[i]) share_add_bytes(during_from[i], bytes_during);
  worst = 2.0;
  worst_func = -1;
  slowed = 0;
  total_before = 0;
  total_during = 0;
  for (int f = 0; f < NUM_FUNCTIONS; f++) begin
    real ratio;
    if (f == VF) continue;
    ratio = (bytes_before[f] == 0) ? 0.0 : real'(bytes_during[f]) / real'(bytes_before[f]);
    total_before += bytes_before[f];
    total_during += bytes_during[f];
    $display("function %0d: %0d bytes before, %0d during, ratio %0.3f", f, bytes_before[f],
             bytes_during[f], ratio);
    if (ratio < worst) begin
      worst = ratio;
      worst_func = f;
    end
    if (ratio < 0.9) slowed++;
  end
  $display("VF %0d: %0d bytes before, %0d during", VF, bytes_before[VF], bytes_during[VF]);
  $display("MEASURED func_reset_share: lowest throughput ratio %0.3f (function %0d), all 63 %0.3f",
           worst, worst_func, real'(total_during) / real'(total_before));
  tb_check(slowed == 0, $sformatf(
           "%0d functions moved less than 90%% of their earlier bytes during the resets", slowed));
endtask
