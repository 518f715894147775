// Transmit ordering of the dev's TLPs on the link while its flits back up

localparam int ORDER_DEV_WRITE = 0;
localparam int ORDER_DEV_READ = 1;
localparam int ORDER_HOST_READ = 2;
localparam int ORDER_OPEN_LIMIT = 12;
localparam int ORDER_TIGHT = 3;

bit order_watch = 0;
bit order_stop = 0;

// Reads taken at each side's m_axi, with the cycle of their first R beat
longint unsigned order_ar_addr[2][$];
longint unsigned order_ar_at[2][$];
longint order_ar_first_beat[2][$];
int order_ar_open[2][int];

// Pieces still owed by each request, TLP positions in the sender's order of TLP starts,
// and the address each read piece was sent with
fdl_tb_txn order_expect_txn[longint unsigned][$];
int order_expect_piece[longint unsigned][$];
int order_pos[longint unsigned];
longint unsigned order_mrd_addr[longint unsigned];
int order_first[int unsigned];
int order_last[int unsigned];
int order_far_index[2][longint unsigned][$];

function automatic void order_far(int side, bit ar_taken, longint unsigned araddr, int arid,
                                  bit r_taken, int rid, bit rlast);
  if (r_taken && order_ar_open[side].exists(rid)) begin
    int index;
    index = order_ar_open[side][rid];
    if (order_ar_first_beat[side][index] < 0) order_ar_first_beat[side][index] = longint'(cycle);
    if (rlast) order_ar_open[side].delete(rid);
  end
  if (ar_taken) begin
    order_ar_open[side][arid] = order_ar_addr[side].size();
    order_ar_addr[side].push_back(araddr);
    order_ar_at[side].push_back(cycle);
    order_ar_first_beat[side].push_back(-1);
  end
endfunction

