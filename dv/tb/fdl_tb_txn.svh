// One AXI request issued at an s_axi port and what became of it

class fdl_tb_txn;
  static int unsigned next_uid;
  int unsigned uid;

  // Request
  int side;
  bit is_write;
  logic [AXI_ID_W-1:0] axi_id;
  longint unsigned addr;
  int nbytes;
  int beats;
  int func;
  int tc;
  bit relaxed;
  logic [1:0] burst;
  logic [2:0] size;
  byte unsigned wdata[];
  logic [AXI_STRB_W-1:0] strb_override[$];
  int target_side;
  int target_func;

  // Translation: addr is where the request lands, axi_addr what the AXI port
  // sees, and alt_addr a second landing page while a remap is in flight
  longint unsigned axi_addr;
  bit translated;
  fdl_tb_xlat_map xmap;
  fdl_tb_xlat_map alt_map;
  longint unsigned alt_addr;
  bit fresh_only;
  // On a page of its own that nothing has translated before, so it must miss
  bit expect_miss;
  int landed_on = -1;
  byte unsigned alt_exp_data[];
  bit alt_exp_known[];

  // Expected response
  bit expect_slverr;
  bit slverr_ok;
  bit landing_optional;
  bit must_err_beat[];
  // A request to a contained function is dropped or answered UR by the completer
  bit target_dropped;

  // Read data expected at AR time
  byte unsigned exp_data[];
  bit exp_known[];

  // Requester port
  longint t_addr;
  // Simulation time at which the generator handed it to its agent
  longint unsigned queued_at;
  // Outstanding budget of the generator that it counts against
  int budget = 0;
  longint t_resp;
  longint t_first_r;
  bit addr_done;
  bit resp_done;
  bit aborted;
  int beats_seen;
  logic [1:0] resp;
  int slverr_beats;

  // Far port
  bit far_seen[];
  int far_bytes;
  int blocks;
  int block_aw[];
  int block_b[];
  bit landed;
  longint t_landed;
  longint t_far_ar;
  bit far_ar_seen;
  int tlps_on_wire;
  tlp_hdr_t mrd_hdrs[$];
  // Cycles of its first and latest TLP on its own side's transmit flits
  longint t_wire_first = -1;
  longint t_wire_last = -1;
  // In flight at a link down or core reset
  bit link_cut;
  bit released;

  // A memory request offered on msg_tx, and the DWs that a read asks for
  bit from_msg_port;
  int msg_len_dw;

  function new(int side, bit is_write);
    uid = next_uid++;
    this.side = side;
    this.is_write = is_write;
    burst = AXI_BURST_INCR;
    size = AXI_SIZE_FULL;
    t_first_r = -1;
  endfunction

  function longint unsigned line_base();
    return addr & ~64'd127;
  endfunction

  function longint unsigned end_addr();
    return addr + longint'(nbytes);
  endfunction

  // Reads cover every byte of their beats from addr on
  function void set_read_range(longint unsigned start, int requested);
    addr   = start;
    axi_addr = start;
    beats  = int'((((start & 127) + longint'(requested) + 127) >> 7));
    nbytes = int'(line_base() + longint'(beats) * 128 - start);
  endfunction

  function void set_write_range(longint unsigned start, int count);
    addr   = start;
    axi_addr = start;
    nbytes = count;
    beats  = int'((((start & 127) + longint'(count) + 127) >> 7));
  endfunction

  // Memory writes are cut at 512-byte boundaries
  function int block_count();
    return int'(((end_addr() - 1) >> 9) - (addr >> 9)) + 1;
  endfunction

  function int block_of(longint unsigned a);
    return int'((a >> 9) - (addr >> 9));
  endfunction

  function int block_lines(int block);
    longint unsigned first;
    longint unsigned last;
    first = ((addr >> 9) + longint'(block)) << 9;
    if (first < addr) first = addr;
    last = (((addr >> 9) + longint'(block) + 1) << 9) - 1;
    if (last > end_addr() - 1) last = end_addr() - 1;
    return lines_touched(first & ~64'd3, last | 64'd3);
  endfunction

  function int block_dw(int block);
    longint unsigned first;
    longint unsigned last;
    first = ((addr >> 9) + longint'(block)) << 9;
    if (first < addr) first = addr;
    last = (((addr >> 9) + longint'(block) + 1) << 9) - 1;
    if (last > end_addr() - 1) last = end_addr() - 1;
    return int'((((last | 64'd3) - (first & ~64'd3)) >> 2) + 1);
  endfunction

  // Far address in the frame of addr, and which of the two pages it is on
  function longint unsigned norm(longint unsigned far_addr);
    if (alt_map != null && (far_addr >> 12) == (alt_addr >> 12))
      return (addr & ~64'hFFF) | (far_addr & 64'hFFF);
    return far_addr;
  endfunction

  function int page_of(longint unsigned far_addr);
    return (alt_map != null && (far_addr >> 12) == (alt_addr >> 12)) ? 1 : 0;
  endfunction

  function void far_init();
    blocks   = block_count();
    far_seen = new[nbytes];
    block_aw = new[blocks];
    block_b  = new[blocks];
  endfunction

  function bit all_blocks_issued();
    foreach (block_aw[b]) if (block_aw[b] == 0) return 0;
    return 1;
  endfunction

  function string describe();
    return $sformatf(
        "%s %s #%0d id=%0h addr=%0h%s bytes=%0d func=%0d tc=%0d%s",
        side_name(
            side
        ),
        is_write ? "write" : "read",
        uid,
        axi_id,
        addr,
        translated ? $sformatf(" (axi %0h%s)", axi_addr, alt_map != null ? $sformatf(
            " or %0h", alt_addr) : "") : "",
        nbytes,
        func,
        tc,
        relaxed ? " relaxed" : ""
    );
  endfunction
endclass

// Requests made through the message port
class fdl_tb_cfg_req;
  bit is_write;
  bit vc;
  int target;
  int reg_num;
  logic [31:0] wdata;
  logic [3:0] be;
  cpl_status_e exp_status;
  bit check_data;
  logic [31:0] exp_data;
  bit status_any;
  logic [TAG_W-1:0] tag;
  bit done;
  cpl_status_e status;
  logic [31:0] rdata;
  longint t_issue;
  longint t_done;

  function new(bit is_write, int target, int reg_num, logic [31:0] wdata, logic [3:0] be);
    this.is_write = is_write;
    this.target = target;
    this.reg_num = reg_num;
    this.wdata = wdata;
    this.be = be;
  endfunction

  function string describe();
    return $sformatf("cfg %s func=%0d reg=%03h", is_write ? "write" : "read", target, reg_num);
  endfunction
endclass

// A TLP of the test's making offered on msg_tx. A memory write or read carries the
// request that the reference model follows to the far memory.
class fdl_tb_msg_tlp;
  tlp_hdr_t hdr;
  logic [MSG_DATA_W-1:0] data;
  fdl_tb_txn txn;
  longint t_queued;
  longint t_taken = -1;
  longint t_done = -1;
  bit taken;
  bit done;

  function new(tlp_hdr_t hdr, logic [MSG_DATA_W-1:0] data);
    this.hdr  = hdr;
    this.data = data;
  endfunction

  // A message arrives on the far msg_rx as it was sent, except for the shared-credit bit
  // that the transmitter sets, and only its payload DWs count
  function bit delivered_as(tlp_hdr_t got, logic [MSG_DATA_W-1:0] got_data);
    tlp_hdr_t sent;
    sent = hdr;
    sent.sh = got.sh;
    if (got != sent) return 0;
    if (hdr.tlp_type != TLP_MSGD) return 1;
    for (int dw = 0; dw < int'(hdr.len_dw); dw++) begin
      if (got_data[32*dw+:32] != data[32*dw+:32]) return 0;
    end
    return 1;
  endfunction

  function string describe();
    return $sformatf("msg_tx TLP type %02h len %0d vc %0d of function %0d%s",
                     hdr.tlp_type, hdr.len_dw, hdr.vc, req_function(hdr.req_id),
                     txn == null ? "" : $sformatf(" at %0h", txn.addr));
  endfunction
endclass
