// Memory writes, reads and messages offered on msg_tx beside DMA

localparam longint unsigned MSG_HOST_PF_BASE = 64'h0000_0001_3000_0000;
localparam longint unsigned MSG_MWR_ADDR = MSG_HOST_PF_BASE + 64'h100;
localparam int MSG_DMA_WRITES = 16;
// More posted TLPs of one VC than the message port's share of the transmit queues holds
// at a time, so that each of them must have left before the last ones are taken
localparam int MSG_LATER_TLPS = 20;
localparam int MSG_MIXED_CYCLES = 6000;

fdl_tb_msg_tlp msg_items[$];
fdl_tb_rng msg_rng;

// The host's PF BAR is moved to 0x1_3000_0000, so that the MWr of the first test lands
// in host memory and its data can be checked there
task automatic msg_bring_up(int funcs);
  host_pf_base = MSG_HOST_PF_BASE;
  msg_rng = new(seed * 4 + 3);
  bring_up(funcs);
endtask

function automatic tlp_hdr_t msg_mem_header(tlp_type_e kind, int func, bit vc,
                                            longint unsigned addr, int dws);
  tlp_hdr_t hdr;
  info_mem_t mem;
  hdr = '0;
  hdr.tlp_type = kind;
  hdr.len_dw = LEN_W'(dws);
  hdr.vc = vc;
  hdr.req_id = 16'(func);
  hdr.first_be = 4'hF;
  hdr.last_be = (dws == 1) ? 4'h0 : 4'hF;
  mem = '0;
  mem.addr_dw = 62'(addr >> 2);
  mem.at = AT_UNTRANSLATED;
  hdr.info = mem;
  return hdr;
endfunction

// A write or read of func whose page the caller holds, registered with the reference
// model so that it is followed to the far memory
function automatic fdl_tb_msg_tlp msg_memory_at(bit is_write, int func, bit vc,
                                                longint unsigned addr, int dws);
  fdl_tb_txn txn;
  fdl_tb_msg_tlp item;
  logic [MSG_DATA_W-1:0] data;
  txn = new(DEV, is_write);
  txn.func = func;
  txn.tc = vc ? 4 : 0;
  txn.from_msg_port = 1;
  txn.msg_len_dw = dws;
  data = '0;
  if (is_write) begin
    txn.set_write_range(addr, 4 * dws);
    txn.wdata = new[4 * dws];
    foreach (txn.wdata[i]) begin
      txn.wdata[i] = 8'(msg_rng.next32());
      data[8*i+:8] = txn.wdata[i];
    end
  end else begin
    txn.set_read_range(addr, 4 * dws);
  end
  ref_model.register(txn);
  item = new(msg_mem_header(is_write ? TLP_MWR : TLP_MRD, func, vc, addr, dws), data);
  item.txn = txn;
  return item;
endfunction

