// DMA reads whose tags wait for their translation

// A read of VF 2 (completion timeout code 0, 1,024 cycles) whose translation is
// held for 800 cycles and whose data the host then holds for 600 more. Its tag
// was taken at acceptance, but its timeout runs from the cycle its request was
// sent, so it must end with its data.
task automatic test_ats_read_timeout_from_send();
  localparam int VF = 2;
  fdl_tb_txn slow;
  longint accepted;
  longint answered;
  ats_bring_up(4, 4);
  cfg_write(DEV, VF, fdl_tb_cfg_model::REG_DEVCTL, 32'h0);
  cfg_wait(10000);

  slow = xlat_txn(0, VF, 256, 12);
  slow.axi_id = AXI_ID_W'(3);
  ats_host.hold_page[page_key(slow)] = 1;
  u_host_mem.held_reads.push_back('{slow.addr & ~64'hFFF, (slow.addr & ~64'hFFF) + 4096,
                                   AXI_RESP_OKAY});
  issue(slow);
  wait_requests(slow, 1, 4000);
  accepted = longint'(cycle);
  wait_cycles(800);
  ats_host.hold_page.delete(page_key(slow));
  wait_for_memory_read(slow);
  wait_cycles(600);
  u_host_mem.release_reads(slow.addr);
  while (!slow.resp_done && longint'(cycle) - accepted < 6000) @(posedge clk);
  answered = longint'(cycle);
  $display("MEASURED ats_read_timeout_from_send: read answered %0d cycles after its lookup",
           answered - accepted);
  tb_check(answered - accepted > 1536, "the read was answered before its tag was held long");
  tb_check(slow.resp_done && slow.slverr_beats == 0, {
           "a read timed out that was sent less than its timeout before its data: ",
           slow.describe()});
  drain(20000);
  ats_finish(20000);
endtask
