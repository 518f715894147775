// Smoke test of the receive buffer and the AXI manager together


module tb_fdl_inbound;

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned RateFillCycles = 40;
  // Cycles from acceptance to the invalidation port: input pair FIFO, allocation
  localparam int unsigned InvLatency = 3;
  // Reset with the write channels stalled: how long the reset is held, and
  // within how many cycles of its start the function must read idle, which
  // the reset sequencer needs for its end
  localparam int unsigned StallResetCycles = 200;
  localparam int unsigned StallIdleBound = 64;
  localparam int unsigned QuietCycles = 4;
  // With +held=reads the memory takes the AR of every read slot but one while
  // R is held, so the last slot's AR stays presented
  localparam int unsigned HeldReads = 31;
  localparam longint unsigned PfBase = 64'h0000_0001_0000_0000;
  localparam int unsigned PfLog2 = 20;
  localparam longint unsigned VfBase = 64'h0000_0002_0000_0000;
  localparam int unsigned VfLog2 = 16;
  localparam int unsigned NumVfs = 3;
  localparam longint unsigned SlverrBase = PfBase + 64'h8_0000;
  localparam longint unsigned DecerrBase = PfBase + 64'h9_0000;
  localparam longint unsigned NoBarAddr = 64'h0000_0003_0000_0000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned num_tlps;
  int unsigned stream_tlps;
  int unsigned errors;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // DUT

  logic req0_valid, req0_ready, req1_valid, req1_ready;
  // With +cut the lanes behave as the unpacker's do: nothing is offered while
  // the link is down, and a TLP open at link down never gets its other beats
  logic cut_mode;
  // The lanes start no TLP while this is set
  logic hold_starts;
  logic req_gate;
  rx_beat_t req0, req1;
  bar_cfg_t bar_cfg;
  func_vec_t func_in_reset, func_contained;
  // The testbench plays the transmit queues' posted stall bits
  func_vec_t [NUM_VCS-1:0] posted_stall;
  func_vec_t [NUM_VCS-1:0] posted_listed;
  logic link_down;
  credit_free_t credit_take[2];
  credit_free_t credit_free[2];
  logic cfg_valid, cfg_ready, msg_valid, msg_ready, inv_valid, inv_ready;
  rx_beat_t cfg_beat, msg_beat;
  tlp_hdr_t inv_hdr;
  logic misc_valid, misc_ready;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  logic mgr_wr_valid, mgr_wr_ready, mgr_rd_valid, mgr_rd_ready;
  mgr_wr_beat_t mgr_wr;
  mgr_rd_req_t mgr_rd;
  mgr_retire_t mgr_retire;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_retired;
  err_event_t buf_err, mgr_err;
  func_vec_t buf_busy, mgr_busy;
  logic share_done;
  logic [FUNC_W-1:0] share_done_func;
  logic [1:0] share_done_units;
  logic rd_back;
  logic [FUNC_W-1:0] rd_back_func;
  logic [1:0] rd_back_units;

  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awlock, arlock;
  logic [3:0] awcache, arcache, awqos, arqos;
  logic [AXI_USER_W-1:0] awuser, aruser;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic cpl_line_valid, cpl_line_ready, cpl_hdr_valid, cpl_hdr_ready;
  logic [LINE_W-1:0] cpl_line;
  txq_desc_t cpl_hdr;

  fdl_rx_buffer u_buffer (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req0_valid_i    (req0_valid && req_gate),
      .req0_i          (req0),
      .req0_ready_o    (req0_ready),
      .req1_valid_i    (req1_valid && req_gate),
      .req1_i          (req1),
      .req1_ready_o    (req1_ready),
      .bar_cfg_i       (bar_cfg),
      .func_in_reset_i (func_in_reset),
      .posted_stall_i  (posted_stall),
      .posted_listed_i (posted_listed),
      .func_contained_i(func_contained),
      .link_down_i     (link_down),
      .credit_take_o   (credit_take),
      .credit_free_o   (credit_free),
      .cfg_valid_o     (cfg_valid),
      .cfg_o           (cfg_beat),
      .cfg_ready_i     (cfg_ready),
      .msg_valid_o     (msg_valid),
      .msg_o           (msg_beat),
      .msg_ready_i     (msg_ready),
      .inv_valid_o     (inv_valid),
      .inv_o           (inv_hdr),
      .inv_ready_i     (inv_ready && !inv_hold),
      .misc_valid_o    (misc_valid),
      .misc_desc_o     (misc_desc),
      .misc_line_o     (misc_line),
      .misc_ready_i    (misc_ready),
      .mgr_wr_valid_o  (mgr_wr_valid),
      .mgr_wr_o        (mgr_wr),
      .mgr_wr_ready_i  (mgr_wr_ready),
      .mgr_rd_valid_o  (mgr_rd_valid),
      .mgr_rd_o        (mgr_rd),
      .mgr_rd_ready_i  (mgr_rd_ready),
      .mgr_retire_i    (mgr_retire),
      .cpl_share_done_i(share_done),
      .cpl_share_done_func_i(share_done_func),
      .cpl_share_done_units_i(share_done_units),
      .rd_units_back_i (rd_back),
      .rd_units_back_func_i(rd_back_func),
      .rd_units_back_units_i(rd_back_units),
      .p_retired_o     (p_retired),
      .err_o           (buf_err),
      .func_busy_o     (buf_busy)
  );

  fdl_axi_mgr u_mgr (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .wr_valid_i      (mgr_wr_valid),
      .wr_i            (mgr_wr),
      .wr_ready_o      (mgr_wr_ready),
      .rd_valid_i      (mgr_rd_valid),
      .rd_i            (mgr_rd),
      .rd_ready_o      (mgr_rd_ready),
      .retire_o        (mgr_retire),
      .p_retired_i     (p_retired),
      .func_in_reset_i (func_in_reset),
      .link_down_i     (link_down),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awlock_o  (awlock),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awqos_o   (awqos),
      .m_axi_awuser_o  (awuser),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arlock_o  (arlock),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arqos_o   (arqos),
      .m_axi_aruser_o  (aruser),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .cpl_line_valid_o(cpl_line_valid),
      .cpl_line_o      (cpl_line),
      .cpl_line_ready_i(cpl_line_ready),
      .cpl_hdr_valid_o (cpl_hdr_valid),
      .cpl_hdr_o       (cpl_hdr),
      .cpl_hdr_ready_i (cpl_hdr_ready),
      .rd_units_back_o (rd_back),
      .rd_units_back_func_o(rd_back_func),
      .rd_units_back_units_o(rd_back_units),
      .err_o           (mgr_err),
      .func_busy_o     (mgr_busy)
  );

  // ---------------------------------------------------------------------------
  // Reference: memory, expected completions and routed requests

  typedef struct {
    tlp_hdr_t hdr;
    logic [LINE_W-1:0] lines[4];
  } tlp_t;

  typedef struct {
    tlp_hdr_t req;
    logic [FUNC_W-1:0] completer;
    cpl_status_e status;
    longint unsigned addr;
    int unsigned position;
    logic flexible;
  } expect_cpl_t;

  // Every value a byte has held, by link position of the write
  typedef struct {
    int unsigned position;
    logic [7:0]  value;
  } version_t;

  logic ar_stall;
  logic w_stall;
  logic r_stall;
  // With +held=reads the link goes down while every read slot waits for R, one
  // more AR is presented and a read waits for a slot. With +held=partial a
  // write has sent part of its W beats, and with +held=queued writes wait in
  // the manager without their AW presented.
  string held_mode;
  logic [7:0] ref_mem[longint unsigned];
  version_t history[longint unsigned][$];
  logic [7:0] axi_mem[longint unsigned];
  expect_cpl_t expect_cpl[int unsigned];
  expect_cpl_t expect_ur[int unsigned];
  tlp_hdr_t expect_cfg[NUM_VCS][$];
  logic [31:0] expect_cfg_data[int unsigned];
  // Configuration writes that set the function-reset bit of DEVCTL, by key
  logic flr_keys[int unsigned];
  longint unsigned cfg_seen[int unsigned];
  tlp_hdr_t expect_msg[NUM_VCS][$];
  tlp_hdr_t expect_inv[$];
  logic inv_hold;
  logic down_seen;
  longint unsigned down_first_cycle;
  longint unsigned down_last_cycle;
  longint unsigned inv_accept[int unsigned];
  tlp_t stream[$];
  int unsigned posted_sent[NUM_VCS];
  int unsigned expect_write_errors;
  int unsigned expect_ur_errors;

  function automatic logic [7:0] mem_byte(ref logic [7:0] mem[longint unsigned],
                                          input longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  function automatic logic [63:0] make_info(longint unsigned addr);
    info_mem_t mem;
    mem.addr_dw = addr[63:2];
    mem.at = AT_UNTRANSLATED;
    return mem;
  endfunction

  function automatic logic [3:0] random_be();
    logic [3:0] be;
    be = 4'($urandom_range(1, 15));
    return be;
  endfunction

  // Reference byte count, written from the completion rules rather than shared
  function automatic int unsigned ref_byte_count(tlp_hdr_t req);
    int unsigned first;
    int unsigned last;
    first = 0;
    while (first < 4 && !req.first_be[first]) first++;
    if (req.len_dw == 1) begin
      if (req.first_be == 0) return 1;
      last = 3;
      while (!req.first_be[last]) last--;
      return last - first + 1;
    end
    last = 3;
    while (last > 0 && !req.last_be[last]) last--;
    return req.len_dw * 4 - first - (3 - last);
  endfunction

  function automatic int unsigned ref_lower_addr(tlp_hdr_t req);
    int unsigned first;
    info_mem_t   mem;
    mem   = info_mem_t'(req.info);
    first = 0;
    while (first < 4 && !req.first_be[first]) first++;
    if (first == 4) first = 0;
    return (int'(mem.addr_dw[4:0]) * 4) + first;
  endfunction

  int unsigned next_tag;

  assign req_gate = !(cut_mode && link_down);

  // TLPs cut off by link down, by key, and the bytes their writes would have set
  logic cut_keys[int unsigned];
  logic cut_bytes[longint unsigned];
  int unsigned cut_count;
  logic [1:0] lane_open;

  function automatic void cut_off(tlp_hdr_t hdr);
    info_mem_t mem;
    cut_keys[request_key(hdr)] = 1'b1;
    cut_count++;
    if (hdr.tlp_type == TLP_MWR) begin
      mem = info_mem_t'(hdr.info);
      for (int unsigned b = 0; b < 4 * int'(hdr.len_dw); b++) begin
        cut_bytes[{mem.addr_dw, 2'b00} + b] = 1'b1;
      end
    end
  endfunction

  // A start that link down kept out goes back to the front of the stream
  function automatic void give_back(tlp_t tlp);
    hdr_used -= 1;
    lines_used -= tlp_num_lines(tlp.hdr);
    stream.push_front(tlp);
  endfunction

  // Reset and link-down windows, in cycles
  localparam int unsigned ShareFunc = 1;
  localparam int unsigned OtherFunc = 0;
  localparam int unsigned CfgFunc = 3;
  localparam int unsigned FullFunc = 2;
  localparam int unsigned FuncShare = 96;
  localparam int unsigned TotalShare = 128;
  // The total that requests of a function with posted TLPs listed on their VC
  // may take, 128 less the completion reserve of 16
  localparam int unsigned ListedTotal = 112;
  localparam int unsigned FlrTotal = 136;
  // Units of the largest completion, which a held request needs to come back
  localparam int unsigned MaxUnits = 3;
  // Share tests enable every VF, for the many functions of +share=lists_first
  localparam int unsigned ShareVfs = NUM_FUNCTIONS - 1;
  localparam int unsigned RegDevCtl = 'h010;
  localparam int unsigned DevCtlResetBit = 15;
  string mode;
  logic all_ready;
  localparam int unsigned ResetFunc = 2;
  longint unsigned event_start;
  longint unsigned event_end;
  logic event_done;
  longint unsigned accept_cycle[int unsigned];
  longint unsigned inv_busy_at_accept[int unsigned];
  longint unsigned inv_port_busy;

  function automatic logic reset_mode();
    return mode == "reset" || mode == "reset_stall";
  endfunction

  // With +mode=share the test takes one function to its completion share, and
  // +share names what happens to its held requests
  string share_case;

  function automatic logic linkdown_mode();
    return mode == "linkdown"
        || (mode == "share" && share_case inside {"linkdown", "restamp_down", "down_reserved"});
  endfunction

  // Configuration requests of this function may be answered UR by the buffer
  function automatic logic ur_func(int unsigned func);
    return mode == "share" && share_case == "reset" && func == ShareFunc;
  endfunction

  function automatic logic flexible_func(int unsigned func);
    return reset_mode() && func == ResetFunc;
  endfunction

  // A request accepted before the link came back may be dropped unanswered.
  // The cycles of the link down are those in which the buffer saw it high.
  function automatic logic may_be_dropped(int unsigned key);
    return linkdown_mode() && accept_cycle.exists(key) && down_seen &&
        accept_cycle[key] <= down_last_cycle && event_done;
  endfunction

  function automatic int unsigned request_key(tlp_hdr_t hdr);
    return int'(hdr.gen) * 1024 + int'(hdr.tag);
  endfunction

  function automatic tlp_hdr_t base_hdr(tlp_type_e tlp_type, logic vc);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr.tlp_type = tlp_type;
    hdr.vc = vc;
    hdr.sh = 1'($urandom_range(0, 1));
    // Tag and generation together name a request uniquely for 16K requests
    hdr.tag = TAG_W'(next_tag % 1024);
    hdr.gen = GEN_W'(next_tag / 1024);
    hdr.req_id = 16'($urandom_range(0, 63));
    next_tag++;
    return hdr;
  endfunction

  function automatic longint unsigned bar_addr(int unsigned func, int unsigned offset);
    if (func == 0) return PfBase + offset;
    return VfBase + (longint'(func - 1) << VfLog2) + offset;
  endfunction

  function automatic logic flexible_addr(longint unsigned addr);
    return reset_mode() && addr >= bar_addr(ResetFunc, 0) && addr < bar_addr(ResetFunc + 1, 0);
  endfunction

  // Memory write of len DWs at a random DW inside a function's BAR
  function automatic void add_write(longint unsigned addr, int unsigned len, logic vc,
                                    logic expect_applied);
    tlp_t tlp;
    longint unsigned line_base;
    int unsigned start_dw;
    tlp.hdr = base_hdr(TLP_MWR, vc);
    tlp.hdr.len_dw = LEN_W'(len);
    tlp.hdr.first_be = random_be();
    tlp.hdr.last_be = (len == 1) ? 4'h0 : random_be();
    tlp.hdr.info = make_info(addr);
    line_base = addr & ~64'h7F;
    start_dw = int'(addr[6:2]);
    for (int unsigned l = 0; l < 4; l++) begin
      for (int unsigned i = 0; i < LINE_DW; i++) begin
        tlp.lines[l][32*i+:32] = $urandom();
      end
    end
    for (int unsigned k = 0; k < len; k++) begin
      int unsigned dw;
      logic [3:0] be;
      dw = start_dw + k;
      be = (k == 0) ? tlp.hdr.first_be : (k == len - 1) ? tlp.hdr.last_be : 4'hF;
      for (int unsigned b = 0; b < 4; b++) begin
        if (be[b] && expect_applied && !flexible_addr(addr)) begin
          ref_mem[line_base+dw*4+b] = tlp.lines[dw/32][32*(dw%32)+8*b+:8];
          history[line_base+dw*4+b].push_back('{stream.size(), ref_mem[line_base+dw*4+b]});
        end
      end
    end
    posted_sent[vc]++;
    stream.push_back(tlp);
    stream_tlps++;
  endfunction

  // Memory read; the completion carries the memory after every earlier write
  function automatic void add_read(longint unsigned addr, int unsigned len, logic vc,
                                   int unsigned completer, logic ur);
    tlp_t tlp;
    expect_cpl_t exp;
    tlp.hdr = base_hdr(TLP_MRD, vc);
    for (int unsigned l = 0; l < 4; l++) tlp.lines[l] = '0;
    tlp.hdr.len_dw = LEN_W'(len);
    tlp.hdr.first_be = random_be();
    tlp.hdr.last_be = (len == 1) ? 4'h0 : random_be();
    tlp.hdr.info = make_info(addr);
    exp.req = tlp.hdr;
    exp.completer = FUNC_W'(completer);
    exp.status = CPL_SC;
    exp.addr = addr & ~64'h3;
    exp.position = stream.size();
    exp.flexible = !ur && flexible_func(completer) && (addr & ~64'hFFFF) != SlverrBase &&
        (addr & ~64'hFFFF) != DecerrBase;
    if ((addr & ~64'hFFFF) == SlverrBase) exp.status = CPL_CA;
    if ((addr & ~64'hFFFF) == DecerrBase) exp.status = CPL_UR;
    if (ur) begin
      exp.status = CPL_UR;
      expect_ur[request_key(tlp.hdr)] = exp;
      expect_ur_errors++;
    end else begin
      expect_cpl[request_key(tlp.hdr)] = exp;
    end
    stream.push_back(tlp);
    stream_tlps++;
  endfunction

  function automatic void add_header_only(tlp_type_e tlp_type, logic vc, int unsigned target);
    tlp_t tlp;
    tlp.hdr = base_hdr(tlp_type, vc);
    tlp.hdr.info = 64'($urandom_range(0, 1023)) << 16 | 64'(target);
    if (tlp_type == TLP_MSG) begin
      info_msg_t msg;
      msg = '0;
      msg.target = FUNC_W'(target);
      msg.code = 8'($urandom_range(0, 255));
      tlp.hdr.info = msg;
      expect_msg[vc].push_back(tlp.hdr);
      posted_sent[vc]++;
    end else if (tlp_type == TLP_INV_REQ) begin
      expect_inv.push_back(tlp.hdr);
      posted_sent[vc]++;
    end else begin
      info_cfg_t cfg;
      cfg = '0;
      cfg.target = FUNC_W'(target);
      cfg.reg_num = 10'($urandom_range(0, 63));
      tlp.hdr.info = cfg;
      expect_cfg[vc].push_back(tlp.hdr);
    end
    for (int unsigned l = 0; l < 4; l++) tlp.lines[l] = '0;
    if (tlp_type == TLP_CFGWR) begin
      info_cfg_t cfg;
      tlp.hdr.len_dw = LEN_W'(1);
      tlp.hdr.first_be = 4'hF;
      tlp.lines[0][31:0] = $urandom();
      // Random writes never start a function reset, which add_flr_write does
      cfg = info_cfg_t'(tlp.hdr.info);
      if (int'(cfg.reg_num) == RegDevCtl) tlp.lines[0][DevCtlResetBit] = 1'b0;
      expect_cfg[vc][expect_cfg[vc].size()-1] = tlp.hdr;
      expect_cfg_data[request_key(tlp.hdr)] = tlp.lines[0][31:0];
    end
    stream.push_back(tlp);
    stream_tlps++;
  endfunction

  // Configuration write of DEVCTL with the function-reset bit set
  function automatic void add_flr_write(logic vc, int unsigned target);
    tlp_t tlp;
    info_cfg_t cfg;
    tlp.hdr = base_hdr(TLP_CFGWR, vc);
    cfg = '0;
    cfg.target = FUNC_W'(target);
    cfg.reg_num = 10'(RegDevCtl);
    tlp.hdr.info = cfg;
    tlp.hdr.len_dw = LEN_W'(1);
    tlp.hdr.first_be = 4'hF;
    for (int unsigned l = 0; l < 4; l++) tlp.lines[l] = '0;
    tlp.lines[0][31:0] = $urandom();
    tlp.lines[0][DevCtlResetBit] = 1'b1;
    expect_cfg[vc].push_back(tlp.hdr);
    expect_cfg_data[request_key(tlp.hdr)] = tlp.lines[0][31:0];
    flr_keys[request_key(tlp.hdr)] = 1'b1;
    stream.push_back(tlp);
    stream_tlps++;
  endfunction

  // Random traffic over the PF and the VFs, with a few unsupported requests.
  // With +inv=N about N percent of the TLPs are invalidations.
  logic inv_hold_mode;
  int unsigned inv_share;

  // Offset moved back so that len DWs from it end inside its aligned block. It
  // draws nothing, so the streams of the seeds stay as they were.
  function automatic int unsigned within_block(int unsigned offset, int unsigned len,
                                               int unsigned block);
    if (offset % block + 4 * len <= block) return offset;
    return offset - (offset % block + 4 * len - block);
  endfunction

  task automatic build_stream();
    for (int unsigned n = 0; n < num_tlps; n++) begin
      int unsigned kind;
      int unsigned func;
      int unsigned offset;
      int unsigned len;
      logic vc;
      if (inv_share != 0 && $urandom_range(0, 99) < inv_share) begin
        add_header_only(TLP_INV_REQ, 1'($urandom_range(0, 1)), $urandom_range(0, NumVfs));
        continue;
      end
      kind = $urandom_range(0, 99);
      func = $urandom_range(0, NumVfs);
      vc = 1'($urandom_range(0, 1));
      // Each VC has its own 4 KB of every BAR, so reads only follow writes of their VC
      offset = int'(vc) * 4096 + $urandom_range(0, 1023) * 4;
      if (kind < 45) begin
        len = $urandom_range(1, 128 - (offset / 4) % 128);
        add_write(bar_addr(func, offset), len, vc, 1'b1);
      end else if (kind < 85) begin
        len = $urandom_range(1, 64 - (offset / 4) % 64);
        add_read(bar_addr(func, offset), len, vc, func, 1'b0);
      end else if (kind < 88) begin
        add_read(SlverrBase + within_block(offset, 4, 256), 4, vc, 0, 1'b0);
      end else if (kind < 90) begin
        add_read(DecerrBase + within_block(offset, 2, 256), 2, vc, 0, 1'b0);
      end else if (kind < 92) begin
        add_read(NoBarAddr + offset, 1, vc, 0, 1'b1);
      end else if (kind < 93) begin
        add_write(NoBarAddr + within_block(offset, 8, 512), 8, vc, 1'b0);
        expect_ur_errors++;
      end else if (kind < 96) begin
        add_header_only(TLP_MSG, vc, func);
      end else if (kind < 98) begin
        add_header_only(TLP_CFGRD, vc, func);
      end else begin
        add_header_only(TLP_INV_REQ, vc, func);
      end
    end
  endtask

  // The unpacker drops a read of more than 256 bytes or across a 256-byte
  // boundary, and a write of more than 512 bytes or across a 512-byte
  // boundary, so no such request may reach the receive buffer here either.
  // The lanes check it where they record invalidations.
  function automatic logic request_fits(tlp_hdr_t hdr);
    info_mem_t mem;
    int unsigned first_byte;
    mem = info_mem_t'(hdr.info);
    first_byte = int'(mem.addr_dw[6:0]) * 4;
    if (hdr.tlp_type == TLP_MRD) return first_byte % 256 + 4 * int'(hdr.len_dw) <= 256;
    if (hdr.tlp_type == TLP_MWR) return first_byte + 4 * int'(hdr.len_dw) <= 512;
    return 1'b1;
  endfunction

  // Share stream. ShareFunc's completions stay in the transmit queues, so its
  // 256-byte reads (two units each) fill its share of 96 and the rest are
  // held. Requests of other functions follow on both VCs and must go through.
  localparam int unsigned ShareReads = 60;
  localparam int unsigned FullReads = 16;
  localparam int unsigned ShareReadUnits = 2;
  localparam int unsigned ShareBase = 8192;
  localparam longint unsigned TicketOffset = 16384;
  int unsigned share_keys[$];
  int unsigned other_keys[$];
  int unsigned held_cfg_key;
  int unsigned ticket_key;
  logic stream_open;
  // The held read whose order +share=held_order checks, while it is open, and
  // the units its function got back since it arrived
  int unsigned order_key;
  logic order_open;
  int signed order_units_back;
  int signed order_units_bound;
  // Window of +share=stall and +share=vc_lists
  logic stall_window;

  function automatic int unsigned last_key();
    return request_key(stream[stream.size()-1].hdr);
  endfunction

  function automatic logic restamp_case();
    return share_case inside {"restamp_reset", "restamp_down"};
  endfunction

  task automatic build_share_stream();
    // With +share=held_order or held_units the function fills its share with
    // one-line reads and the rest of the stream comes later
    if (share_case inside {"held_order", "held_units", "larger_head"}) begin
      for (int unsigned n = 0; n < FuncShare; n++) begin
        add_read(bar_addr(ShareFunc, ShareBase + n * LINE_BYTES), LINE_DW, 1'b0, ShareFunc,
                 1'b0);
        share_keys.push_back(last_key());
      end
      return;
    end
    // These cases send their whole stream later
    if (share_case inside {"vc_lists", "lists_first", "stall_half", "listed_vc"}) return;
    for (int unsigned n = 0; n < ShareReads; n++) begin
      add_read(bar_addr(ShareFunc, ShareBase + n * 256), 64, 1'b0, ShareFunc, 1'b0);
      share_keys.push_back(last_key());
    end
    // With +share=flr a second function takes the rest of the total on VC 1,
    // 32 units, in whichever order the two functions are served. The rest of
    // the stream comes later, as it does in the other cases that return here.
    if (share_case == "flr") begin
      for (int unsigned n = 0; n < FullReads; n++) begin
        add_read(bar_addr(FullFunc, ShareBase + n * 256), 64, 1'b1, FullFunc, 1'b0);
      end
      return;
    end
    if (share_case inside {"stall", "down_reserved"}) return;
    if (share_case == "cfg") begin
      add_header_only(TLP_CFGWR, 1'b0, ShareFunc);
      held_cfg_key = last_key();
    end else if (share_case == "reset") begin
      add_header_only(TLP_CFGRD, 1'b0, ShareFunc);
      held_cfg_key = last_key();
    end else if (share_case == "ticket" || share_case == "ticket_wait") begin
      // The read waits at its queue's head until the write ahead of it, which
      // the memory does not take yet, has finished
      add_write(bar_addr(ShareFunc, TicketOffset), 32, 1'b0, 1'b1);
      add_read(bar_addr(ShareFunc, TicketOffset), 32, 1'b0, ShareFunc, 1'b0);
      ticket_key = last_key();
      share_keys.push_back(ticket_key);
    end
    add_other_requests();
  endtask

  // Requests of other functions on both VCs
  task automatic add_other_requests();
    for (int unsigned n = 0; n < 8; n++) begin
      logic vc;
      vc = 1'(n % 2);
      // In the ticket cases VC 0 is held at the waiting read
      if (share_case == "ticket" || share_case == "ticket_wait") vc = 1'b1;
      add_read(bar_addr(OtherFunc, int'(vc) * 4096 + n * 256), $urandom_range(1, 64), vc,
               OtherFunc, 1'b0);
      other_keys.push_back(last_key());
    end
    add_header_only(TLP_CFGWR, 1'b1, CfgFunc);
    other_keys.push_back(last_key());
    add_header_only(TLP_CFGRD, 1'b1, CfgFunc);
    other_keys.push_back(last_key());
  endtask

  // Traffic of the next session, once the link is back
  task automatic add_new_session();
    for (int unsigned n = 0; n < 8; n++) begin
      add_read(bar_addr(ShareFunc, 32768 + n * 256), 64, 1'(n % 2), ShareFunc, 1'b0);
      add_read(bar_addr(OtherFunc, 8192 + n * 256), 64, 1'(n % 2), OtherFunc, 1'b0);
    end
    add_header_only(TLP_CFGWR, 1'b0, ShareFunc);
  endtask

  function automatic logic others_answered();
    foreach (other_keys[i]) begin
      if (expect_cpl.exists(other_keys[i])) return 1'b0;
      if (cfg_index(0, other_keys[i]) >= 0 || cfg_index(1, other_keys[i]) >= 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Reads of a function carried out on the AXI manager, by key
  longint unsigned read_taken[int unsigned];
  int unsigned share_reads_taken;

  always @(posedge clk) begin
    if (rst_n && mgr_rd_valid && mgr_rd_ready) begin
      logic [TICKET_W-1:0] gap;
      if (order_open && int'(mgr_rd.func) == ShareFunc && request_key(mgr_rd.hdr) > order_key)
      begin
        $error("read tag %0d of function %0d carried out before the held read tag %0d ahead of it",
               request_key(mgr_rd.hdr), ShareFunc, order_key);
        errors++;
      end
      if (order_open && request_key(mgr_rd.hdr) == order_key) begin
        $display("%s: read tag %0d carried out after %0d units came back, bound %0d", share_case,
                 order_key, order_units_back, order_units_bound);
        order_open = 1'b0;
      end
      if (stall_window && mgr_rd.hdr.vc == 1'b0
          && (int'(mgr_rd.func) == ShareFunc || int'(mgr_rd.func) == FullFunc)) begin
        $error("read tag %0d of function %0d carried out on VC 0 while the function is stalled",
               request_key(mgr_rd.hdr), mgr_rd.func);
        errors++;
      end
      read_taken[request_key(mgr_rd.hdr)] = cycle;
      if (int'(mgr_rd.func) == ShareFunc) share_reads_taken++;
      // The read of the ticket case was held once its write was done, so it
      // comes with a ticket already reached
      gap = p_retired[mgr_rd.hdr.vc] - mgr_rd.ticket;
      if (mode == "share" && share_case == "ticket" && request_key(mgr_rd.hdr) == ticket_key
          && gap[TICKET_W-1]) begin
        $error("held read offered with a ticket not yet reached");
        errors++;
      end
    end
  end

  task automatic share_events();
    longint unsigned give_up;
    if (share_case inside {"flr", "held_order", "held_units", "stall", "stall_half", "vc_lists",
                           "lists_first", "down_reserved", "listed_vc", "larger_head"}) begin
      unique case (share_case)
        "listed_vc": listed_vc_events();
        "larger_head": larger_head_events();
        "flr": flr_events();
        "held_order": held_order_events();
        "held_units": held_units_events();
        "stall": stall_events();
        "stall_half": stall_half_events();
        "vc_lists": vc_lists_events();
        "lists_first": lists_first_events();
        default: down_reserved_events();
      endcase
      event_done = 1'b1;
      return;
    end
    if (!(share_case inside {"linkdown", "restamp_reset", "restamp_down"})) stream_open = 1'b0;
    if (share_case == "ticket" || share_case == "ticket_wait") w_stall = 1'b1;
    give_up = cycle + 4000;
    while (!others_answered() && cycle < give_up) @(posedge clk);
    if (!others_answered()) begin
      $error("requests of other functions not answered while function %0d is at its share",
             ShareFunc);
      errors++;
    end
    repeat (50) @(posedge clk);

    // The function holds so much of its share that its next read of two units
    // would pass it, and nothing more goes out
    $display("share: function %0d holds %0d units with %0d of its %0d reads carried out",
             ShareFunc, outstanding[ShareFunc], share_reads_taken, share_keys.size());
    if (outstanding[ShareFunc] + 2 <= int'(FuncShare) || share_reads_taken >= share_keys.size())
    begin
      $error("function %0d is not held at its share", ShareFunc);
      errors++;
    end
    if ((share_case == "cfg" || share_case == "reset") && cfg_seen.exists(held_cfg_key)) begin
      $error("configuration request of function %0d carried out beyond its share", ShareFunc);
      errors++;
    end

    if (share_case == "ticket") begin
      if (read_taken.exists(ticket_key)) begin
        $error("read behind a write carried out beyond its share");
        errors++;
      end
      w_stall = 1'b0;
      repeat (200) @(posedge clk);
      if (read_taken.exists(ticket_key)) begin
        $error("read carried out beyond its share once its ticket was reached");
        errors++;
      end
      release_withheld();
    end else if (share_case == "ticket_wait") begin
      // Room comes back while the write still waits. The function's held reads
      // are still ahead of the read, so it waits at its queue's head until the
      // write is done and is then held behind them.
      if (read_taken.exists(ticket_key)) begin
        $error("read behind a write carried out beyond its share");
        errors++;
      end
      release_withheld();
      repeat (200) @(posedge clk);
      w_stall = 1'b0;
    end else if (share_case == "linkdown") begin
      int unsigned down_cycles;
      if (!$value$plusargs("down=%d", down_cycles)) down_cycles = 8;
      link_down <= 1'b1;
      event_start = cycle;
      // The transmit queues drop the old session's completions
      release_withheld();
      repeat (down_cycles) @(posedge clk);
      link_down <= 1'b0;
      event_end  = cycle;
      event_done = 1'b1;
      repeat (20) @(posedge clk);
      add_new_session();
      stream_open = 1'b0;
    end else if (share_case == "reset") begin
      reset_share_func();
      repeat (20) @(posedge clk);
      release_withheld();
    end else if (restamp_case()) begin
      restamp_events();
    end else begin
      release_withheld();
    end
    event_done = 1'b1;
  endtask

  // A reset of the share function that lasts StallResetCycles. Its reads not
  // yet carried out were queued before the reset, so they are answered UR, and
  // any still in the AXI manager may be either. The function must read idle
  // within StallIdleBound cycles.
  task automatic reset_share_func();
    longint unsigned idle_at;
    int unsigned quiet;
    func_in_reset[ShareFunc] <= 1'b1;
    event_start = cycle;
    foreach (share_keys[i]) begin
      int unsigned key;
      key = share_keys[i];
      if (!expect_cpl.exists(key)) continue;
      if (read_taken.exists(key)) begin
        expect_cpl[key].flexible = 1'b1;
      end else begin
        expect_ur[key] = expect_cpl[key];
        expect_ur[key].status = CPL_UR;
        expect_cpl.delete(key);
      end
    end
    idle_at = 0;
    quiet = 0;
    repeat (StallResetCycles) begin
      @(posedge clk);
      quiet = (buf_busy[ShareFunc] || mgr_busy[ShareFunc]) ? 0 : quiet + 1;
      if (quiet == QuietCycles && idle_at == 0) idle_at = cycle;
    end
    $display("share: function %0d idle %0d cycles after its reset began, %0d units held",
             ShareFunc, idle_at - event_start, outstanding[ShareFunc]);
    if (idle_at == 0 || idle_at > event_start + StallIdleBound) begin
      $error("function %0d with held requests was first idle at cycle %0d, its reset began at %0d",
             ShareFunc, idle_at, event_start);
      errors++;
    end
    func_in_reset[ShareFunc] <= 1'b0;
    event_end = cycle;
  endtask

  // Held requests that come back while the VC 0 queue cannot move. First the
  // share function writes more TLPs than half the range of the buffer's record
  // numbers, so the held reads' first numbers no longer order them against the
  // function's reset. The function is then stalled on VC 0 while its units
  // come back, so its reads stay held and the PF has the room to fill the AXI
  // manager's slots while the memory holds R, with more reads waiting in front
  // of the queue. Once the stall ends the held reads are linked in again
  // behind the waiting reads. A reset of the function begins and ends
  // (+share=restamp_reset), or
  // the link goes down (+share=restamp_down), before the memory goes on, so
  // these reads must be answered UR or dropped.
  localparam int unsigned RestampWrites = 600;
  localparam int unsigned RestampWriteBase = 49152;
  localparam int unsigned StallReads = 44;
  localparam int unsigned StallBase = 12288;
  // Cycles from a change of the stall bits to the buffer's decisions, with margin
  localparam int unsigned StallLatency = 4;
  int unsigned backs;

  always @(posedge clk) begin
    if (rst_n && u_buffer.back) backs++;
  end

  task automatic restamp_events();
    longint unsigned give_up;
    int unsigned last_stall_key;
    int unsigned taken_before;
    int unsigned backs_before;
    int unsigned held_reads;
    for (int unsigned n = 0; n < RestampWrites; n++) begin
      add_write(bar_addr(ShareFunc, RestampWriteBase + (n % 256) * 4), 1, 1'b1, 1'b1);
    end
    give_up = cycle + 8000;
    while (p_retired[1] != TICKET_W'(posted_sent[1]) && cycle < give_up) @(posedge clk);
    if (cycle >= give_up) begin
      $error("the writes of function %0d did not finish", ShareFunc);
      errors++;
    end

    posted_stall[0][ShareFunc] <= 1'b1;
    repeat (StallLatency) @(posedge clk);
    taken_before = share_reads_taken;
    release_withheld();
    give_up = cycle + 2000;
    while (outstanding[ShareFunc] != 0 && cycle < give_up) @(posedge clk);
    repeat (50) @(posedge clk);
    if (outstanding[ShareFunc] != 0 || share_reads_taken != taken_before) begin
      $error("function %0d stalled with %0d units held, %0d held reads carried out", ShareFunc,
             outstanding[ShareFunc], share_reads_taken - taken_before);
      errors++;
    end

    r_stall = 1'b1;
    for (int unsigned n = 0; n < StallReads; n++) begin
      add_read(bar_addr(OtherFunc, StallBase + n * 128), 32, 1'b0, OtherFunc, 1'b0);
    end
    last_stall_key = last_key();
    give_up = cycle + 4000;
    while (!(accept_cycle.exists(last_stall_key) && arvalid && !arready && mgr_rd_valid
             && !mgr_rd_ready) && cycle < give_up) begin
      @(posedge clk);
    end
    if (cycle >= give_up) begin
      $error("the read slots could not be filled");
      errors++;
    end
    repeat (20) @(posedge clk);

    held_reads = share_keys.size() - FuncShare / ShareReadUnits;
    taken_before = share_reads_taken;
    backs_before = backs;
    posted_stall[0][ShareFunc] <= 1'b0;
    give_up = cycle + 2000;
    while (backs - backs_before < held_reads && cycle < give_up) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("restamp: %0d held reads came back behind the waiting reads of the PF",
             backs - backs_before);
    if (backs - backs_before != held_reads || share_reads_taken != taken_before) begin
      $error("%0d of %0d held reads came back and %0d went on before the %s",
             backs - backs_before, held_reads, share_reads_taken - taken_before,
             (share_case == "restamp_reset") ? "reset" : "link down");
      errors++;
    end

    if (share_case == "restamp_reset") begin
      reset_share_func();
      repeat (20) @(posedge clk);
      r_stall = 1'b0;
    end else begin
      link_down <= 1'b1;
      event_start = cycle;
      repeat (8) @(posedge clk);
      link_down <= 1'b0;
      event_end  = cycle;
      event_done = 1'b1;
      repeat (20) @(posedge clk);
      r_stall = 1'b0;
      add_new_session();
    end
    stream_open = 1'b0;
  endtask

  // Function-reset writes to the share function while it holds its share and
  // FullFunc the rest of the total, 128 units in all. The first eight are
  // carried out at once and take the total to 136, the last two wait for room,
  // and a configuration write to CfgFunc sent before them is held at the total
  // of 128 throughout.
  localparam int unsigned FlrWrites = 10;
  localparam int unsigned FlrBound = 100;
  localparam int unsigned FlrWait = 400;

  task automatic flr_events();
    longint unsigned give_up;
    int unsigned flr_sent[$];
    int unsigned carried;
    give_up = cycle + 4000;
    while (!(outstanding[ShareFunc] == FuncShare
             && outstanding[FullFunc] == TotalShare - FuncShare) && cycle < give_up) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    $display("flr: functions %0d and %0d hold %0d and %0d units, %0d in all", ShareFunc,
             FullFunc, outstanding[ShareFunc], outstanding[FullFunc], total_outstanding());
    if (total_outstanding() != int'(TotalShare)) begin
      $error("functions %0d and %0d did not fill the total of %0d", ShareFunc, FullFunc,
             TotalShare);
      errors++;
    end

    add_header_only(TLP_CFGWR, 1'b0, CfgFunc);
    held_cfg_key = last_key();
    for (int unsigned k = 0; k < FlrWrites; k++) begin
      add_flr_write(1'(k % 2), ShareFunc);
      flr_sent.push_back(last_key());
    end
    stream_open = 1'b0;
    while (!accept_cycle.exists(flr_sent[FlrWrites-1])) @(posedge clk);
    repeat (FlrWait) @(posedge clk);

    carried = 0;
    foreach (flr_sent[i]) begin
      int unsigned key;
      key = flr_sent[i];
      if (!cfg_seen.exists(key)) continue;
      carried++;
      if (cfg_seen[key] - accept_cycle[key] > FlrBound) begin
        $error("function-reset write tag %0d carried out %0d cycles after it arrived", key,
               cfg_seen[key] - accept_cycle[key]);
        errors++;
      end
    end
    $display("flr: %0d of %0d function-reset writes carried out, %0d units held in all",
             carried, FlrWrites, total_outstanding());
    if (carried != FlrTotal - TotalShare || total_outstanding() != int'(FlrTotal)) begin
      $error("%0d function-reset writes carried out at the total, expected %0d", carried,
             FlrTotal - TotalShare);
      errors++;
    end
    if (cfg_seen.exists(held_cfg_key)) begin
      $error("configuration write of function %0d carried out at the total of %0d", CfgFunc,
             TotalShare);
      errors++;
    end
    release_withheld();
  endtask

  // Held requests in arrival order. The share function holds its share in
  // one-line reads when a two-line read arrives, and one-line reads follow it
  // while the testbench gives the function's units back one at a time, more
  // slowly than the reads arrive. The two-line read must be carried out before
  // every read of its function that arrived after it. Nothing of the function
  // waits ahead of it, so it must also be carried out once the units given
  // back leave room for its own two units in the share, and before the next
  // unit comes back.
  localparam int unsigned OrderLaterReads = 24;
  localparam int unsigned OrderArrivalGap = 40;
  localparam int unsigned OrderGiveGap = 150;
  localparam int unsigned OrderReadLine = 128;
  int unsigned trickle_gap;

  // Held lists ahead of new requests. ListsFuncs functions fill the total
  // with one-unit reads on both VCs, their completions come back one every
  // ListsGiveGap cycles, and each unit that comes back brings a new one-unit
  // read, so the total stays at 128. A two-unit read of the share function
  // that arrives then is held for the total, and each unit that comes back
  // could go to a one-unit read at once. It must be carried out within
  // ListsBound cycles, a round of the round robin over the other functions'
  // lists at a list for each unit that comes back, and the pipeline's fill.
  localparam int unsigned ListsFirstFunc = 2;
  localparam int unsigned ListsFuncs = 43;
  localparam int unsigned ListsFill = 3;
  localparam int unsigned ListsReads = 800;
  localparam int unsigned ListsGiveGap = 4;
  localparam int unsigned ListsFillCycles = 100;
  localparam int unsigned ListsBound = NUM_VCS * ListsFuncs * ListsGiveGap + ListsFillCycles;
  int unsigned lists_sent;
  logic lists_refill;

  function automatic void add_list_read();
    int unsigned func;
    int unsigned line;
    func = ListsFirstFunc + lists_sent % ListsFuncs;
    line = lists_sent / ListsFuncs;
    add_read(bar_addr(func, ShareBase + line * LINE_BYTES), LINE_DW / 2, 1'((func + line) % 2),
             func, 1'b0);
    lists_sent++;
  endfunction

  // With trickle_gap set, one completion of a function kept back leaves every
  // trickle_gap cycles. With lists_refill set, each unit of the one-unit
  // reads of +share=lists_first that comes back brings a new read.
  always @(posedge clk) begin
    if (rst_n && trickle_gap != 0 && cycle % trickle_gap == 0 && withheld.size() != 0) begin
      gives.push_back(withheld.pop_front());
    end
    if (lists_refill && share_done && int'(share_done_func) != ShareFunc
        && lists_sent < ListsReads) begin
      add_list_read();
    end
  end

  task automatic held_order_events();
    longint unsigned give_up;
    int unsigned last_later_key;
    give_up = cycle + 4000;
    while (outstanding[ShareFunc] != int'(FuncShare) && cycle < give_up) @(posedge clk);
    repeat (50) @(posedge clk);
    if (outstanding[ShareFunc] != int'(FuncShare)) begin
      $error("function %0d holds %0d units, not its share", ShareFunc, outstanding[ShareFunc]);
      errors++;
    end

    add_read(bar_addr(ShareFunc, ShareBase + OrderReadLine * LINE_BYTES), 2 * LINE_DW, 1'b0,
             ShareFunc, 1'b0);
    order_key = last_key();
    while (!accept_cycle.exists(order_key)) @(posedge clk);
    order_units_bound = outstanding[ShareFunc] - int'(FuncShare - ShareReadUnits);
    order_units_back = 0;
    order_open = 1'b1;
    trickle_gap = OrderGiveGap;
    for (int unsigned k = 0; k < OrderLaterReads; k++) begin
      repeat (OrderArrivalGap) @(posedge clk);
      add_read(bar_addr(ShareFunc, ShareBase + (OrderReadLine + 2 + k) * LINE_BYTES), LINE_DW,
               1'b0, ShareFunc, 1'b0);
    end
    last_later_key = last_key();
    while (!accept_cycle.exists(last_later_key)) @(posedge clk);
    repeat (OrderArrivalGap) @(posedge clk);
    trickle_gap = 0;
    if (order_open) begin
      $error("held read tag %0d not carried out after %0d units came back", order_key,
             order_units_back);
      errors++;
      order_open = 1'b0;
    end
    release_withheld();
    stream_open = 1'b0;
  endtask

  // Held requests of one and two units. The share function holds its share in
  // one-line reads, and each read of HeldUnitsSizes arrives alone and is held.
  // The testbench gives the function's units back one at a time, and each
  // read must be carried out once the units given back leave room for its own
  // units in the share, and before the next unit comes back.
  localparam int unsigned HeldUnitsSizes[5] = '{1, 2, 1, 1, 2};
  localparam int unsigned HeldUnitsLine = 160;

  task automatic held_units_events();
    longint unsigned give_up;
    for (int unsigned n = 0; n < $size(HeldUnitsSizes); n++) begin
      int unsigned units;
      units = HeldUnitsSizes[n];
      give_up = cycle + 4000;
      while (outstanding[ShareFunc] != int'(FuncShare) && cycle < give_up) @(posedge clk);
      repeat (50) @(posedge clk);
      if (outstanding[ShareFunc] != int'(FuncShare)) begin
        $error("function %0d holds %0d units, not its share", ShareFunc, outstanding[ShareFunc]);
        errors++;
      end

      // A one-unit read asks for half a line, a two-unit read for two lines
      add_read(bar_addr(ShareFunc, ShareBase + (HeldUnitsLine + 2 * n) * LINE_BYTES),
               (units == 1) ? LINE_DW / 2 : 2 * LINE_DW, 1'b0, ShareFunc, 1'b0);
      order_key = last_key();
      while (!accept_cycle.exists(order_key)) @(posedge clk);
      repeat (OrderArrivalGap) @(posedge clk);
      if (read_taken.exists(order_key)) begin
        $error("read tag %0d of %0d units carried out beyond its function's share", order_key,
               units);
        errors++;
      end
      order_units_bound = outstanding[ShareFunc] - int'(FuncShare - units);
      order_units_back = 0;
      order_open = 1'b1;
      trickle_gap = OrderGiveGap;
      give_up = cycle + OrderGiveGap * (MaxUnits + 2);
      while (order_open && cycle < give_up) @(posedge clk);
      trickle_gap = 0;
      if (order_open) begin
        $error("held read tag %0d of %0d units not carried out after %0d units came back",
               order_key, units, order_units_back);
        errors++;
        order_open = 1'b0;
      end
    end
    release_withheld();
    stream_open = 1'b0;
  endtask

  // Stalled functions. The share function holds its share with reads held
  // when the transmit queues report it stalled on VC 0, and its units come
  // back during the stall. FullFunc is stalled on VC 0 as well and sends reads
  // and a function-reset write on VC 0. No read of either function on VC 0
  // may be carried out while the stall lasts, the function-reset write and the
  // requests of the PF and CfgFunc must be, and the held reads follow once the
  // stall ends.
  localparam int unsigned StallCycles = 1500;

  task automatic stall_events();
    longint unsigned give_up;
    int unsigned flr_key;
    give_up = cycle + 4000;
    while (outstanding[ShareFunc] != int'(FuncShare) && cycle < give_up) @(posedge clk);
    repeat (50) @(posedge clk);
    if (outstanding[ShareFunc] != int'(FuncShare)) begin
      $error("function %0d holds %0d units, not its share", ShareFunc, outstanding[ShareFunc]);
      errors++;
    end

    posted_stall[0][ShareFunc] <= 1'b1;
    posted_stall[0][FullFunc]  <= 1'b1;
    repeat (StallLatency) @(posedge clk);
    stall_window = 1'b1;
    for (int unsigned n = 0; n < 4; n++) begin
      add_read(bar_addr(FullFunc, ShareBase + n * 256), 64, 1'b0, FullFunc, 1'b0);
    end
    add_flr_write(1'b0, FullFunc);
    flr_key = last_key();
    for (int unsigned n = 0; n < 8; n++) begin
      logic vc;
      vc = 1'(n % 2);
      add_read(bar_addr(OtherFunc, int'(vc) * 4096 + n * 256), $urandom_range(1, 64), vc,
               OtherFunc, 1'b0);
      other_keys.push_back(last_key());
    end
    add_header_only(TLP_CFGWR, 1'b0, CfgFunc);
    other_keys.push_back(last_key());
    add_header_only(TLP_CFGRD, 1'b1, CfgFunc);
    other_keys.push_back(last_key());
    release_withheld();
    repeat (StallCycles) @(posedge clk);

    if (!others_answered()) begin
      $error("requests of other functions not answered while functions %0d and %0d are stalled",
             ShareFunc, FullFunc);
      errors++;
    end
    if (!cfg_seen.exists(flr_key) || cfg_seen[flr_key] - accept_cycle[flr_key] > FlrBound) begin
      $error("function-reset write tag %0d of a stalled function not carried out within %0d cycles",
             flr_key, FlrBound);
      errors++;
    end
    $display("stall: %0d of %0d reads of function %0d carried out during the stall", share_reads_taken,
             share_keys.size(), ShareFunc);
    stall_window = 1'b0;
    posted_stall <= '0;
    stream_open = 1'b0;
  endtask

  // Half of the total for stalled functions. The share function is stalled on
  // VC 0 and sends reads of one or two units there, which are carried out
  // while the total stays within StallTotal and held from the first that
  // would pass it, with the rest behind it. FullFunc, not stalled, then sends
  // reads on VC 0 that are carried out while the total stays within 128. No
  // unit comes back until the stall ends, so which reads go follows from the
  // testbench's own units of each read.
  localparam int unsigned StallTotal = 64;
  localparam int unsigned HalfReads = 40;
  localparam int unsigned HalfOtherReads = 60;
  localparam int unsigned HalfSettle = 300;
  localparam int unsigned HalfAfter = 1000;

  // Reads of the list carried out, and the units of its longest prefix that
  // stays within the limit on top of the units already held
  function automatic int unsigned prefix_units(tlp_hdr_t hdrs[$], int unsigned base,
                                               int unsigned limit, output int unsigned count);
    int unsigned sum;
    sum = base;
    count = 0;
    foreach (hdrs[i]) begin
      if (sum + request_units(hdrs[i]) > limit) break;
      sum += request_units(hdrs[i]);
      count++;
    end
    return sum - base;
  endfunction

  task automatic check_half_reads(string who, tlp_hdr_t hdrs[$], int unsigned expect_count);
    int unsigned wrong;
    wrong = 0;
    foreach (hdrs[i]) begin
      if (read_taken.exists(request_key(hdrs[i])) != (i < expect_count)) wrong++;
    end
    if (wrong != 0) begin
      $error("%0d reads of %s carried out or held against the first %0d of %0d expected to go",
             wrong, who, expect_count, hdrs.size());
      errors++;
    end
  endtask

  task automatic stall_half_events();
    tlp_hdr_t stalled_hdrs[$];
    tlp_hdr_t other_hdrs[$];
    int unsigned stalled_count;
    int unsigned stalled_units;
    int unsigned other_count;
    int unsigned other_units;
    int unsigned offset;
    longint unsigned give_up;
    withhold_funcs[FullFunc] = 1'b1;
    posted_stall[0][ShareFunc] <= 1'b1;
    repeat (StallLatency) @(posedge clk);

    for (int unsigned n = 0; n < HalfReads; n++) begin
      offset = $urandom_range(0, LINE_DW - 1);
      add_read(bar_addr(ShareFunc, ShareBase + n * 512 + offset * 4),
               $urandom_range(1, 2 * LINE_DW - offset), 1'b0, ShareFunc, 1'b0);
      stalled_hdrs.push_back(stream[stream.size()-1].hdr);
    end
    stalled_units = prefix_units(stalled_hdrs, 0, StallTotal, stalled_count);
    while (!accept_cycle.exists(request_key(stalled_hdrs[HalfReads-1]))) @(posedge clk);
    repeat (HalfSettle) @(posedge clk);
    $display("stall_half: %0d of %0d reads of stalled function %0d carried out, %0d units held, %0d expected from %0d reads",
             share_reads_taken, HalfReads, ShareFunc, outstanding[ShareFunc], stalled_units,
             stalled_count);
    check_half_reads("the stalled function", stalled_hdrs, stalled_count);
    if (outstanding[ShareFunc] != int'(stalled_units)) begin
      $error("stalled function %0d holds %0d units, expected %0d", ShareFunc,
             outstanding[ShareFunc], stalled_units);
      errors++;
    end

    for (int unsigned n = 0; n < HalfOtherReads; n++) begin
      offset = $urandom_range(0, LINE_DW - 1);
      add_read(bar_addr(FullFunc, ShareBase + n * 512 + offset * 4),
               $urandom_range(1, 2 * LINE_DW - offset), 1'b0, FullFunc, 1'b0);
      other_hdrs.push_back(stream[stream.size()-1].hdr);
    end
    other_units = prefix_units(other_hdrs, stalled_units, TotalShare, other_count);
    while (!accept_cycle.exists(request_key(other_hdrs[HalfOtherReads-1]))) @(posedge clk);
    repeat (HalfSettle) @(posedge clk);
    $display("stall_half: function %0d holds %0d units, %0d in all, %0d expected from %0d of %0d reads",
             FullFunc, outstanding[FullFunc], total_outstanding(), other_units, other_count,
             HalfOtherReads);
    check_half_reads("the function not stalled", other_hdrs, other_count);
    if (outstanding[FullFunc] != int'(other_units)
        || total_outstanding() != int'(stalled_units + other_units)) begin
      $error("function %0d holds %0d units and all %0d, expected %0d and %0d", FullFunc,
             outstanding[FullFunc], total_outstanding(), other_units,
             stalled_units + other_units);
      errors++;
    end

    // The held reads follow once the stall ends and the units come back
    posted_stall <= '0;
    release_withheld();
    give_up = cycle + HalfAfter;
    while ((stalled_hdrs.size() != 0 || other_hdrs.size() != 0) && cycle < give_up) begin
      if (stalled_hdrs.size() != 0 && read_taken.exists(request_key(stalled_hdrs[0]))) begin
        void'(stalled_hdrs.pop_front());
      end else if (other_hdrs.size() != 0 && read_taken.exists(request_key(other_hdrs[0]))) begin
        void'(other_hdrs.pop_front());
      end else begin
        @(posedge clk);
      end
    end
    if (stalled_hdrs.size() + other_hdrs.size() != 0) begin
      $error("%0d held reads not carried out within %0d cycles of the stall's end",
             stalled_hdrs.size() + other_hdrs.size(), HalfAfter);
      errors++;
    end
    stream_open = 1'b0;
  endtask

  // Posted TLPs listed per VC. FullFunc has posted TLPs listed on VC 0 and
  // none on VC 1. The share function takes its share of 96 units, and FullFunc
  // then sends ListedReads two-unit reads on VC 0, of which those that keep
  // the total within 112 are carried out and the rest held. As many two-unit
  // reads on VC 1 follow and are carried out while the total stays within
  // 128, while its VC 0 list still waits. No unit comes back until the end, so
  // which reads go follows from the testbench's own units of each read.
  localparam int unsigned ListedReads = (TotalShare - FuncShare) / ShareReadUnits;
  localparam int unsigned ListedSettle = 300;
  localparam int unsigned ListedAfter = 1000;

  task automatic listed_vc_events();
    tlp_hdr_t vc0_hdrs[$];
    tlp_hdr_t vc1_hdrs[$];
    int unsigned vc0_count;
    int unsigned vc0_units;
    int unsigned vc1_count;
    int unsigned vc1_units;
    longint unsigned give_up;
    withhold_funcs[FullFunc] = 1'b1;
    posted_listed[0][FullFunc] <= 1'b1;
    for (int unsigned n = 0; n < FuncShare / ShareReadUnits; n++) begin
      add_read(bar_addr(ShareFunc, ShareBase + n * 256), 64, 1'b0, ShareFunc, 1'b0);
    end
    give_up = cycle + 4000;
    while (outstanding[ShareFunc] != int'(FuncShare) && cycle < give_up) @(posedge clk);
    if (outstanding[ShareFunc] != int'(FuncShare)) begin
      $error("function %0d holds %0d units, not its share", ShareFunc, outstanding[ShareFunc]);
      errors++;
    end

    for (int unsigned n = 0; n < ListedReads; n++) begin
      add_read(bar_addr(FullFunc, ShareBase + n * 256), 64, 1'b0, FullFunc, 1'b0);
      vc0_hdrs.push_back(stream[stream.size()-1].hdr);
    end
    vc0_units = prefix_units(vc0_hdrs, FuncShare, ListedTotal, vc0_count);
    while (!accept_cycle.exists(request_key(vc0_hdrs[ListedReads-1]))) @(posedge clk);
    repeat (ListedSettle) @(posedge clk);
    check_half_reads("a function on its VC with posted TLPs listed", vc0_hdrs, vc0_count);

    for (int unsigned n = 0; n < ListedReads; n++) begin
      add_read(bar_addr(FullFunc, 4096 + n * 256), 64, 1'b1, FullFunc, 1'b0);
      vc1_hdrs.push_back(stream[stream.size()-1].hdr);
    end
    vc1_units = prefix_units(vc1_hdrs, FuncShare + vc0_units, TotalShare, vc1_count);
    while (!accept_cycle.exists(request_key(vc1_hdrs[ListedReads-1]))) @(posedge clk);
    repeat (ListedSettle) @(posedge clk);
    $display("listed_vc: function %0d holds %0d units, %0d in all, %0d expected on VC 0 and %0d on VC 1",
             FullFunc, outstanding[FullFunc], total_outstanding(), vc0_units, vc1_units);
    check_half_reads("a function on its VC without posted TLPs listed", vc1_hdrs, vc1_count);
    check_half_reads("a function on its VC with posted TLPs listed", vc0_hdrs, vc0_count);
    if (outstanding[FullFunc] != int'(vc0_units + vc1_units)) begin
      $error("function %0d holds %0d units, expected %0d", FullFunc, outstanding[FullFunc],
             vc0_units + vc1_units);
      errors++;
    end

    // The held reads follow once the units come back
    posted_listed <= '0;
    release_withheld();
    give_up = cycle + ListedAfter;
    while (cycle < give_up && !(read_taken.exists(request_key(vc0_hdrs[ListedReads-1]))
                                && read_taken.exists(request_key(vc1_hdrs[ListedReads-1])))) begin
      @(posedge clk);
    end
    check_half_reads("a function on VC 0 after the units came back", vc0_hdrs, ListedReads);
    check_half_reads("a function on VC 1 after the units came back", vc1_hdrs, ListedReads);
    stream_open = 1'b0;
  endtask

  // The larger head of a function. The share function holds its share in
  // one-line reads, a two-unit read of it on VC 0 is held, and then
  // LargerReads one-unit reads of it on VC 1 are held too. Its units come
  // back one at a time. Once two units are back both lists fit, and the round
  // robin may send one one-unit read ahead, so the two-unit read must be
  // carried out within three units back, and the one-unit reads after it.
  localparam int unsigned LargerReads = 16;
  localparam int unsigned LargerArrivalGap = 10;
  localparam int unsigned LargerBound = ShareReadUnits + 1;
  localparam int unsigned LargerAfter = 8000;
  int unsigned larger_key;
  logic larger_open;
  int unsigned larger_units_back;
  int unsigned larger_passed;

  task automatic larger_head_events();
    longint unsigned give_up;
    int unsigned vc1_keys[$];
    give_up = cycle + 4000;
    while (outstanding[ShareFunc] != int'(FuncShare) && cycle < give_up) @(posedge clk);
    repeat (50) @(posedge clk);
    if (outstanding[ShareFunc] != int'(FuncShare)) begin
      $error("function %0d holds %0d units, not its share", ShareFunc, outstanding[ShareFunc]);
      errors++;
    end

    add_read(bar_addr(ShareFunc, ShareBase + HeldUnitsLine * LINE_BYTES), 2 * LINE_DW, 1'b0,
             ShareFunc, 1'b0);
    larger_key = last_key();
    while (!accept_cycle.exists(larger_key)) @(posedge clk);
    for (int unsigned n = 0; n < LargerReads; n++) begin
      repeat (LargerArrivalGap) @(posedge clk);
      add_read(bar_addr(ShareFunc, 4096 + n * LINE_BYTES), LINE_DW / 2, 1'b1, ShareFunc, 1'b0);
      vc1_keys.push_back(last_key());
    end
    while (!accept_cycle.exists(vc1_keys[LargerReads-1])) @(posedge clk);
    repeat (OrderArrivalGap) @(posedge clk);
    if (read_taken.exists(larger_key) || share_reads_taken != FuncShare) begin
      $error("function %0d took reads beyond its share", ShareFunc);
      errors++;
    end

    larger_units_back = 0;
    larger_passed = 0;
    larger_open = 1'b1;
    trickle_gap = OrderGiveGap;
    give_up = cycle + OrderGiveGap * (LargerBound + 2);
    while (larger_open && cycle < give_up) @(posedge clk);
    if (larger_open) begin
      $error("two-unit read tag %0d of function %0d not carried out after %0d units came back",
             larger_key, ShareFunc, larger_units_back);
      errors++;
      larger_open = 1'b0;
    end
    give_up = cycle + LargerAfter;
    while (vc1_keys.size() != 0 && cycle < give_up) begin
      if (read_taken.exists(vc1_keys[0])) void'(vc1_keys.pop_front());
      else @(posedge clk);
    end
    trickle_gap = 0;
    if (vc1_keys.size() != 0) begin
      $error("%0d one-unit reads of function %0d on VC 1 not carried out", vc1_keys.size(),
             ShareFunc);
      errors++;
    end
    release_withheld();
    stream_open = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && larger_open) begin
      if (share_done && int'(share_done_func) == ShareFunc) begin
        larger_units_back += int'(share_done_units);
      end
      if (mgr_rd_valid && mgr_rd_ready && int'(mgr_rd.func) == ShareFunc) begin
        if (request_key(mgr_rd.hdr) == larger_key) begin
          $display("larger_head: read tag %0d carried out after %0d units came back, %0d one-unit reads before it",
                   larger_key, larger_units_back, larger_passed);
          larger_open = 1'b0;
          if (larger_passed > 1) begin
            $error("%0d one-unit reads of function %0d went ahead of its two-unit read",
                   larger_passed, ShareFunc);
            errors++;
          end
        end else begin
          larger_passed++;
        end
      end
      if (larger_open && larger_units_back > LargerBound) begin
        $error("%0d units of function %0d came back and its two-unit read tag %0d is not carried out",
               larger_units_back, ShareFunc, larger_key);
        errors++;
        larger_open = 1'b0;
      end
    end
  end

  // Lists per function and VC. The PF first holds StallTotal units on VC 1,
  // so the share function, stalled on VC 0, has its reads of VC 0 held. Its
  // reads and a configuration read on VC 1 must then be carried out within
  // VcListsBound cycles of their arrival, while no read of VC 0 is, and the
  // VC 0 reads follow once the stall ends.
  localparam int unsigned VcListsFill = StallTotal / ShareReadUnits;
  localparam int unsigned VcListsHeld = 4;
  localparam int unsigned VcListsReads = 8;
  localparam int unsigned VcListsBound = 200;
  localparam int unsigned VcListsAfter = 500;

  task automatic vc_lists_events();
    longint unsigned give_up;
    int unsigned held_keys[$];
    int unsigned vc1_keys[$];
    int unsigned late;
    withhold_funcs[OtherFunc] = 1'b1;
    for (int unsigned n = 0; n < VcListsFill; n++) begin
      add_read(bar_addr(OtherFunc, ShareBase + n * 256), 64, 1'b1, OtherFunc, 1'b0);
    end
    give_up = cycle + 4000;
    while (outstanding[OtherFunc] != int'(StallTotal) && cycle < give_up) @(posedge clk);
    if (outstanding[OtherFunc] != int'(StallTotal)) begin
      $error("function %0d holds %0d units, not %0d", OtherFunc, outstanding[OtherFunc],
             StallTotal);
      errors++;
    end

    posted_stall[0][ShareFunc] <= 1'b1;
    repeat (StallLatency) @(posedge clk);
    stall_window = 1'b1;
    for (int unsigned n = 0; n < VcListsHeld; n++) begin
      add_read(bar_addr(ShareFunc, ShareBase + n * 256), 64, 1'b0, ShareFunc, 1'b0);
      held_keys.push_back(last_key());
    end
    while (!accept_cycle.exists(held_keys[VcListsHeld-1])) @(posedge clk);
    repeat (50) @(posedge clk);

    for (int unsigned n = 0; n < VcListsReads; n++) begin
      add_read(bar_addr(ShareFunc, 4096 + n * 256), 64, 1'b1, ShareFunc, 1'b0);
      vc1_keys.push_back(last_key());
    end
    add_header_only(TLP_CFGRD, 1'b1, ShareFunc);
    vc1_keys.push_back(last_key());
    while (!accept_cycle.exists(vc1_keys[vc1_keys.size()-1])) @(posedge clk);
    repeat (VcListsBound) @(posedge clk);
    late = 0;
    foreach (vc1_keys[i]) begin
      int unsigned key;
      longint unsigned done_at;
      key = vc1_keys[i];
      done_at = read_taken.exists(key) ? read_taken[key] : (cfg_seen.exists(key) ? cfg_seen[key] : 0);
      if (done_at == 0 || done_at - accept_cycle[key] > VcListsBound) late++;
    end
    $display("vc_lists: %0d of %0d VC 1 requests of function %0d not carried out within %0d cycles",
             late, vc1_keys.size(), ShareFunc, VcListsBound);
    if (late != 0) begin
      $error("VC 1 requests of function %0d wait while its VC 0 is stalled", ShareFunc);
      errors++;
    end

    stall_window = 1'b0;
    posted_stall <= '0;
    give_up = cycle + VcListsAfter;
    while (held_keys.size() != 0 && cycle < give_up) begin
      if (read_taken.exists(held_keys[0])) void'(held_keys.pop_front());
      else @(posedge clk);
    end
    if (held_keys.size() != 0) begin
      $error("%0d held VC 0 reads of function %0d not carried out after the stall",
             held_keys.size(), ShareFunc);
      errors++;
    end
    release_withheld();
    stream_open = 1'b0;
  endtask

  task automatic lists_first_events();
    longint unsigned give_up;
    longint unsigned waited;
    int unsigned key;
    for (int unsigned f = ListsFirstFunc; f < ListsFirstFunc + ListsFuncs; f++) begin
      withhold_funcs[f] = 1'b1;
    end
    trickle_gap = ListsGiveGap;
    lists_sent = 0;
    for (int unsigned n = 0; n < ListsFuncs * ListsFill; n++) add_list_read();
    lists_refill = 1'b1;
    give_up = cycle + 4000;
    while (total_outstanding() + int'(MaxUnits) <= int'(TotalShare) && cycle < give_up) begin
      @(posedge clk);
    end
    if (total_outstanding() + int'(MaxUnits) <= int'(TotalShare)) begin
      $error("the one-unit reads hold %0d units, short of the total", total_outstanding());
      errors++;
    end

    add_read(bar_addr(ShareFunc, ShareBase), 64, 1'b0, ShareFunc, 1'b0);
    key = last_key();
    while (!accept_cycle.exists(key)) @(posedge clk);
    give_up = cycle + 4 * ListsBound;
    while (!read_taken.exists(key) && cycle < give_up) @(posedge clk);
    waited = cycle - accept_cycle[key];
    $display("lists_first: two-unit read of function %0d carried out %0d cycles after it arrived, %0d of %0d one-unit reads sent",
             ShareFunc, waited, lists_sent, ListsReads);
    if (!read_taken.exists(key) || waited > ListsBound) begin
      $error("two-unit read of function %0d waited %0d cycles for the total, bound %0d",
             ShareFunc, waited, ListsBound);
      errors++;
    end
    while (lists_sent < ListsReads || stream.size() != 0) @(posedge clk);
    lists_refill = 1'b0;
    trickle_gap = 0;
    release_withheld();
    stream_open = 1'b0;
  endtask

  // Reservations that a link down meets. The share function holds its share
  // with reads held, and its units come back one every DownGiveGap cycles, so
  // its list is picked now and then. A link down begins in the cycle of such a
  // pick, or one, two or three cycles after it, and each next session does
  // the same again. A held request that was picked must give its three units
  // back however the link down meets it, so each session fills the share
  // again, and the buffer counts no unit at the end.
  localparam int unsigned DownEvents = 8;
  localparam int unsigned DownGiveGap = 40;
  localparam int unsigned DownCycles = 8;
  int signed down_offset;
  int signed down_count;

  // Armed with the offset, the link down starts mid-cycle, so the buffer sees
  // it in the cycle of the pick or the given number of cycles later
  always @(negedge clk) begin
    if (rst_n && down_offset >= 0) begin
      if (down_count < 0 && u_buffer.u_held.pick_o) down_count = 0;
      if (down_count >= 0) begin
        if (down_count == down_offset) begin
          link_down = 1'b1;
          down_offset = -1;
          down_count = -1;
        end else begin
          down_count++;
        end
      end
    end
  end

  task automatic down_reserved_events();
    longint unsigned give_up;
    down_count = -1;
    for (int unsigned event_index = 0; event_index < DownEvents; event_index++) begin
      give_up = cycle + 4000;
      while (outstanding[ShareFunc] != int'(FuncShare) && cycle < give_up) @(posedge clk);
      repeat (50) @(posedge clk);
      if (outstanding[ShareFunc] != int'(FuncShare)) begin
        $error("function %0d holds %0d units in session %0d, not its share", ShareFunc,
               outstanding[ShareFunc], event_index);
        errors++;
      end

      down_offset = int'(event_index % 4);
      trickle_gap = DownGiveGap;
      give_up = cycle + 4000;
      while (!link_down && cycle < give_up) @(posedge clk);
      if (!link_down) begin
        $error("no held read of function %0d picked in session %0d", ShareFunc, event_index);
        errors++;
      end
      $display("down_reserved: session %0d, link down at cycle %0d, %0d cycles after a pick",
               event_index, cycle, event_index % 4);
      down_offset = -1;
      event_start = cycle;
      trickle_gap = 0;
      // The transmit queues drop the old session's completions
      release_withheld();
      repeat (DownCycles) @(posedge clk);
      link_down <= 1'b0;
      event_end = cycle;
      repeat (20) @(posedge clk);

      withhold_funcs[ShareFunc] = 1'b1;
      for (int unsigned n = 0; n < ShareReads; n++) begin
        add_read(bar_addr(ShareFunc, ShareBase + n * 256), 64, 1'(event_index % 2), ShareFunc,
                 1'b0);
      end
    end
    give_up = cycle + 4000;
    while (outstanding[ShareFunc] != int'(FuncShare) && cycle < give_up) @(posedge clk);
    if (outstanding[ShareFunc] != int'(FuncShare)) begin
      $error("function %0d holds %0d units after %0d link downs, not its share", ShareFunc,
             outstanding[ShareFunc], DownEvents);
      errors++;
    end
    release_withheld();
    stream_open = 1'b0;
  endtask

  // Rate stream: one-line and two-line writes and reads, nothing unsupported.
  // Each TLP adds its share of link time, 59 DWs of TLP space every 1.92
  // cycles, and a read adds its completion's time on the transmit link and
  // its beats on the R channel.
  real link_cycles;
  real cpl_link_cycles;
  int unsigned lane0_beats;
  int unsigned read_beats;
  int unsigned write_lines;
  int unsigned num_lanes;
  int unsigned lane_cycles;
  int unsigned stream_lines;

  task automatic build_rate_stream();
    int unsigned write_percent;
    if (!$value$plusargs("writes=%d", write_percent)) write_percent = 70;
    link_cycles = 0.0;
    cpl_link_cycles = 0.0;
    read_beats = 0;
    for (int unsigned n = 0; n < num_tlps; n++) begin
      int unsigned kind;
      int unsigned func;
      int unsigned lines;
      int unsigned start_dw;
      int unsigned len;
      logic vc;
      kind = $urandom_range(0, 99);
      func = $urandom_range(0, NumVfs);
      vc = 1'($urandom_range(0, 1));
      lines = $urandom_range(1, 2);
      start_dw = $urandom_range(0, 31);
      len = (lines == 1) ? $urandom_range(1, 32 - start_dw) : $urandom_range(33 - start_dw, 64 - start_dw);
      if (kind < write_percent) begin
        add_write(bar_addr(func, int'(vc) * 4096 + $urandom_range(0, 15) * 256 + start_dw * 4),
                  len, vc, 1'b1);
        link_cycles += real'(TLP_HDR_DW + len) * 1.92 / 59.0;
      end else begin
        if (len > 64 - start_dw % 64) len = 64 - start_dw % 64;
        add_read(bar_addr(func, int'(vc) * 4096 + $urandom_range(0, 15) * 256 + start_dw * 4), len,
                 vc, func, 1'b0);
        link_cycles += real'(TLP_HDR_DW) * 1.92 / 59.0;
        cpl_link_cycles += real'(TLP_HDR_DW + len) * 1.92 / 59.0;
        read_beats += lines;
      end
    end

    // Cycles the lanes need: lane 0 takes a TLP's beats one a cycle, and lane 1
    // takes the next TLP beside each beat when it has no payload
    lane0_beats = 0;
    for (int unsigned i = 0; i < stream.size();) begin
      int unsigned beats;
      beats = int'(tlp_num_lines(stream[i].hdr));
      if (beats == 0) beats = 1;
      i++;
      for (int unsigned b = 0; b < beats; b++) begin
        lane0_beats++;
        if (i < stream.size() && !tlp_has_data(stream[i].hdr.tlp_type)) i++;
      end
    end
  endtask

  // Dense stream: writes of 64 to 512 bytes at random DW alignment inside a
  // 512-byte block, with reads of up to 256 bytes mixed in
  task automatic build_dense_stream();
    int unsigned write_percent;
    if (!$value$plusargs("writes=%d", write_percent)) write_percent = 70;
    link_cycles = 0.0;
    cpl_link_cycles = 0.0;
    read_beats = 0;
    for (int unsigned n = 0; n < num_tlps; n++) begin
      int unsigned func;
      int unsigned block;
      int unsigned start_dw;
      int unsigned len;
      logic vc;
      func  = $urandom_range(0, NumVfs);
      vc    = 1'($urandom_range(0, 1));
      block = $urandom_range(0, 7);
      if ($urandom_range(0, 99) < write_percent) begin
        len = $urandom_range(16, 128);
        start_dw = $urandom_range(0, 128 - len);
        add_write(bar_addr(func, int'(vc) * 4096 + block * 512 + start_dw * 4), len, vc, 1'b1);
        link_cycles += real'(TLP_HDR_DW + len) * 1.92 / 59.0;
        write_lines += tlp_num_lines(stream[stream.size()-1].hdr);
      end else begin
        start_dw = $urandom_range(0, 63);
        len = $urandom_range(1, 64 - start_dw);
        add_read(bar_addr(func, int'(vc) * 4096 + block * 512 + start_dw * 4), len, vc, func,
                 1'b0);
        link_cycles += real'(TLP_HDR_DW) * 1.92 / 59.0;
        cpl_link_cycles += real'(TLP_HDR_DW + len) * 1.92 / 59.0;
        read_beats += (start_dw % 32 + len + 31) / 32;
      end
    end
  endtask

  // Cycles that the two lanes need for the stream when every beat is taken at
  // once. A free lane takes the next TLP, lane 0 first, and every busy lane
  // moves one beat a cycle.
  function automatic int unsigned two_lane_cycles();
    int unsigned left[2];
    int unsigned next;
    int unsigned cycles;
    left = '{0, 0};
    next = 0;
    cycles = 0;
    while (next < stream.size() || left[0] != 0 || left[1] != 0) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (left[lane] == 0 && next < stream.size()) begin
          left[lane] = tlp_num_lines(stream[next].hdr);
          if (left[lane] == 0) left[lane] = 1;
          next++;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (left[lane] != 0) left[lane]--;
      end
      cycles++;
    end
    return cycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Request driver, in link order, within the credits that the buffer returns

  int signed hdr_used;
  int signed lines_used;

  function automatic logic credits_left(tlp_hdr_t hdr);
    return (hdr_used < RX_HDR_CREDITS) && (lines_used + tlp_num_lines(hdr) <= RX_DATA_CREDITS);
  endfunction

  function automatic void take_credits(tlp_hdr_t hdr);
    hdr_used += 1;
    lines_used += tlp_num_lines(hdr);
  endfunction

  task automatic drive_requests();
    int unsigned beat;
    tlp_t cur;
    logic lane0_busy;
    lane0_busy = 1'b0;
    beat = 0;
    while (stream.size() != 0 || lane0_busy || stream_open) begin
      rx_beat_t beat0;
      rx_beat_t beat1;
      tlp_t second;
      logic use0;
      logic use1;
      int unsigned lines;
      beat0 = '0;
      beat1 = '0;
      use0  = 1'b0;
      use1  = 1'b0;
      if (!lane0_busy && stream.size() != 0 && !hold_starts && (all_ready || $urandom_range(
              0, 3
          ) != 0) && credits_left(
              stream[0].hdr
          )) begin
        cur = stream.pop_front();
        take_credits(cur.hdr);
        lane0_busy = 1'b1;
        beat = 0;
      end
      if (lane0_busy) begin
        lines = tlp_num_lines(cur.hdr);
        use0 = 1'b1;
        beat0.hdr = cur.hdr;
        beat0.sop = (beat == 0);
        beat0.data_valid = (lines != 0);
        beat0.data = cur.lines[beat];
        beat0.eop = (lines == 0) || (beat == lines - 1);
      end
      if (stream.size() != 0 && !hold_starts && !tlp_has_data(
              stream[0].hdr.tlp_type
          ) && (all_ready || $urandom_range(
              0, 1
          ) == 1) && credits_left(
              stream[0].hdr
          )) begin
        second = stream.pop_front();
        take_credits(second.hdr);
        use1 = 1'b1;
        beat1.hdr = second.hdr;
        beat1.sop = 1'b1;
        beat1.eop = 1'b1;
      end
      req0_valid <= use0;
      req0 <= beat0;
      req1_valid <= use1;
      req1 <= beat1;
      @(posedge clk);
      while ((use0 || use1) && !req0_ready && req_gate) @(posedge clk);
      if ((use0 || use1) && !req_gate) begin
        if (use1) give_back(second);
        if (use0 && beat0.sop) begin
          give_back(cur);
        end else if (use0) begin
          cut_off(cur.hdr);
        end
        lane0_busy = 1'b0;
        lane_open = '0;
        while (link_down) begin
          req0_valid <= 1'b0;
          req1_valid <= 1'b0;
          @(posedge clk);
        end
        continue;
      end
      if ((use0 || use1) && first_accept_cycle == 0) first_accept_cycle = cycle;
      if (use0 && beat0.sop) accept_cycle[request_key(beat0.hdr)] = cycle;
      if (use1) accept_cycle[request_key(beat1.hdr)] = cycle;
      if (use0 && beat0.sop) inv_busy_at_accept[request_key(beat0.hdr)] = inv_port_busy;
      if (use1) inv_busy_at_accept[request_key(beat1.hdr)] = inv_port_busy;
      while (link_down) begin
        req0_valid <= 1'b0;
        req1_valid <= 1'b0;
        @(posedge clk);
      end
      if (use0) begin
        if (beat0.eop) begin
          lane0_busy = 1'b0;
        end else begin
          beat++;
        end
        lane_open[0] = !beat0.eop;
      end
    end
    req0_valid <= 1'b0;
    req1_valid <= 1'b0;
  endtask

  // Both lanes carry payload, as the unpacker drives them when lane 1 takes
  // data. A TLP keeps its lane from first beat to last, a free lane takes the
  // next TLP in link order, and lane 0 takes the earlier of two that start
  // together. Both lanes share the ready.
  int unsigned lines_taken;
  int unsigned offer_cycles;
  int unsigned half_full_refusals;
  longint unsigned last_accept_cycle;

  task automatic drive_two_lanes();
    tlp_t cur[2];
    logic busy[2];
    int unsigned beat[2];
    int unsigned popped[2];
    int unsigned pops;
    busy = '{1'b0, 1'b0};
    beat = '{0, 0};
    pops = 0;
    while (stream.size() != 0 || busy[0] || busy[1]) begin
      rx_beat_t lane_beat[2];
      logic busy_now[2];
      logic offered;
      int signed lines_before;
      lines_before = lines_used;
      for (int lane = 0; lane < 2; lane++) begin
        if (!busy[lane] && stream.size() != 0 && !hold_starts
            && (all_ready || $urandom_range(0, 3) != 0) && credits_left(stream[0].hdr)) begin
          cur[lane] = stream.pop_front();
          take_credits(cur[lane].hdr);
          busy[lane] = 1'b1;
          beat[lane] = 0;
          popped[lane] = pops++;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        int unsigned lines;
        lane_beat[lane] = '0;
        busy_now[lane] = busy[lane];
        if (busy[lane]) begin
          lines = tlp_num_lines(cur[lane].hdr);
          lane_beat[lane].hdr = cur[lane].hdr;
          lane_beat[lane].sop = (beat[lane] == 0);
          lane_beat[lane].data_valid = (lines != 0);
          lane_beat[lane].data = cur[lane].lines[beat[lane]];
          lane_beat[lane].eop = (lines == 0) || (beat[lane] == lines - 1);
        end
      end
      offered = busy_now[0] || busy_now[1];
      req0_valid <= busy_now[0];
      req0 <= lane_beat[0];
      req1_valid <= busy_now[1];
      req1 <= lane_beat[1];
      @(posedge clk);
      if (offered) offer_cycles++;
      while (offered && !req0_ready && req_gate) begin
        if (lines_before <= int'(RX_DATA_CREDITS / 2)) half_full_refusals++;
        offer_cycles++;
        @(posedge clk);
      end
      if (offered && !req_gate) begin
        int first;
        first = (busy_now[0] && busy_now[1] && popped[1] < popped[0]) ? 1 : 0;
        // Give back the later start first, so the stream keeps link order
        for (int k = 1; k >= 0; k--) begin
          int lane;
          lane = (k == 0) ? first : 1 - first;
          if (busy_now[lane] && lane_beat[lane].sop) give_back(cur[lane]);
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (busy_now[lane] && !lane_beat[lane].sop) cut_off(cur[lane].hdr);
          busy[lane] = 1'b0;
        end
        lane_open = '0;
        while (link_down) begin
          req0_valid <= 1'b0;
          req1_valid <= 1'b0;
          @(posedge clk);
        end
        continue;
      end
      if (offered && first_accept_cycle == 0) first_accept_cycle = cycle;
      if (offered) last_accept_cycle = cycle;
      for (int lane = 0; lane < 2; lane++) begin
        if (busy_now[lane] && lane_beat[lane].sop) begin
          accept_cycle[request_key(lane_beat[lane].hdr)] = cycle;
          inv_busy_at_accept[request_key(lane_beat[lane].hdr)] = inv_port_busy;
        end
        if (busy_now[lane] && lane_beat[lane].data_valid) lines_taken++;
      end
      while (link_down) begin
        req0_valid <= 1'b0;
        req1_valid <= 1'b0;
        @(posedge clk);
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (busy_now[lane]) begin
          if (lane_beat[lane].eop) begin
            busy[lane] = 1'b0;
          end else begin
            beat[lane]++;
          end
          lane_open[lane] = !lane_beat[lane].eop;
        end
      end
    end
    req0_valid <= 1'b0;
    req1_valid <= 1'b0;
  endtask

  int unsigned taken_count;
  int unsigned freed_count;
  longint unsigned first_accept_cycle;
  longint unsigned last_free_cycle;
  int unsigned input_stalls;
  int unsigned write_stalls;
  int unsigned write_beats;
  int unsigned read_stalls;

  // Where the rate goes
  always @(posedge clk) begin
    if (rst_n && first_accept_cycle != 0) begin
      input_stalls += int'((req0_valid || req1_valid) && !req0_ready);
      write_stalls += int'(mgr_wr_valid && !mgr_wr_ready);
      write_beats  += int'(mgr_wr_valid && mgr_wr_ready);
      read_stalls  += int'(mgr_rd_valid && !mgr_rd_ready);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        if (credit_free[s].valid) begin
          last_free_cycle = cycle;
          hdr_used -= 1;
          lines_used -= credit_free[s].lines;
          freed_count++;
        end
        if (credit_take[s].valid) taken_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // No new AW of a function in reset: only one presented before may stay

  logic aw_held;
  int unsigned stalled_aw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      stalled_aw = 0;
    end else begin
      if (awvalid && !aw_held && func_in_reset[awuser[FUNC_W-1:0]]) begin
        $error("new AW of function %0d in reset", awuser[FUNC_W-1:0]);
        errors++;
      end
      if (awvalid && aw_held && func_in_reset[awuser[FUNC_W-1:0]] && cycle == event_start + 1) begin
        stalled_aw++;
      end
      aw_held <= awvalid && !awready;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI subordinate with random backpressure and reordered responses

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned len;
  } burst_t;

  burst_t aw_queue[$];
  burst_t ar_queue[$];
  int unsigned ar_taken;
  int unsigned r_finished;
  logic [AXI_ID_W-1:0] b_pending[$];
  logic [1:0] b_pending_resp[$];
  int unsigned w_beat;

  function automatic logic [1:0] region_resp(longint unsigned addr);
    if ((addr & ~64'hFFFF) == SlverrBase) return AXI_RESP_SLVERR;
    if ((addr & ~64'hFFFF) == DecerrBase) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      w_beat = 0;
      ar_taken = 0;
    end else begin
      if (awvalid && awready) begin
        aw_queue.push_back('{id: awid, addr: awaddr, len: int'(awlen) + 1});
        // Exclusive accesses are never issued
        if (awlock !== 1'b0) begin
          $error("AWLOCK set on a write");
          errors++;
        end
        if (awsize != AXI_SIZE_FULL || awburst != AXI_BURST_INCR || awuser != AXI_USER_W'(awid[5:0])) begin
          $error("bad AW attributes");
          errors++;
        end
      end
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          $error("W beat without an address");
          errors++;
        end else begin
          for (int unsigned b = 0; b < AXI_STRB_W; b++) begin
            if (wstrb[b]) axi_mem[aw_queue[0].addr+w_beat*128+b] = wdata[8*b+:8];
          end
          w_beat++;
          if (wlast != (w_beat == aw_queue[0].len)) begin
            $error("WLAST mismatch");
            errors++;
          end
          if (wlast) begin
            b_pending.push_back(aw_queue[0].id);
            b_pending_resp.push_back(region_resp(aw_queue[0].addr));
            void'(aw_queue.pop_front());
            w_beat = 0;
          end
        end
      end
      if (arvalid && arready) begin
        ar_queue.push_back('{id: arid, addr: araddr, len: int'(arlen) + 1});
        if (arlock !== 1'b0) begin
          $error("ARLOCK set on a read");
          errors++;
        end
      end
      if (arvalid && arready) ar_taken++;
      awready <= (all_ready || ($urandom_range(0, 3) != 0)) && !w_stall;
      wready  <= (all_ready || ($urandom_range(0, 3) != 0)) && !w_stall;
      arready <= (all_ready || ($urandom_range(0, 3) != 0)) && !ar_stall
          && !(r_stall && ar_taken - r_finished >= HeldReads);
    end
  end

  // Write responses: a random pending write that is the oldest of its ID
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid    <= '0;
      bresp  <= '0;
    end else begin
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_pending.size() != 0 && (all_ready || $urandom_range(0, 2) == 0))
      begin
        int unsigned pick;
        logic older_same_id;
        pick = all_ready ? 0 : $urandom_range(0, b_pending.size() - 1);
        older_same_id = 1'b0;
        for (int unsigned k = 0; k < pick; k++) begin
          if (b_pending[k] == b_pending[pick]) older_same_id = 1'b1;
        end
        if (older_same_id) pick = 0;
        bvalid <= 1'b1;
        bid    <= b_pending[pick];
        bresp  <= b_pending_resp[pick];
        b_pending.delete(pick);
        b_pending_resp.delete(pick);
      end
    end
  end

  // Read data: a random pending read, its beats back to back unless stalled
  burst_t r_cur;
  logic r_active;
  int unsigned r_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      r_active = 1'b0;
      r_beat   = 0;
      r_finished = 0;
    end else begin
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_beat++;
        if (r_beat == r_cur.len) begin
          r_active = 1'b0;
          r_finished++;
        end
      end
      if (!r_active && ar_queue.size() != 0) begin
        int unsigned pick;
        pick  = all_ready ? 0 : $urandom_range(0, ar_queue.size() - 1);
        r_cur = ar_queue[pick];
        ar_queue.delete(pick);
        r_active = 1'b1;
        r_beat   = 0;
      end
      if (r_active && !r_stall && (!rvalid || rready) && (all_ready || $urandom_range(0, 2) != 0))
      begin
        logic [AXI_DATA_W-1:0] line;
        for (int unsigned b = 0; b < LINE_BYTES; b++) begin
          line[8*b+:8] = mem_byte(axi_mem, r_cur.addr + r_beat * 128 + b);
        end
        rvalid <= 1'b1;
        rid    <= r_cur.id;
        rdata  <= line;
        rresp  <= region_resp(r_cur.addr);
        rlast  <= (r_beat == r_cur.len - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion, configuration, message and UR checkers

  logic [LINE_W-1:0] cpl_lines[$];
  int unsigned cpl_seen;
  int unsigned ur_seen;
  int unsigned write_errors;
  int unsigned ur_errors;

  // A read returns the last value written ahead of it in link order, or a
  // value of a later write, because posted writes may pass reads.
  function automatic logic byte_allowed(longint unsigned addr, int unsigned position,
                                        logic [7:0] got);
    logic [7:0] required;
    required = addr[7:0] ^ addr[15:8] ^ 8'h5A;
    if (!history.exists(addr)) return got == required;
    foreach (history[addr][i]) begin
      if (history[addr][i].position < position) begin
        required = history[addr][i].value;
      end else if (history[addr][i].value == got) begin
        return 1'b1;
      end
    end
    return got == required;
  endfunction

  task automatic check_cpl(tlp_hdr_t hdr, logic [FUNC_W-1:0] queue_func, expect_cpl_t exp,
                           ref logic [LINE_W-1:0] lines[$]);
    info_cpl_t info;
    logic with_data;
    info = info_cpl_t'(hdr.info);
    if (exp.flexible && info.status == CPL_UR) begin
      exp.status = CPL_UR;
    end
    with_data = (exp.status == CPL_SC);
    if (hdr.tlp_type != (with_data ? TLP_CPLD : TLP_CPL) || info.status != exp.status
        || info.completer != exp.completer || queue_func != exp.completer
        || hdr.req_id != exp.req.req_id || hdr.gen != exp.req.gen || hdr.vc != exp.req.vc
        || int'(info.byte_count) != ref_byte_count(
            exp.req
        ) || int'(info.lower_addr) != ref_lower_addr(
            exp.req
        ) || (with_data && hdr.len_dw != exp.req.len_dw)) begin
      $error(
          "completion tag %0d: type %h status %0d completer %0d/%0d count %0d/%0d lower %0d/%0d len %0d, expected status %0d completer %0d",
          hdr.tag, hdr.tlp_type, info.status, info.completer, queue_func, info.byte_count,
          ref_byte_count(exp.req), info.lower_addr, ref_lower_addr(exp.req), hdr.len_dw,
          exp.status, exp.completer);
      errors++;
    end
    if (with_data) begin
      int unsigned start;
      start = int'(info.lower_addr[6:2]);
      if (lines.size() != int'(tlp_num_lines(hdr))) begin
        $error("completion tag %0d has %0d lines", hdr.tag, lines.size());
        errors++;
      end else begin
        for (int unsigned k = 0; k < exp.req.len_dw; k++) begin
          int unsigned dw;
          dw = start + k;
          for (int unsigned b = 0; b < 4; b++) begin
            logic [7:0] got;
            got = lines[dw/32][32*(dw%32)+8*b+:8];
            if (!exp.flexible && !cut_bytes.exists(exp.addr + 4 * k + b)
                && !byte_allowed(exp.addr + 4 * k + b, exp.position, got)) begin
              $error("completion tag %0d byte %0d: got %h", hdr.tag, 4 * k + b, got);
              errors++;
            end
          end
        end
      end
    end else if (lines.size() != 0) begin
      $error("completion tag %0d without data has lines", hdr.tag);
      errors++;
    end
    lines.delete();
  endtask

  // Expected configuration request of a VC with the completion's key. Non-posted
  // requests may be carried out in any order.
  function automatic int cfg_index(logic vc, int unsigned key);
    foreach (expect_cfg[vc][i]) begin
      if (request_key(expect_cfg[vc][i]) == key) return i;
    end
    return -1;
  endfunction

  // A configuration request of a reset function that the buffer answers UR
  // after the reset
  function automatic logic cfg_of_reset(tlp_hdr_t cpl);
    info_cfg_t cfg;
    int index;
    index = cfg_index(cpl.vc, request_key(cpl));
    if (index < 0) return 1'b0;
    cfg = info_cfg_t'(expect_cfg[cpl.vc][index].info);
    return (reset_mode() && int'(cfg.target) == ResetFunc) || ur_func(int'(cfg.target));
  endfunction

  // As the function manager answers a function in reset
  task automatic check_cfg_ur(txq_desc_t desc);
    info_cpl_t info;
    info_cfg_t cfg;
    tlp_hdr_t req;
    req  = expect_cfg[desc.hdr.vc][cfg_index(desc.hdr.vc, request_key(desc.hdr))];
    cfg  = info_cfg_t'(req.info);
    info = info_cpl_t'(desc.hdr.info);
    if (desc.hdr.tlp_type != TLP_CPL || info.status != CPL_UR || info.completer != cfg.target
        || desc.func != cfg.target || info.byte_count != 13'd4 || info.lower_addr != '0
        || desc.hdr.req_id != req.req_id || desc.hdr.len_dw != '0) begin
      $error("UR for configuration request tag %0d: type %h status %0d completer %0d count %0d",
             desc.hdr.tag, desc.hdr.tlp_type, info.status, info.completer, info.byte_count);
      errors++;
    end
  endtask

  // The completion port takes lines as the transmit queues do: while the header
  // on offer still lacks some, and one line into the empty line register while
  // that header has none, and the header once its lines are in. The queues
  // count a line taken ahead of a header without data to the next header they
  // take, so the AXI manager must not offer it.
  logic cpl_line_offer;
  logic cpl_hdr_offer;
  logic cpl_stall;
  logic [2:0] cpl_gathered;
  logic [2:0] cpl_needed;
  logic [2:0] cpl_lines_in;

  assign cpl_needed = cpl_hdr_valid ? tlp_num_lines(cpl_hdr.hdr) : 3'(MAX_TLP_LINES);
  assign cpl_line_ready = cpl_line_offer && !cpl_stall
      && (cpl_gathered < cpl_needed || cpl_gathered == '0);
  assign cpl_lines_in = cpl_gathered + 3'(cpl_line_valid && cpl_line_ready);
  assign cpl_hdr_ready = cpl_hdr_offer && !cpl_stall && cpl_lines_in >= cpl_needed;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_gathered <= '0;
    end else if (cpl_hdr_valid && cpl_hdr_ready) begin
      cpl_gathered <= cpl_lines_in - cpl_needed;
    end else begin
      cpl_gathered <= cpl_lines_in;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_line_valid && cpl_line_ready) cpl_lines.push_back(cpl_line);
      if (cpl_hdr_valid && cpl_hdr_ready && cpl_needed == '0 && cpl_lines_in != '0) begin
        $error("%0d lines taken ahead of the header without data of tag %0d", cpl_lines_in,
               cpl_hdr.hdr.tag);
        errors++;
      end
      if (cpl_hdr_valid && cpl_hdr_ready) begin
        int unsigned tag;
        logic [LINE_W-1:0] own_lines[$];
        tag = request_key(cpl_hdr.hdr);
        // Lines taken ahead of this header stay for the next ones
        own_lines.delete();
        for (int line = 0; line < int'(cpl_needed); line++) begin
          own_lines.push_back(cpl_lines.pop_front());
        end
        if (!expect_cpl.exists(tag)) begin
          $error("unexpected completion tag %0d", tag);
          errors++;
        end else if (may_be_dropped(tag) && cycle > down_last_cycle && !link_down) begin
          $error("completion tag %0d answered at cycle %0d, accepted at %0d before the link down",
                 tag, cycle, accept_cycle[tag]);
          errors++;
        end else begin
          check_cpl(cpl_hdr.hdr, cpl_hdr.func, expect_cpl[tag], own_lines);
          expect_cpl.delete(tag);
        end
        cpl_seen++;
      end
      if (misc_valid && misc_ready) begin
        int unsigned tag;
        logic [LINE_W-1:0] no_lines[$];
        tag = request_key(misc_desc.hdr);
        if (!expect_ur.exists(tag) && expect_cpl.exists(tag) && expect_cpl[tag].flexible) begin
          check_cpl(misc_desc.hdr, misc_desc.func, expect_cpl[tag], no_lines);
          expect_cpl.delete(tag);
        end else if (!expect_ur.exists(tag) && cfg_of_reset(misc_desc.hdr)) begin
          check_cfg_ur(misc_desc);
          expect_cfg[misc_desc.hdr.vc].delete(cfg_index(misc_desc.hdr.vc, tag));
        end else if (!expect_ur.exists(tag)) begin
          $error("unexpected UR completion tag %0d", tag);
          errors++;
        end else if (may_be_dropped(tag) && cycle > down_last_cycle && !link_down) begin
          $error("UR tag %0d answered a request from before the link down", tag);
          errors++;
        end else begin
          check_cpl(misc_desc.hdr, misc_desc.func, expect_ur[tag], no_lines);
          expect_ur.delete(tag);
        end
        ur_seen++;
      end
      if (cfg_valid && cfg_ready) begin
        int index;
        int unsigned key;
        key = request_key(cfg_beat.hdr);
        index = cfg_index(cfg_beat.hdr.vc, key);
        if (may_be_dropped(key) && cycle > down_last_cycle && !link_down) begin
          $error("configuration request from before the link down delivered after it");
          errors++;
        end
        if (index < 0 || cfg_beat.hdr != expect_cfg[cfg_beat.hdr.vc][index]) begin
          $error("unexpected configuration request tag %0d", key);
          errors++;
        end else begin
          if (cfg_beat.hdr.tlp_type == TLP_CFGWR
              && (!cfg_beat.data_valid || cfg_beat.data[31:0] != expect_cfg_data[key])) begin
            $error("configuration write tag %0d carries %h, expected %h", key,
                   cfg_beat.data[31:0], expect_cfg_data[key]);
            errors++;
          end
          expect_cfg[cfg_beat.hdr.vc].delete(index);
          cfg_seen[key] = cycle;
        end
      end
      if (msg_valid && msg_ready) begin
        if (expect_msg[msg_beat.hdr.vc].size() == 0
            || msg_beat.hdr != expect_msg[msg_beat.hdr.vc][0]) begin
          $error("message out of order");
          errors++;
        end else begin
          void'(expect_msg[msg_beat.hdr.vc].pop_front());
        end
      end
      if (inv_valid && inv_ready && !inv_hold) begin
        int idx[$];
        int unsigned key;
        idx = expect_inv.find_first_index(h) with (h == inv_hdr);
        key = request_key(inv_hdr);
        if (idx.size() == 0) begin
          $error("unexpected invalidation");
          errors++;
        end else begin
          expect_inv.delete(idx[0]);
        end
        // Taken at once: only cycles in which the port was busy may delay it
        if (accept_cycle.exists(key) && cycle - accept_cycle[key] >
            InvLatency + inv_port_busy - inv_busy_at_accept[key]) begin
          $error("invalidation taken %0d cycles after it arrived, port busy %0d of them",
                 cycle - accept_cycle[key], inv_port_busy - inv_busy_at_accept[key]);
          errors++;
        end
      end
      if (inv_valid) inv_port_busy++;
      if ((mgr_wr_valid && mgr_wr.sop && cut_keys.exists(request_key(mgr_wr.hdr)))
          || (mgr_rd_valid && cut_keys.exists(request_key(mgr_rd.hdr)))
          || (cfg_valid && cut_keys.exists(request_key(cfg_beat.hdr)))
          || (msg_valid && cut_keys.exists(request_key(msg_beat.hdr)))
          || (misc_valid && cut_keys.exists(request_key(misc_desc.hdr)))) begin
        $error("a TLP cut off by link down reached a consumer");
        errors++;
      end
      if (mgr_err.valid) begin
        if (mgr_err.code != ERR_AXI_MGR_RESP) begin
          $error("AXI manager error code %0d", mgr_err.code);
          errors++;
        end
        write_errors++;
      end
      if (buf_err.valid) begin
        if (buf_err.code != ERR_UNSUPPORTED) begin
          $error("buffer error code %0d", buf_err.code);
          errors++;
        end
        ur_errors++;
      end
      cpl_line_offer <= all_ready || ($urandom_range(0, 3) != 0);
      cpl_hdr_offer  <= all_ready || ($urandom_range(0, 3) != 0);
      misc_ready     <= all_ready || ($urandom_range(0, 2) != 0);
      cfg_ready      <= all_ready || ($urandom_range(0, 2) != 0);
      msg_ready      <= all_ready || ($urandom_range(0, 2) != 0);
      inv_ready      <= all_ready || ($urandom_range(0, 2) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Completion shares. The testbench plays the transmit queues, which give a
  // completion's units back when they pop it, one report a cycle. The units of
  // the functions marked in withhold_funcs stay back, as a completion waiting
  // behind its function's posted TLPs would, until release_withheld(). The
  // completions of function-reset writes are counted apart as well, since only
  // they may pass a function's share or the total of 128, up to 136.

  typedef struct {
    int unsigned func;
    int unsigned count;
    logic flr;
  } give_t;

  give_t gives[$];
  give_t withheld[$];
  func_vec_t withhold_funcs;
  logic share_done_flr;
  int signed outstanding[NUM_FUNCTIONS];
  int signed outstanding_flr[NUM_FUNCTIONS];
  int signed peak_outstanding[NUM_FUNCTIONS];
  int signed peak_total;
  int unsigned units_given;
  int unsigned units_back_from_reads;

  // Lines that the bytes of a completion span, from its lower address and
  // byte count, at least one and at most three
  function automatic int unsigned span_units(int unsigned lower_addr, int unsigned byte_count);
    int unsigned lines;
    if (byte_count == 0) return 1;
    lines = (lower_addr + byte_count - 1) / LINE_BYTES + 1;
    return (lines > 3) ? 3 : lines;
  endfunction

  function automatic int unsigned request_units(tlp_hdr_t req);
    if (req.tlp_type != TLP_MRD) return 1;
    return span_units(ref_lower_addr(req), ref_byte_count(req));
  endfunction

  function automatic void completion_taken(int unsigned func, tlp_hdr_t cpl, logic flr);
    info_cpl_t info;
    give_t give;
    info = info_cpl_t'(cpl.info);
    give.func = func;
    give.count = span_units(int'(info.lower_addr), int'(info.byte_count));
    give.flr = flr;
    if (flr) outstanding_flr[func] += 1;
    if (withhold_funcs[func]) withheld.push_back(give);
    else gives.push_back(give);
  endfunction

  function automatic void release_withheld();
    withhold_funcs = '0;
    while (withheld.size() != 0) gives.push_back(withheld.pop_front());
  endfunction

  function automatic int signed total_outstanding();
    int signed total;
    total = 0;
    foreach (outstanding[f]) total += outstanding[f];
    return total;
  endfunction

  function automatic int signed total_flr();
    int signed total;
    total = 0;
    foreach (outstanding_flr[f]) total += outstanding_flr[f];
    return total;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_done <= 1'b0;
      share_done_func <= '0;
      share_done_units <= '0;
      share_done_flr <= 1'b0;
    end else begin
      // Requests carried out, counted by the testbench's own units
      if (mgr_rd_valid && mgr_rd_ready) outstanding[mgr_rd.func] += request_units(mgr_rd.hdr);
      if (cfg_valid && cfg_ready) begin
        info_cfg_t cfg;
        tlp_hdr_t cpl;
        info_cpl_t info;
        cfg = info_cfg_t'(cfg_beat.hdr.info);
        outstanding[cfg.target] += 1;
        info = '0;
        info.byte_count = 13'd4;
        cpl = '0;
        cpl.info = 64'(info);
        completion_taken(cfg.target, cpl, flr_keys.exists(request_key(cfg_beat.hdr)));
      end
      if (misc_valid && misc_ready) begin
        info_cpl_t info;
        info = info_cpl_t'(misc_desc.hdr.info);
        outstanding[misc_desc.func] += int'(span_units(int'(info.lower_addr),
                                                       int'(info.byte_count)));
        completion_taken(misc_desc.func, misc_desc.hdr,
                         flr_keys.exists(request_key(misc_desc.hdr)));
      end
      if (cpl_hdr_valid && cpl_hdr_ready) completion_taken(cpl_hdr.func, cpl_hdr.hdr, 1'b0);

      // Units given back
      if (share_done) begin
        if (order_open && int'(share_done_func) == ShareFunc) begin
          order_units_back += int'(share_done_units);
          if (order_units_back > order_units_bound) begin
            $error("%0d units of function %0d came back and its held read tag %0d is not carried out",
                   order_units_back, ShareFunc, order_key);
            errors++;
            order_open = 1'b0;
          end
        end
        outstanding[share_done_func] -= int'(share_done_units);
        if (share_done_flr) outstanding_flr[share_done_func] -= 1;
        units_given += share_done_units;
      end
      if (rd_back) begin
        outstanding[rd_back_func] -= int'(rd_back_units);
        units_back_from_reads += rd_back_units;
      end
      foreach (outstanding[f]) begin
        if (outstanding[f] < 0) begin
          $error("function %0d got back %0d units more than it took", f, -outstanding[f]);
          errors++;
          outstanding[f] = 0;
        end
        if (outstanding[f] - outstanding_flr[f] > int'(FuncShare)) begin
          $error("function %0d holds %0d completion units besides %0d of function-reset writes",
                 f, outstanding[f] - outstanding_flr[f], outstanding_flr[f]);
          errors++;
        end
        if (outstanding[f] > peak_outstanding[f]) peak_outstanding[f] = outstanding[f];
      end
      if (total_outstanding() - total_flr() > int'(TotalShare)) begin
        $error("%0d completion units held in all besides %0d of function-reset writes",
               total_outstanding() - total_flr(), total_flr());
        errors++;
      end
      if (total_outstanding() > int'(FlrTotal)) begin
        $error("%0d completion units held in all", total_outstanding());
        errors++;
      end
      if (total_outstanding() > peak_total) peak_total = total_outstanding();

      // One report a cycle, with a gap every fourth cycle as the queues' pops
      // leave. The gaps follow the cycle count, which keeps the random traffic
      // of the other tests as it was.
      share_done <= 1'b0;
      if (gives.size() != 0 && (all_ready || cycle % 4 != 3)) begin
        give_t give;
        give = gives.pop_front();
        share_done <= 1'b1;
        share_done_func <= FUNC_W'(give.func);
        share_done_units <= 2'(give.count);
        share_done_flr <= give.flr;
      end
    end
  end

  // Invalidations accepted up to the last cycle of a link down belong to the
  // old session
  function automatic logic inv_of_old_session(int unsigned key);
    return down_seen && inv_accept.exists(key) && inv_accept[key] <= down_last_cycle;
  endfunction

  function automatic int unsigned inv_waiting();
    int unsigned count;
    count = 0;
    foreach (expect_inv[i]) begin
      if (!inv_of_old_session(request_key(expect_inv[i]))) count++;
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (link_down && !(down_seen && down_last_cycle == cycle - 1)) down_first_cycle = cycle;
      if (link_down) begin
        down_seen = 1'b1;
        down_last_cycle = cycle;
      end

      // The translation cache drops what it takes in the first cycle of a
      // link down, and nothing of the old session may reach it later
      if (inv_valid && inv_ready && !inv_hold && inv_of_old_session(request_key(inv_hdr))
          && cycle != down_first_cycle) begin
        $error("invalidation accepted at cycle %0d handed over at %0d, after the link down at %0d",
               inv_accept[request_key(inv_hdr)], cycle, down_first_cycle);
        errors++;
      end

      if (req0_valid && req_gate && req0_ready && req0.sop
          && req0.hdr.tlp_type == TLP_INV_REQ) begin
        inv_accept[request_key(req0.hdr)] = cycle;
      end
      if (req1_valid && req_gate && req1_ready && req1.sop
          && req1.hdr.tlp_type == TLP_INV_REQ) begin
        inv_accept[request_key(req1.hdr)] = cycle;
      end

      // Malformed requests, which the unpacker would drop
      if (req0_valid && req_gate && req0_ready && req0.sop && !request_fits(req0.hdr)) begin
        $error("lane 0 offered tag %0d, which the unpacker drops as malformed",
               request_key(req0.hdr));
        errors++;
      end
      if (req1_valid && req_gate && req1_ready && req1.sop && !request_fits(req1.hdr)) begin
        $error("lane 1 offered tag %0d, which the unpacker drops as malformed",
               request_key(req1.hdr));
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // What a link down meets, counted at the ports between the two units

  int unsigned mgr_writes;
  int unsigned aw_sent;
  int unsigned down_partial_write;
  int unsigned down_unsent_aw;
  int unsigned down_ar_held;
  int unsigned down_read_waiting;
  int unsigned down_cpl_waiting;
  int unsigned late_buffer_writes;
  int unsigned late_read_offers;

  always @(posedge clk) begin
    if (!rst_n) begin
      mgr_writes = 0;
      aw_sent = 0;
    end else begin
      if (link_down && cycle == event_start + 1) begin
        down_partial_write = w_beat;
        down_unsent_aw = mgr_writes - aw_sent - int'(awvalid);
        down_ar_held = int'(arvalid && !arready);
        down_read_waiting = int'(mgr_rd_valid && !mgr_rd_ready);
        down_cpl_waiting = int'(cpl_hdr_valid && cpl_gathered == '0);
      end
      if (mgr_wr_valid && mgr_wr_ready && mgr_wr.sop) begin
        mgr_writes++;
        if (event_start != 0 && cycle > event_start
            && accept_cycle[request_key(mgr_wr.hdr)] < event_start) begin
          late_buffer_writes++;
        end
      end
      if (mgr_rd_valid && mgr_rd_ready && event_done && cycle > event_end
          && accept_cycle[request_key(mgr_rd.hdr)] < event_start) begin
        late_read_offers++;
      end
      if (awvalid && awready) aw_sent++;
    end
  end

  // Stops the write channels in mid-write (partial) or while no accepted AW
  // waits for its beats (queued), and tries again later until the manager
  // holds what the mode asks for
  task automatic hold_writes(logic partial);
    longint unsigned give_up;
    give_up = cycle + 4000;
    while (cycle < give_up) begin
      while (!(partial ? w_beat != 0 : aw_queue.size() == 0) && cycle < give_up) begin
        @(posedge clk);
      end
      w_stall = 1'b1;
      repeat (40) @(posedge clk);
      if (partial ? w_beat != 0 : mgr_writes - aw_sent - int'(awvalid) != 0) return;
      w_stall = 1'b0;
      @(posedge clk);
    end
    $error("the write channels could not be held as +held=%s asks", held_mode);
    errors++;
  endtask

  // Lets the reads go and stops the completion port until a completion is on
  // offer with none of its lines taken, so that the AXI manager holds
  // completions that have not begun
  task automatic hold_completions();
    longint unsigned give_up;
    give_up = cycle + 4000;
    ar_stall = 1'b0;
    while (cycle < give_up) begin
      cpl_stall <= 1'b1;
      repeat (20) @(posedge clk);
      if (cpl_hdr_valid && cpl_gathered == '0) return;
      cpl_stall <= 1'b0;
      @(posedge clk);
    end
    $error("the completion port could not be held as +held=cpl asks");
    errors++;
  endtask

  // Holds R, lets the memory take the AR of every read slot but one, and waits
  // until the last slot's AR is presented and one more read waits for a slot
  task automatic hold_reads();
    longint unsigned give_up;
    give_up = cycle + 4000;
    ar_stall = 1'b0;
    r_stall  = 1'b1;
    while (!(ar_taken - r_finished == HeldReads && arvalid && !arready && mgr_rd_valid
             && !mgr_rd_ready) && cycle < give_up) begin
      @(posedge clk);
    end
    if (cycle >= give_up) begin
      $error("the read slots could not be filled");
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("busy %h %h, cycle of last free %0d, event done %0d, cfg %0d %0d msg %0d %0d inv %0d",
               buf_busy, mgr_busy, last_free_cycle, event_done, expect_cfg[0].size(),
               expect_cfg[1].size(), expect_msg[0].size(), expect_msg[1].size(), expect_inv.size());
      $fatal(1, "watchdog: test did not finish in %0d cycles (%0d TLPs to send, %0d headers held, %0d completions and %0d UR expected)",
             MaxCycles, stream.size(), hdr_used, expect_cpl.size(), expect_ur.size());
    end
  end

  // Function reset or link down in mid-traffic
  initial begin
    event_done = 1'b0;
    event_start = 0;
    event_end = 0;
    ar_stall = 1'b0;
    w_stall = 1'b0;
    // Reset may start at either value, so look only after the first edge
    @(posedge clk);
    wait (rst_n);
    if (mode == "share") begin
      share_events();
    end else if (mode == "rate") begin
      event_done = 1'b1;
    end else begin
      repeat (250) @(posedge clk);
    end

    // Reads pile up in the buffer ahead of the event
    if (mode != "rate" && mode != "share" && !inv_hold_mode) ar_stall = 1'b1;
    repeat (150) @(posedge clk);
    if (mode == "rate") begin
      ar_stall = 1'b0;
    end else if (mode == "reset") begin
      func_in_reset[ResetFunc] <= 1'b1;
      event_start = cycle;
      ar_stall = 1'b0;
      repeat (300) @(posedge clk);
      while ((buf_busy[ResetFunc] || mgr_busy[ResetFunc]) && cycle < event_start + 20000) begin
        @(posedge clk);
      end
      if (buf_busy[ResetFunc] || mgr_busy[ResetFunc]) begin
        $error("function %0d still busy after its reset", ResetFunc);
        errors++;
      end
      func_in_reset[ResetFunc] <= 1'b0;
      event_end  = cycle;
      event_done = 1'b1;
    end else if (mode == "reset_stall") begin
      // The write channels stall from before the reset to after it, so writes
      // of the function wait at the AXI manager and in the queue behind it.
      // The function must read idle all the same, with no new AW of its own.
      longint unsigned idle_at;
      int unsigned quiet;
      w_stall = 1'b1;
      repeat (100) @(posedge clk);
      func_in_reset[ResetFunc] <= 1'b1;
      event_start = cycle;
      ar_stall = 1'b0;
      idle_at = 0;
      quiet = 0;
      repeat (StallResetCycles) begin
        @(posedge clk);
        quiet = (buf_busy[ResetFunc] || mgr_busy[ResetFunc]) ? 0 : quiet + 1;
        if (quiet == QuietCycles && idle_at == 0) idle_at = cycle;
      end
      if (idle_at == 0 || idle_at > event_start + StallIdleBound) begin
        $error("function %0d with stalled writes was first idle for %0d cycles at cycle %0d, its reset began at %0d",
               ResetFunc, QuietCycles, idle_at, event_start);
        errors++;
      end
      $display("reset_stall: function idle %0d cycles after its reset began, %0d AW held",
               idle_at - event_start, stalled_aw);
      func_in_reset[ResetFunc] <= 1'b0;
      event_end  = cycle;
      event_done = 1'b1;
      repeat (50) @(posedge clk);
      w_stall = 1'b0;
    end else if (mode == "linkdown") begin
      int unsigned down_cycles;
      if (!$value$plusargs("down=%d", down_cycles)) down_cycles = 4;
      if (held_mode == "reads") hold_reads();
      else if (held_mode == "cpl") hold_completions();
      else if (held_mode == "partial") hold_writes(1'b1);
      else if (held_mode == "queued") hold_writes(1'b0);
      // Link down while TLPs are open, on both lanes where the traffic allows.
      // The held modes take +cut only for lanes that behave like the
      // unpacker's, since their stalls may leave no TLP open.
      if (cut_mode && held_mode == "") begin
        longint unsigned wait_start;
        wait_start = cycle;
        while (lane_open != ((num_lanes == 2) ? 2'b11 : 2'b01) && cycle < wait_start + 2000) begin
          @(posedge clk);
        end
        while (lane_open == '0) @(posedge clk);
      end
      // Without +cut the lanes would go on with an open TLP after the link is
      // back, which the unpacker never does, so the link goes down between
      // TLPs: the lanes start no TLP until the open ones have ended
      if (!cut_mode) begin
        hold_starts = 1'b1;
        @(posedge clk);
        while (lane_open != '0) @(posedge clk);
      end
      // With +inv_hold the link goes down while an invalidation waits on its
      // port, and the port stays busy until two cycles after the link is back
      if (inv_hold_mode) begin
        while (!inv_valid || inv_ready || (cut_mode && lane_open == '0)) @(posedge clk);
        inv_hold <= 1'b1;
      end
      link_down <= 1'b1;
      event_start = cycle;
      @(posedge clk);
      hold_starts = 1'b0;
      repeat (down_cycles - 1) @(posedge clk);
      ar_stall = 1'b0;
      link_down <= 1'b0;
      if (inv_hold_mode) begin
        repeat (2) @(posedge clk);
        inv_hold <= 1'b0;
      end
      event_end  = cycle;
      event_done = 1'b1;
      if (held_mode != "") begin
        repeat (20) @(posedge clk);
        r_stall = 1'b0;
        w_stall = 1'b0;
        cpl_stall <= 1'b0;
      end
    end else begin
      ar_stall   = 1'b0;
      event_done = 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "normal";
    cut_mode = $test$plusargs("cut");
    hold_starts = 1'b0;
    inv_hold_mode = $test$plusargs("inv_hold");
    inv_hold = 1'b0;
    down_seen = 1'b0;
    down_first_cycle = 0;
    down_last_cycle = 0;
    if (!$value$plusargs("inv=%d", inv_share)) inv_share = 0;
    if (!$value$plusargs("held=%s", held_mode)) held_mode = "";
    r_stall = 1'b0;
    cpl_stall = 1'b0;
    down_partial_write = 0;
    down_unsent_aw = 0;
    down_ar_held = 0;
    down_read_waiting = 0;
    down_cpl_waiting = 0;
    late_buffer_writes = 0;
    late_read_offers = 0;
    cut_count = 0;
    lane_open = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tlps=%d", num_tlps)) num_tlps = 2000;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    next_tag = 0;
    hdr_used = 0;
    lines_used = 0;
    rst_n = 1'b0;
    req0_valid = 1'b0;
    req1_valid = 1'b0;
    req0 = '0;
    req1 = '0;
    link_down = 1'b0;
    func_in_reset = '0;
    posted_stall = '0;
    posted_listed = '0;
    func_contained = '0;
    bar_cfg = '0;
    bar_cfg.pf_bar_base = PfBase;
    bar_cfg.pf_bar_log2 = 6'(PfLog2);
    bar_cfg.vf_bar_base = VfBase;
    bar_cfg.vf_bar_log2 = 6'(VfLog2);
    bar_cfg.num_vfs = FUNC_W'((mode == "share") ? ShareVfs : NumVfs);
    bar_cfg.vf_enable = 1'b1;
    bar_cfg.mem_enable = '1;
    bar_cfg.bus_master = '1;
    all_ready = (mode == "rate");
    first_accept_cycle = 0;
    inv_port_busy = 0;
    last_free_cycle = 0;
    input_stalls = 0;
    write_stalls = 0;
    write_beats = 0;
    read_stalls = 0;
    if (!$value$plusargs("lanes=%d", num_lanes)) num_lanes = 1;
    write_lines = 0;
    lines_taken = 0;
    offer_cycles = 0;
    half_full_refusals = 0;
    last_accept_cycle = 0;
    stream_tlps = 0;
    if (!$value$plusargs("share=%s", share_case)) share_case = "hold";
    withhold_funcs = '0;
    if (mode == "share") withhold_funcs[ShareFunc] = 1'b1;
    if (mode == "share" && share_case == "flr") withhold_funcs[FullFunc] = 1'b1;
    order_open = 1'b0;
    larger_open = 1'b0;
    trickle_gap = 0;
    stall_window = 1'b0;
    down_offset = -1;
    down_count = -1;
    lists_refill = 1'b0;
    stream_open = (mode == "share");
    backs = 0;
    foreach (outstanding[f]) begin
      outstanding[f] = 0;
      outstanding_flr[f] = 0;
      peak_outstanding[f] = 0;
    end
    peak_total = 0;
    units_given = 0;
    units_back_from_reads = 0;
    share_reads_taken = 0;
    if (mode == "rate" && $test$plusargs("dense")) build_dense_stream();
    else if (mode == "rate") build_rate_stream();
    else if (mode == "share") build_share_stream();
    else build_stream();
    lane_cycles = (num_lanes == 2) ? two_lane_cycles() : lane0_beats;
    stream_lines = 0;
    foreach (stream[i]) stream_lines += tlp_num_lines(stream[i].hdr);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (num_lanes == 2) drive_two_lanes();
    else drive_requests();

    // Drain; requests lost to the link down stay expected
    while ((!linkdown_mode() && (expect_cpl.size() != 0 || expect_ur.size() != 0
            || expect_cfg[0].size() != 0 || expect_cfg[1].size() != 0))
           || gives.size() != 0 || withheld.size() != 0 || stream_open
           || expect_msg[0].size() != 0 || expect_msg[1].size() != 0
           || inv_waiting() != 0 || hdr_used != 0 || !event_done
           || (buf_busy | mgr_busy) != '0) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    foreach (expect_cpl[key]) begin
      if (!may_be_dropped(key)) begin
        $error("request %0d never completed", key);
        errors++;
      end
    end
    foreach (expect_ur[key]) begin
      if (!may_be_dropped(key)) begin
        $error("request %0d never answered UR", key);
        errors++;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      foreach (expect_cfg[v][i]) begin
        if (!may_be_dropped(request_key(expect_cfg[v][i]))) begin
          $error("configuration request never delivered");
          errors++;
        end
      end
    end

    // Final state
    foreach (ref_mem[addr]) begin
      if (mem_byte(axi_mem, addr) != ref_mem[addr] && !cut_bytes.exists(addr)) begin
        $error("memory byte %h: got %h expected %h", addr, mem_byte(axi_mem, addr), ref_mem[addr]);
        errors++;
        break;
      end
    end
    foreach (axi_mem[addr]) begin
      if (!ref_mem.exists(addr) && !flexible_addr(addr)) begin
        $error("unexpected write at %h", addr);
        errors++;
        break;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (p_retired[v] != TICKET_W'(posted_sent[v])) begin
        $error("VC %0d retired %0d posted TLPs, sent %0d", v, p_retired[v], posted_sent[v]);
        errors++;
      end
    end
    // Every unit taken came back, in the testbench's count and the buffer's own
    $display("shares: peak %0d units of one function, %0d in all, %0d given back, %0d by dropped reads",
             peak_outstanding.max()[0], peak_total, units_given, units_back_from_reads);
    foreach (outstanding[f]) begin
      if (outstanding[f] != 0) begin
        $error("function %0d still holds %0d completion units", f, outstanding[f]);
        errors++;
      end
    end
    if (u_buffer.u_shares.total_q != '0) begin
      $error("the receive buffer counts %0d completion units at the end",
             u_buffer.u_shares.total_q);
      errors++;
    end
    if (taken_count != stream_tlps || freed_count != stream_tlps || lines_used != 0) begin
      $error("credits taken %0d freed %0d for %0d TLPs, %0d lines held", taken_count, freed_count,
             stream_tlps, lines_used);
      errors++;
    end
    if (cut_mode) begin
      $display("linkdown: %0d TLPs cut off", cut_count);
      if (cut_count == 0 && held_mode == "") begin
        $error("no TLP was open at link down");
        errors++;
      end
    end
    if (held_mode != "") begin
      logic met;
      $display("held: at link down %0d W beats of a write sent, %0d writes without AW, AR held %0d, read waiting for a slot %0d, completion not begun %0d",
               down_partial_write, down_unsent_aw, down_ar_held, down_read_waiting,
               down_cpl_waiting);
      $display("held: %0d writes left the buffer after the link down, %0d reads of the old session taken after it",
               late_buffer_writes, late_read_offers);
      unique case (held_mode)
        "reads":
        met = down_ar_held != 0 && down_read_waiting != 0 && late_read_offers != 0;
        "partial": met = down_partial_write != 0 && late_buffer_writes != 0;
        "queued": met = down_unsent_aw != 0 && late_buffer_writes != 0;
        "cpl": met = down_cpl_waiting != 0;
        default: met = 1'b0;
      endcase
      if (!met) begin
        $error("the link down did not meet what +held=%s asks for", held_mode);
        errors++;
      end
    end
    if (mode == "normal" && ur_errors != expect_ur_errors) begin
      $error("logged %0d unsupported requests, expected %0d", ur_errors, expect_ur_errors);
      errors++;
    end
    // Output rate against the link: the last TLP must leave within the longest
    // of the times that the link, the two lanes, the completions' transmit link
    // and the R channel need for the stream, plus the pipeline's fill
    if (mode == "rate") begin
      real bound;
      real took;
      bound = (link_cycles > real'(lane_cycles)) ? link_cycles : real'(lane_cycles);
      if (real'(write_lines) > bound) bound = real'(write_lines);
      if (cpl_link_cycles > bound) bound = cpl_link_cycles;
      if (real'(read_beats) > bound) bound = real'(read_beats);
      took = real'(last_free_cycle - first_accept_cycle);
      $display("rate: %0d TLPs left in %0.0f cycles, link time %0.1f, lane cycles %0d", num_tlps,
               took, link_cycles, lane_cycles);
      $display("rate: completion link time %0.1f, R beats %0d", cpl_link_cycles, read_beats);
      $display("rate: input stalled %0d cycles, %0d write beats, writes stalled %0d, reads stalled %0d",
               input_stalls, write_beats, write_stalls, read_stalls);
      if (took > bound + real'(RateFillCycles)) begin
        $error("receive buffer output below the link rate: %0.0f cycles against %0.1f", took,
               bound + real'(RateFillCycles));
        errors++;
      end
    end
    // Input of both lanes: two beats a cycle whenever the buffer is at most
    // half full, and the lanes' own time for a stream that fits in the credits
    if (num_lanes == 2) begin
      longint unsigned input_cycles;
      input_cycles = last_accept_cycle - first_accept_cycle + 1;
      $display("lanes: %0d lines taken in %0d cycles (%0.2f a cycle), %0d offer cycles, lane time %0d",
               lines_taken, input_cycles, real'(lines_taken) / real'(input_cycles), offer_cycles,
               lane_cycles);
      if (mode == "rate") begin
        $display("lanes: link delivers %0.2f lines a cycle on this stream",
                 real'(stream_lines) / link_cycles);
      end
      if (half_full_refusals != 0) begin
        $error("buffer at most half full refused both lanes on %0d cycles", half_full_refusals);
        errors++;
      end
      if (all_ready && stream_lines <= RX_DATA_CREDITS && num_tlps <= RX_HDR_CREDITS
          && input_cycles > longint'(lane_cycles)) begin
        $error("input took %0d cycles against the lanes' %0d", input_cycles, lane_cycles);
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("completions %0d, UR %0d, write errors %0d, cycles %0d", cpl_seen, ur_seen,
             write_errors, cycle);
    begin
      string test_name;
      if (!$value$plusargs("test_name=%s", test_name)) test_name = {"inbound_", mode};
      $display("TEST PASSED: %s", test_name);
    end
    $finish;
  end

endmodule