// The same inside one 128-byte line of a free page of a host VF, whose pages no DMA
// stream of these tests uses
function automatic fdl_tb_msg_tlp msg_memory(bit is_write, int func, bit vc);
  longint page;
  longint unsigned addr;
  int dws;
  int first_dw;
  page = ref_model.alloc_page(HOST, msg_rng.range(1, active_funcs - 1), msg_rng);
  if (page < 0) return null;
  dws = msg_rng.range(1, 16);
  first_dw = msg_rng.range(0, 32 - dws);
  addr = (longint'(page) << 12) + longint'(msg_rng.range(0, 31) * 128 + first_dw * 4);
  return msg_memory_at(is_write, func, vc, addr, dws);
endfunction

// A message with no payload, or a MsgD of dws DWs
function automatic fdl_tb_msg_tlp msg_message(int func, bit vc, int dws);
  fdl_tb_msg_tlp item;
  tlp_hdr_t hdr;
  info_msg_t info;
  logic [MSG_DATA_W-1:0] data;
  hdr = '0;
  hdr.tlp_type = (dws > 0) ? TLP_MSGD : TLP_MSG;
  hdr.len_dw = LEN_W'(dws);
  hdr.vc = vc;
  hdr.req_id = 16'(func);
  info = '0;
  info.code = 8'(msg_rng.next32());
  info.target = FUNC_W'(msg_rng.range(0, active_funcs - 1));
  info.payload = 50'({msg_rng.next32(), msg_rng.next32()});
  hdr.info = info;
  data = '0;
  for (int dw = 0; dw < dws; dw++) data[32*dw+:32] = msg_rng.next32();
  item = new(hdr, data);
  return item;
endfunction

// Hands a TLP to the dev's message agent. A message is then expected on the host's msg_rx.
function automatic void msg_offer(fdl_tb_msg_tlp item);
  msg_items.push_back(item);
  if (item.txn == null) u_host_msg.expect_rx(item);
  u_dev_msg.push_tlp(item);
endfunction

// Offers a TLP and waits until msg_tx takes it, for ISO_BOUND cycles at most
task automatic msg_send(fdl_tb_msg_tlp item, output bit taken);
  msg_offer(item);
  while (!item.taken && longint'(cycle) - item.t_queued <= longint'(ISO_BOUND)) @(posedge clk);
  taken = item.taken;
endtask

// Delivered on the far msg_rx, landed in host memory, or answered on msg_rx
function automatic bit msg_done(fdl_tb_msg_tlp item, output longint at);
  if (item.txn != null && item.txn.is_write) begin
    at = item.txn.t_landed;
    return item.txn.landed;
  end
  at = item.t_done;
  return item.done;
endfunction

function automatic bit msg_all_done(int first);
  longint at;
  for (int i = first; i < msg_items.size(); i++) if (!msg_done(msg_items[i], at)) return 0;
  return 1;
endfunction

// Every TLP offered from item first on must have been taken within ISO_BOUND cycles of its
// offer and must have reached the far side within ISO_BOUND cycles after that. Nothing else
// waits on the link, so each of them only waits for the pipeline and a round trip.
function automatic void msg_check(string name, int first);
  int checked;
  int late_take;
  int late_done;
  longint worst_take;
  longint worst_done;
  checked = 0;
  late_take = 0;
  late_done = 0;
  worst_take = 0;
  worst_done = 0;
  for (int i = first; i < msg_items.size(); i++) begin
    fdl_tb_msg_tlp item;
    longint take;
    longint at;
    longint done;
    bit ended;
    item = msg_items[i];
    checked++;
    take = item.taken ? item.t_taken - item.t_queued : longint'(cycle) - item.t_queued;
    if (take > worst_take) worst_take = take;
    if (take > longint'(ISO_BOUND)) begin
      late_take++;
      if (late_take <= 3)
        $display("  not taken: %s, offered at %0d, %s", item.describe(), item.t_queued,
                 item.taken ? $sformatf("taken at %0d", item.t_taken) : "never taken");
      continue;
    end
    ended = msg_done(item, at);
    done = ended ? at - item.t_taken : longint'(cycle) - item.t_taken;
    if (done > worst_done) worst_done = done;
    if (done > longint'(ISO_BOUND)) begin
      late_done++;
      if (late_done <= 3)
        $display("  not delivered: %s, taken at %0d, %s", item.describe(), item.t_taken,
                 ended ? $sformatf("delivered at %0d", at) : "never delivered");
    end
  end
  $display("MEASURED %s: %0d msg_tx TLPs, worst %0d cycles from offer to take and %0d from take to the far side (bound %0d each), %0d taken late, %0d delivered late",
           name, checked, worst_take, worst_done, ISO_BOUND, late_take, late_done);
  tb_check(checked > 0, {name, ": no TLP was offered on msg_tx"});
  tb_check(late_take == 0, $sformatf("%s: %0d of %0d TLPs offered on msg_tx were not taken within %0d cycles",
                                     name, late_take, checked, ISO_BOUND));
  tb_check(late_done == 0, $sformatf(
           "%s: %0d of %0d TLPs taken on msg_tx did not reach the far side within %0d cycles",
           name, late_done, checked, ISO_BOUND));
endfunction

// The PF sends one MWr of four DWs on msg_tx on VC vc, and 100 cycles later 16 DMA writes of
// one to four lines on a TC of the same VC. A write that does not translate has its B about
// 30 cycles after its AW, and these stay far inside the PF's entry and parking limits, so
// each must end OKAY within ISO_BOUND of being handed to the AXI manager and land within
// ISO_BOUND of its B. Twenty more MWrs and messages of that VC must then be taken and
// delivered.
task automatic msg_write_phase(bit vc);
  string name;
  fdl_tb_msg_tlp first;
  fdl_tb_txn writes[$];
  longint issue_end;
  longint worst_b;
  longint worst_landing;
  int late;
  int first_item;
  bit taken;
  name = $sformatf("msg_mwr_dma_writes_vc%0d", vc);
  first_item = msg_items.size();
  if (!ref_model.take_page(HOST, 0, MSG_MWR_ADDR >> 12))
    fail_now($sformatf("host page %0h is in use", MSG_MWR_ADDR >> 12));
  first = msg_memory_at(1, 0, vc, MSG_MWR_ADDR, 4);
  msg_send(first, taken);
  tb_check(taken, $sformatf("%s: the MWr at %0h was not taken on msg_tx within %0d cycles", name,
                            MSG_MWR_ADDR, ISO_BOUND));
  $display("cycle %0d: %s taken at %0d", cycle, first.describe(), first.t_taken);
  wait_cycles(100);

  // DMA writes
  for (int i = 0; i < MSG_DMA_WRITES; i++) begin
    fdl_tb_txn txn;
    txn = make_txn(DEV, 1, 0, vc ? 4 : 0, 0, 0, 128 * traffic_rng[DEV].range(1, 4), 4096);
    if (txn == null) fail_now("no free host page for a DMA write");
    txn.axi_id = AXI_ID_W'(i);
    iso_issued[txn.uid] = longint'(cycle);
    iso_txns.push_back(txn);
    writes.push_back(txn);
    ref_model.register(txn);
    u_dev_dma.push(txn);
  end
  issue_end = longint'(cycle);
  begin
    bit open;
    do begin
      @(posedge clk);
      open = 0;
      foreach (writes[i]) if (!writes[i].resp_done || !writes[i].landed) open = 1;
    end while (open && longint'(cycle) < issue_end + 2 * longint'(ISO_BOUND));
  end

  late = 0;
  worst_b = 0;
  worst_landing = 0;
  foreach (writes[i]) begin
    fdl_tb_txn txn;
    longint b_time;
    longint landing;
    txn = writes[i];
    b_time = (txn.resp_done ? txn.t_resp : longint'(cycle)) - iso_issued[txn.uid];
    landing = txn.landed ? txn.t_landed - txn.t_resp : longint'(cycle) - (txn.resp_done ?
                                                                         txn.t_resp :
                                                                         iso_issued[txn.uid]);
    if (b_time > worst_b) worst_b = b_time;
    if (landing > worst_landing) worst_landing = landing;
    if (!txn.resp_done || txn.resp != AXI_RESP_OKAY || b_time > longint'(ISO_BOUND) ||
        !txn.landed || landing > longint'(ISO_BOUND)) begin
      late++;
      if (late <= 3)
        $display("  %s: issued %0d, accepted %0d, %s, %s", txn.describe(), iso_issued[txn.uid],
                 txn.addr_done ? txn.t_addr : -1,
                 txn.resp_done ? $sformatf("B %s at %0d", txn.resp == AXI_RESP_OKAY ? "OKAY" :
                                                                                       "SLVERR",
                                           txn.t_resp) : "no B",
                 txn.landed ? $sformatf("landed at %0d", txn.t_landed) : "not landed");
    end
  end
  $display("MEASURED %s: %0d DMA writes, worst %0d cycles from issue to B and %0d from B to landing (bound %0d each)",
           name, writes.size(), worst_b, worst_landing, ISO_BOUND);
  tb_check(late == 0, $sformatf(
           "%s: %0d of %0d DMA writes of the PF issued from cycle %0d did not end OKAY and land, each within %0d cycles, after a message-port MWr of the PF on the same VC",
           name, late, writes.size(), issue_end, ISO_BOUND));

  // Later TLPs of the VC
  for (int i = 0; i < MSG_LATER_TLPS && taken; i++) begin
    fdl_tb_msg_tlp item;
    item = (i % 4 == 3) ? msg_message(0, vc, (i % 8 == 3) ? 0 : msg_rng.range(1, 16)) :
        msg_memory(1, 0, vc);
    if (item == null) fail_now("no free host VF page for an MWr");
    msg_send(item, taken);
  end
  begin
    longint waited_from;
    waited_from = longint'(cycle);
    while (!msg_all_done(first_item) && longint'(cycle) < waited_from + longint'(ISO_BOUND))
      @(posedge clk);
  end
  msg_check(name, first_item);
endtask

// Each VC runs on its own, so that a stall on VC0 cannot hide the outcome on VC1
task automatic msg_writes_on(bit vc);
  msg_bring_up(4);
  set_backpressure(0, 2);
  msg_write_phase(vc);
  drain(20000);
endtask

task automatic test_msg_mwr_dma_writes_vc0();
  msg_writes_on(0);
endtask

task automatic test_msg_mwr_dma_writes_vc1();
  msg_writes_on(1);
endtask

// Messages, MWrs and MRds of three functions on both VCs, offered one at a time
task automatic msg_generate(int funcs[$]);
  while (!gen_stop[DEV]) begin
    fdl_tb_msg_tlp item;
    int kind;
    int func;
    bit vc;
    if (u_dev_msg.tlp_queue.size() != 0) begin
      @(posedge clk);
      continue;
    end
    kind = msg_rng.range(0, 9);
    func = funcs[msg_rng.range(0, funcs.size() - 1)];
    vc = msg_rng.chance(50);
    if (kind < 4) item = msg_memory(1, func, vc);
    else if (kind < 6) item = msg_memory(0, func, vc);
    else if (kind < 8) item = msg_message(func, vc, 0);
    else item = msg_message(func, vc, msg_rng.range(1, 16));
    if (item == null) begin
      @(posedge clk);
      continue;
    end
    msg_offer(item);
    wait_cycles(msg_rng.range(1, 16));
  end
endtask

// Three functions send message-port traffic for 6,000 cycles while each runs light DMA
// writes and reads on every TC. Every DMA request must end OKAY within ISO_BOUND, and
// every msg_tx TLP must be taken and reach the far side within the bounds of msg_check.
task automatic test_msg_mixed_traffic();
  int funcs[$];
  longint traffic_end;
  funcs = '{0, 1, 2};
  msg_bring_up(4);
  set_backpressure(0, 2);
  foreach (funcs[i]) begin
    void'(iso_add(DEV, 1, funcs[i], 0, 7, 64, 512, 4, 2, 24, 16 * i));
    void'(iso_add(DEV, 0, funcs[i], 0, 7, 64, 512, 4, 2, 24, 16 * i + 8));
  end
  fork
    iso_generate(DEV);
    msg_generate(funcs);
    begin
      wait_cycles(MSG_MIXED_CYCLES);
      gen_stop[DEV] = 1;
    end
  join
  traffic_end = longint'(cycle);
  while ((!ref_model.quiet() || !msg_all_done(0)) &&
         longint'(cycle) < traffic_end + longint'(ISO_BOUND) + 64)
    @(posedge clk);
  if (!ref_model.quiet() || !msg_all_done(0))
    wait_cycles(int'(traffic_end + longint'(ISO_BOUND) + 64 - longint'(cycle)));
  iso_check_latency("msg_mixed_traffic", funcs, 0, traffic_end);
  msg_check("msg_mixed_traffic", 0);
  drain(20000);
endtask

`FDL_TOP_TEST(msg_mwr_dma_writes_vc0)
`FDL_TOP_TEST(msg_mwr_dma_writes_vc1)
`FDL_TOP_TEST(msg_mixed_traffic)
