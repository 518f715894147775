// Efficiency of one function alone, measured like the random mix of top_efficiency

// Measures one direction from warm-up to the end of the window, then stops the traffic
task automatic perf_window(int side, int warmup, int window);
  wait_cycles(warmup);
  link_mon[side].start_window();
  wait_cycles(window);
  link_mon[side].measuring = 0;
  gen_stop[DEV] = 1;
  gen_stop[HOST] = 1;
endtask

function automatic void perf_report(int side, string what, bit checked);
  real measured;
  measured = link_mon[side].efficiency();
  $display("%s", link_mon[side].filler_summary());
  $display("MEASURED %s efficiency %s->%s: %0.2f%% of TLP space over %0d slots (%0d NOP flits)",
           what, side_name(side), side_name(1 - side), 100.0 * measured,
           link_mon[side].window_slots, link_mon[side].window_nop);
  if (checked) begin
    tb_check(
        measured >= 0.97, $sformatf(
        "%s %s TLP-space efficiency %0.2f%% below 97%%", side_name(side), what, 100.0 * measured));
  end
endfunction

// Function 0 offers a 64-byte write every cycle on one VC, all strict, with no
// backpressure. The port must take a write on 97% of the window's cycles, and every
// write must reach the host memory, which the reference model checks at the drain.
task automatic test_single_write();
  real taken;
  bring_up(1);
  set_backpressure(0, 2);
  write_percent = 100;
  relaxed_percent = 0;
  tc_max = 0;
  max_outstanding[DEV] = 256;
  fork
    traffic(DEV, 100000, 64, 64, 64);
    begin
      wait_cycles(3000);
      link_mon[DEV].start_window();
      u_dev_dma.measuring = 1;
      wait_cycles(8000);
      u_dev_dma.measuring = 0;
      link_mon[DEV].measuring = 0;
      gen_stop[DEV] = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(60000);

  taken = real'(u_dev_dma.w_taken < u_dev_dma.aw_taken ? u_dev_dma.w_taken : u_dev_dma.aw_taken) /
      real'(u_dev_dma.measured_cycles);
  $display("dev s_axi offered AW on %0d and W on %0d of %0d cycles, took %0d AW and %0d W",
           u_dev_dma.aw_offered, u_dev_dma.w_offered, u_dev_dma.measured_cycles,
           u_dev_dma.aw_taken, u_dev_dma.w_taken);
  $display("MEASURED 64-byte writes taken on %0.2f%% of cycles (%0.2f%% of TLP space)",
           100.0 * taken, 100.0 * link_mon[DEV].efficiency());
  tb_check(u_dev_dma.w_offered >= u_dev_dma.measured_cycles - 1,
           "the test did not offer a write on every cycle");
  tb_check(taken >= 0.97, $sformatf("s_axi took a 64-byte write on %0.2f%% of cycles, below 97%%",
                                    100.0 * taken));
endtask

// Function 0 reads 64 to 512 bytes on one VC. The completions fill the host's direction,
// which is the one checked; the read requests alone cannot fill the dev direction.
task automatic test_single_read();
  bring_up(1);
  set_backpressure(0, 2);
  write_percent = 0;
  tc_max = 0;
  max_outstanding[DEV] = 256;
  link_mon[DEV].filler_check = 1;
  link_mon[HOST].filler_check = 1;
  fork
    traffic(DEV, 100000, 64, 512, 4);
    begin
      wait_cycles(3000);
      link_mon[DEV].start_window();
      perf_window(HOST, 0, 8000);
      link_mon[DEV].measuring = 0;
    end
  join
  drain(60000);
  perf_report(DEV, "read request", 0);
  perf_report(HOST, "read completion", 1);
endtask