always @(posedge clk) begin
  if (order_watch) begin
    order_far(DEV, m_axi_dev.arvalid && m_axi_dev.arready, m_axi_dev.araddr, int'(m_axi_dev.arid),
              m_axi_dev.rvalid && m_axi_dev.rready, int'(m_axi_dev.rid), m_axi_dev.rlast);
    order_far(HOST, m_axi_host.arvalid && m_axi_host.arready, m_axi_host.araddr,
              int'(m_axi_host.arid), m_axi_host.rvalid && m_axi_host.rready, int'(m_axi_host.rid),
              m_axi_host.rlast);
  end
end

// Stimulus
function automatic int order_tc(int vc, fdl_tb_rng draw);
  int choices[$];
  for (int tc = 0; tc < 8; tc++) if (int'(ref_model.tc_vc_map[DEV][tc]) == vc) choices.push_back(tc);
  return choices[draw.range(0, choices.size() - 1)];
endfunction

function automatic int order_vc(fdl_tb_txn txn);
  return int'(ref_model.tc_vc_map[txn.side][txn.tc]);
endfunction

// One line or less, a few lines, one 512-byte block (a three-flit TLP when aligned), or
// several blocks. A write that crosses a 512-byte boundary is cut into TLPs that one
// queue streams back to back, so the header of its last TLP, which a later read of the
// function and VC waits for, can share a chunk pair with the line before it. The write
// that leads a read is mostly of that kind.
function automatic fdl_tb_txn order_write(int func, int vc, bit leads, fdl_tb_rng draw);
  int size;
  int align;
  int pick;
  pick = draw.range(0, 9);
  if (leads && draw.chance(70)) size = draw.range(513, 1536);
  else if (pick < 2) size = draw.range(4, 128);
  else if (pick < 4) size = draw.range(129, 511);
  else if (pick < 7) size = 512;
  else if (pick < 9) size = draw.range(513, 2048);
  else size = draw.range(2049, 4096);
  align = draw.chance(20) ? 1 : 4;
  if (size == 512 && draw.chance(60)) align = 512;
  return make_txn(DEV, 1, func, order_tc(vc, draw), draw.chance(25), draw.range(
                  0, active_funcs - 1), size, align);
endfunction

function automatic fdl_tb_txn order_read(int func, int vc, fdl_tb_rng draw);
  return make_txn(DEV, 0, func, order_tc(vc, draw), 0, draw.range(0, active_funcs - 1), draw.range(
                  4, 512), draw.chance(20) ? 1 : 4);
endfunction

// Compared with the cycle count, so the outcome does not depend on which process runs
// first at the edge of the response
function automatic bit order_answered(fdl_tb_txn txn);
  return txn.resp_done && txn.t_resp < longint'(cycle);
endfunction

// Every function runs a chain of requests on each VC. A chain issues one or two writes and,
// once the last has its B, reads of the same function and VC together with its next
// writes, so nearly every write is the last posted TLP that some read must wait for. One
// process serves every chain in a fixed order, so both simulators draw the same requests.
task automatic order_traffic(int rounds, int host_read_percent);
  fdl_tb_txn lead[2*NUM_FUNCTIONS];
  fdl_tb_txn open[2*NUM_FUNCTIONS][$];
  int done[2*NUM_FUNCTIONS];
  int finished;
  fdl_tb_rng draw;
  fdl_tb_rng host_draw;
  fdl_tb_txn txn;
  draw = traffic_rng[DEV];
  host_draw = traffic_rng[HOST];
  for (int c = 0; c < 2 * NUM_FUNCTIONS; c++) begin
    lead[c] = null;
    done[c] = 0;
  end
  finished = 0;
  while (finished < 2 * active_funcs) begin
    for (int c = 0; c < 2 * active_funcs; c++) begin
      int func;
      int vc;
      func = c / 2;
      vc = c % 2;
      if (done[c] >= rounds) continue;
      while (open[c].size() > 0 && open[c][0].resp_done) void'(open[c].pop_front());
      if (open[c].size() >= ORDER_OPEN_LIMIT) continue;
      if (lead[c] != null) begin
        if (!order_answered(lead[c])) continue;

        // Reads right behind the write
        for (int k = draw.range(1, 2); k > 0; k--) begin
          txn = order_read(func, vc, draw);
          if (txn == null) break;
          issue(txn);
          open[c].push_back(txn);
        end
        done[c]++;
        if (done[c] == rounds) begin
          finished++;
          continue;
        end
      end

      // The next writes
      lead[c] = null;
      for (int k = draw.chance(30) ? 2 : 1; k > 0; k--) begin
        txn = order_write(func, vc, k == 1, draw);
        if (txn == null) break;
        issue(txn);
        open[c].push_back(txn);
        lead[c] = txn;
      end
    end

    // Host reads of dev memory, whose completions meet the dev's writes
    if (host_read_percent > 0 && u_host_mmio.inflight() < 48 &&
        host_draw.chance(host_read_percent)) begin
      txn = make_txn(HOST, 0, host_draw.range(0, active_funcs - 1), host_draw.range(0, 7), 0,
                     host_draw.range(0, active_funcs - 1), host_draw.range(4, 512), 4);
      if (txn != null) issue(txn);
    end
    @(posedge clk);
  end
  order_stop = 1;
endtask

task automatic order_wait(int count);
  for (int i = 0; i < count && !order_stop; i++) @(posedge clk);
endtask

// The host memory stops taking writes now and then, so the dev's posted credits run out
// and its queues fill. Completions need no credits, so they then wait behind the writes
// of their function.
task automatic order_throttle();
  fdl_tb_rng draw;
  draw = new(seed * 8 + 7000);
  while (!order_stop) begin
    order_wait(draw.range(300, 1200));
    u_host_mem.stall_writes <= 1'b1;
    order_wait(draw.range(150, 600));
    u_host_mem.stall_writes <= 1'b0;
  end
endtask

// The PHY model loses two to four dev flits in a row now and then. The host answers each
// loss with a go-back-N nak, and the replay that follows takes every slot for a round
// trip, so the packer holds its two finished flits and its lane registers all that time.
task automatic order_lose();
  fdl_tb_rng draw;
  draw = new(seed * 8 + 7001);
  while (!order_stop) begin
    order_wait(draw.range(200, 320));
    u_phy.blackout[DEV] <= 1'b1;
    order_wait(draw.range(4, 8));
    u_phy.blackout[DEV] <= 1'b0;
  end
endtask

task automatic order_setup();
  bring_up(8);
  set_backpressure(0, 2);
  max_outstanding[DEV] = 4096;
  max_outstanding[HOST] = 4096;
  link_mon[DEV].keep_spans = 1;
  link_mon[HOST].keep_spans = 1;
  order_watch = 1;
  order_stop = 0;
endtask

task automatic order_run(int rounds, int host_read_percent, bit throttle, bit lose);
  fork
    order_traffic(rounds, host_read_percent);
    if (throttle) order_throttle();
    if (lose) order_lose();
  join
  drain(100000);
  order_watch = 0;
endtask

// Checks
function automatic bit order_counted(fdl_tb_txn txn);
  return !txn.aborted && txn.resp_done && txn.resp == AXI_RESP_OKAY && !txn.expect_slverr &&
      !txn.landing_optional && txn.target_func >= 0 && !txn.target_dropped;
endfunction

// Writes owe one memory write per 512-byte block and reads one read per 256-byte piece
function automatic int order_shift(fdl_tb_txn txn);
  return txn.is_write ? 9 : 8;
endfunction

function automatic int order_pieces(fdl_tb_txn txn);
  return int'(((txn.end_addr() - 1) >> order_shift(txn)) - (txn.addr >> order_shift(txn))) + 1;
endfunction

function automatic void order_piece(fdl_tb_txn txn, int piece, output longint unsigned base,
                                    output longint unsigned first, output longint unsigned last);
  base = ((txn.addr >> order_shift(txn)) + longint'(piece)) << order_shift(txn);
  first = (base < txn.addr) ? txn.addr : base;
  last = base + (longint'(1) << order_shift(txn));
  if (last > txn.end_addr()) last = txn.end_addr();
endfunction

function automatic longint unsigned order_key(int kind, longint unsigned addr);
  return (longint'(kind) << 56) | (addr >> ((kind == ORDER_DEV_WRITE) ? 9 : 8));
endfunction

function automatic longint unsigned order_slot(fdl_tb_txn txn, int piece);
  return (longint'(txn.uid) << 12) | longint'(piece);
endfunction

function automatic string order_tlp_name(int side, tlp_hdr_t hdr);
  info_mem_t mem;
  mem = info_mem_t'(hdr.info);
  return $sformatf("%s %s at %0h of func %0d, %0d DWs", side_name(side),
                   hdr.tlp_type == TLP_MWR ? "MWr" : "MRd", {mem.addr_dw, 2'b00},
                   req_function(hdr.req_id), hdr.len_dw);
endfunction

// Matches a memory request on the wire to the oldest request that still owes that piece,
// and checks that the TLP carries exactly the piece
function automatic fdl_tb_txn order_take(int kind, int side, tlp_hdr_t hdr, int position,
                                         output int piece);
  info_mem_t mem;
  longint unsigned addr;
  longint unsigned tlp_end;
  longint unsigned key;
  longint unsigned base;
  longint unsigned first;
  longint unsigned last;
  longint unsigned lowest;
  fdl_tb_txn txn;
  mem = info_mem_t'(hdr.info);
  addr = {mem.addr_dw, 2'b00};
  tlp_end = addr + 4 * longint'(hdr.len_dw);
  key = order_key(kind, addr);
  piece = -1;
  if (!order_expect_txn.exists(key) || order_expect_txn[key].size() == 0) begin
    tb_error({order_tlp_name(side, hdr), " belongs to no request, or was sent twice"});
    return null;
  end
  txn = order_expect_txn[key].pop_front();
  piece = order_expect_piece[key].pop_front();
  order_pos[order_slot(txn, piece)] = position;
  order_piece(txn, piece, base, first, last);
  tb_check(int'(req_function(hdr.req_id)) == txn.func && int'(hdr.vc) == order_vc(txn), {
           order_tlp_name(side, hdr), " has the wrong requester or VC for ", txn.describe()});
  if (txn.is_write) begin
    tb_check(addr == (first & ~64'd3) && tlp_end == ((last + 3) & ~64'd3) && hdr.ro == txn.relaxed,
             $sformatf("%s is not block %0d of %s", order_tlp_name(side, hdr), piece,
                       txn.describe()));
  end else begin
    // The first piece may start anywhere from its first line up to its first byte
    lowest = (base < txn.line_base()) ? txn.line_base() : base;
    tb_check(addr >= lowest && addr <= (first & ~64'd3) && tlp_end == last, $sformatf(
             "%s is not piece %0d of %s", order_tlp_name(side, hdr), piece, txn.describe()));
    order_mrd_addr[order_slot(txn, piece)] = addr;
  end
  return txn;
endfunction

// Reads that a request's pieces made at a far m_axi port, by line address, within its life
function automatic int order_far_reads(int side, fdl_tb_txn txn, int piece,
                                       output longint first_beat);
  longint unsigned line;
  int count;
  count = 0;
  first_beat = -1;
  if (!order_mrd_addr.exists(order_slot(txn, piece))) return 0;
  line = order_mrd_addr[order_slot(txn, piece)] & ~64'd127;
  if (!order_far_index[side].exists(line)) return 0;
  for (int i = 0; i < order_far_index[side][line].size(); i++) begin
    int index;
    index = order_far_index[side][line][i];
    if (order_ar_at[side][index] < txn.t_addr || order_ar_at[side][index] > txn.t_resp) continue;
    count++;
    first_beat = order_ar_first_beat[side][index];
  end
  return count;
endfunction

function automatic void order_span(fdl_tb_txn txn);
  order_first[txn.uid] = -1;
  order_last[txn.uid] = -1;
  for (int p = 0; p < order_pieces(txn); p++) begin
    int position;
    if (!order_pos.exists(order_slot(txn, p))) continue;
    position = order_pos[order_slot(txn, p)];
    if (order_first[txn.uid] < 0 || position < order_first[txn.uid]) order_first[txn.uid] = position;
    if (position > order_last[txn.uid]) order_last[txn.uid] = position;

    // A strict write's own blocks keep their order too
    if (txn.is_write && !txn.relaxed && p > 0 && order_pos.exists(order_slot(txn, p - 1))) begin
      tb_check(order_pos[order_slot(txn, p - 1)] < position, $sformatf(
               "block %0d of a strict write passed block %0d on the link: %s", p, p - 1,
               txn.describe()));
    end
  end
endfunction

// Every TLP of the dev, and every read of the host, crossed the link exactly once and in
// an order that the transmit rules allow. The position of a TLP is its place among the
// TLP starts of its sender's new flits, so replays do not count again.
function automatic void order_check(int min_tight_reads, int min_tight_completions);
  fdl_tb_txn writes[int][$];
  fdl_tb_txn host_read[int][$];
  int host_piece[int][$];
  tlp_hdr_t host_hdr[int][$];
  int cpl_pos[$];
  tlp_hdr_t cpl_hdr[$];
  int dev_tlps;
  int missing;
  int strict_pairs;
  int read_pairs;
  int read_tight;
  int cpl_pairs;
  int cpl_tight;
  int piece;
  fdl_tb_txn txn;

  order_expect_txn.delete();
  order_expect_piece.delete();
  order_pos.delete();
  order_mrd_addr.delete();
  order_first.delete();
  order_last.delete();
  for (int s = 0; s < 2; s++) order_far_index[s].delete();

  // What each request owes
  foreach (ref_model.all_txns[i]) begin
    int kind;
    longint unsigned base;
    longint unsigned first;
    longint unsigned last;
    txn = ref_model.all_txns[i];
    if (!order_counted(txn)) continue;
    if (txn.side == DEV) kind = txn.is_write ? ORDER_DEV_WRITE : ORDER_DEV_READ;
    else if (!txn.is_write) kind = ORDER_HOST_READ;
    else continue;
    for (int p = 0; p < order_pieces(txn); p++) begin
      order_piece(txn, p, base, first, last);
      order_expect_txn[order_key(kind, first)].push_back(txn);
      order_expect_piece[order_key(kind, first)].push_back(p);
    end
    if (txn.side == DEV && txn.is_write) writes[txn.func*2+order_vc(txn)].push_back(txn);
  end

  // The dev's TLPs in link order
  dev_tlps = 0;
  foreach (link_mon[DEV].spans[i]) begin
    tlp_hdr_t hdr;
    hdr = link_mon[DEV].spans[i].hdr;
    tb_check(link_mon[DEV].spans[i].header_seen, "a dev TLP header never ended");
    dev_tlps++;
    if (hdr.tlp_type == TLP_MWR) void'(order_take(ORDER_DEV_WRITE, DEV, hdr, i, piece));
    else if (hdr.tlp_type == TLP_MRD) void'(order_take(ORDER_DEV_READ, DEV, hdr, i, piece));
    else if ((hdr.tlp_type == TLP_CPL || hdr.tlp_type == TLP_CPLD) && hdr.tag < ATS_TAG_BASE) begin
      cpl_pos.push_back(i);
      cpl_hdr.push_back(hdr);
    end
  end

  // The host's reads in link order, by tag and generation
  foreach (link_mon[HOST].spans[i]) begin
    tlp_hdr_t hdr;
    int key;
    hdr = link_mon[HOST].spans[i].hdr;
    if (hdr.tlp_type != TLP_MRD) continue;
    txn = order_take(ORDER_HOST_READ, HOST, hdr, i, piece);
    if (txn == null) continue;
    key = int'(hdr.tag) * 16 + int'(hdr.gen);
    host_read[key].push_back(txn);
    host_piece[key].push_back(piece);
    host_hdr[key].push_back(hdr);
  end

  // Pieces never sent
  missing = 0;
  foreach (order_expect_txn[key]) begin
    for (int i = 0; i < order_expect_txn[key].size(); i++) begin
      missing++;
      if (missing <= 5) begin
        tb_error($sformatf("piece %0d never crossed the link: %s", order_expect_piece[key][i],
                           order_expect_txn[key][i].describe()));
      end
    end
  end
  tb_check(missing == 0, $sformatf("%0d request pieces never crossed the link", missing));

  for (int s = 0; s < 2; s++) begin
    for (int i = 0; i < order_ar_addr[s].size(); i++)
      order_far_index[s][order_ar_addr[s][i] & ~64'd127].push_back(i);
  end
  foreach (ref_model.all_txns[i]) begin
    txn = ref_model.all_txns[i];
    if (!order_counted(txn) || (txn.side == HOST && txn.is_write)) continue;
    order_span(txn);

    // Each read piece reached the far memory exactly once
    if (!txn.is_write) begin
      for (int p = 0; p < order_pieces(txn); p++) begin
        longint first_beat;
        int count;
        count = order_far_reads(1 - txn.side, txn, p, first_beat);
        tb_check(count == 1, $sformatf("piece %0d reached the far m_axi %0d times: %s", p, count,
                                       txn.describe()));
      end
    end
  end

  // A strict write never passes an earlier write of its function and VC
  strict_pairs = 0;
  foreach (writes[group]) begin
    for (int later = 0; later < writes[group].size(); later++) begin
      fdl_tb_txn second;
      second = writes[group][later];
      if (second.relaxed) continue;
      for (int earlier = 0; earlier < later; earlier++) begin
        fdl_tb_txn first;
        first = writes[group][earlier];
        if (first.t_addr >= second.t_addr) continue;
        strict_pairs++;
        if (order_last[first.uid] >= order_first[second.uid]) begin
          tb_error($sformatf("strict write passed an earlier write on the link: %s (TLP %0d) before %s (TLP %0d)",
                             second.describe(), order_first[second.uid], first.describe(),
                             order_last[first.uid]));
        end
      end
    end
  end

  // A read never passes a write of its function and VC that had its B before the AR
  read_pairs = 0;
  read_tight = 0;
  foreach (ref_model.all_txns[i]) begin
    int group;
    txn = ref_model.all_txns[i];
    if (!order_counted(txn) || txn.side != DEV || txn.is_write) continue;
    group = txn.func * 2 + order_vc(txn);
    if (!writes.exists(group)) continue;
    for (int w = 0; w < writes[group].size(); w++) begin
      fdl_tb_txn write;
      write = writes[group][w];
      if (write.t_resp >= txn.t_addr) continue;
      read_pairs++;
      if (order_last[write.uid] >= order_first[txn.uid]) begin
        tb_error($sformatf("read passed an earlier write on the link: %s (TLP %0d) before %s (TLP %0d)",
                           txn.describe(), order_first[txn.uid], write.describe(),
                           order_last[write.uid]));
      end else if (order_first[txn.uid] - order_last[write.uid] <= ORDER_TIGHT) begin
        read_tight++;
      end
    end
  end

  // Each completion answers exactly one host read, and never passes a write of its
  // completer function and VC that had its B before the completer's memory returned data
  cpl_pairs = 0;
  cpl_tight = 0;
  foreach (cpl_pos[c]) begin
    tlp_hdr_t hdr;
    tlp_hdr_t request;
    info_cpl_t cpl;
    int key;
    int group;
    int count;
    longint first_beat;
    hdr = cpl_hdr[c];
    cpl = info_cpl_t'(hdr.info);
    key = int'(hdr.tag) * 16 + int'(hdr.gen);
    if (!host_read.exists(key) || host_read[key].size() == 0) begin
      tb_error($sformatf("dev completion (tag %0d, gen %0d) answers no host read, or a second time",
                         hdr.tag, hdr.gen));
      continue;
    end
    txn = host_read[key].pop_front();
    piece = host_piece[key].pop_front();
    request = host_hdr[key].pop_front();
    tb_check(hdr.tlp_type == TLP_CPLD && cpl.status == CPL_SC && hdr.len_dw == request.len_dw &&
             hdr.req_id == request.req_id && int'(cpl.completer) == txn.target_func, $sformatf(
             "dev completion (tag %0d) is not the whole answer to piece %0d of %s", hdr.tag, piece,
             txn.describe()));
    count = order_far_reads(DEV, txn, piece, first_beat);
    if (count != 1 || first_beat < 0) continue;
    group = txn.target_func * 2 + int'(hdr.vc);
    if (!writes.exists(group)) continue;
    for (int w = 0; w < writes[group].size(); w++) begin
      fdl_tb_txn write;
      write = writes[group][w];
      if (write.t_resp >= first_beat) continue;
      cpl_pairs++;
      if (order_last[write.uid] >= cpl_pos[c]) begin
        tb_error($sformatf(
                 "completion (tag %0d, TLP %0d) for piece %0d of %s passed an earlier write of its completer on the link: %s (TLP %0d)",
                 hdr.tag, cpl_pos[c], piece, txn.describe(), write.describe(),
                 order_last[write.uid]));
      end else if (cpl_pos[c] - order_last[write.uid] <= ORDER_TIGHT) begin
        cpl_tight++;
      end
    end
  end
  foreach (host_read[key]) begin
    for (int i = 0; i < host_read[key].size(); i++) begin
      tb_error($sformatf("piece %0d of %s got no dev completion", host_piece[key][i],
                         host_read[key][i].describe()));
    end
  end

  $display("order: %0d dev TLPs, %0d dev completions, %0d strict write pairs", dev_tlps,
           cpl_pos.size(), strict_pairs);
  $display("order: %0d read and %0d completion pairs behind a write, %0d and %0d of them within %0d TLPs",
           read_pairs, cpl_pairs, read_tight, cpl_tight, ORDER_TIGHT);
  tb_check(read_tight >= min_tight_reads, $sformatf(
           "only %0d reads went out right behind a write they had to wait for, %0d expected",
           read_tight, min_tight_reads));
  tb_check(cpl_tight >= min_tight_completions, $sformatf(
           "only %0d completions went out right behind a write they had to wait for, %0d expected",
           cpl_tight, min_tight_completions));
endfunction

// Tests
task automatic test_order_write_read();
  order_setup();
  order_run(40, 0, 1, 0);
  tb_check(link_mon[DEV].dedicated_exhausted, "the dev's posted credits never ran low");
  order_check(50, 0);
endtask

// The same traffic with the host taking every write, so the packer stays ahead of the
// link, and with go-back-N replays from lost flits, random uncorrectable and
// miscorrected dev flits, a bad middle flit of a three-flit TLP, and bad host flits that
// carry some of the acks and naks
task automatic test_order_write_read_replay();
  order_setup();
  u_phy.rate[DEV][1] = 30;
  u_phy.rate[DEV][2] = 20;
  u_phy.rate[HOST][1] = 10;
  u_phy.inject_at(DEV, 1, 1, u_phy.PICK_MIDDLE, 0, 100);
  order_run(50, 0, 0, 1);
  for (int s = 0; s < 2; s++) for (int k = 0; k < 3; k++) u_phy.rate[s][k] = 0;
  $display("%0d dev flits replayed, %0d selective and %0d go-back-N naks from the host",
           link_mon[DEV].replay_flits, link_mon[HOST].snak_count, link_mon[HOST].gbn_count);
  tb_check(link_mon[HOST].gbn_count >= 40, "fewer than 40 go-back-N naks");
  tb_check(u_phy.injected[DEV][1] > 0 && u_phy.injected[DEV][2] > 0,
           "no uncorrectable or no miscorrected dev flit");
  tb_check(u_phy.retrains == 0 && u_phy.link_drops == 0, "the link went down");
  order_check(50, 0);
endtask

// Host reads of every dev function's memory while the dev writes from the same functions,
// with the host stalling its writes so that the completions wait behind them
task automatic test_order_completions();
  order_setup();
  order_run(40, 60, 1, 0);
  tb_check(link_mon[DEV].dedicated_exhausted, "the dev's posted credits never ran low");
  order_check(50, 5);
endtask
