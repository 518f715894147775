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
