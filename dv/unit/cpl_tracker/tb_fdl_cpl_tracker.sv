// Completion tracker against a per-ID reference queue of expected R beats

module tb_fdl_cpl_tracker #(
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    parameter string TEST_NAME = "cpl_tracker"
);
  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned NumFunctions = 4;
  localparam int unsigned NumIds = 256;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ResetFunction = 2;
  localparam int unsigned ResetCto = 2;
  // A completion's data may leave on R from this many cycles after its last beat
  localparam int unsigned CplToRCycles = 8;
  // Bounds of the Tags section of the interface specification: the sweep
  // visits every tag once in SweepCycles, a timeout is detected within
  // TimeoutLateCycles past its limit (1,025 at 512 tags), and a free tag is
  // offered within OfferCycles
  localparam int unsigned SweepCycles = NUM_TAGS;
  localparam int unsigned TimeoutLateCycles = 512 + SweepCycles + 1;
  localparam int unsigned OfferCycles = 2 * NUM_TAGS;
  localparam int unsigned NumGens = 1 << GEN_W;

  typedef enum int {
    KIND_GOOD,
    KIND_UR,
    KIND_POISON,
    KIND_DROP,
    KIND_PURGE,
    KIND_BAD_LENGTH,
    KIND_FAILED
  } kind_e;

  typedef struct {
    int unsigned id;
    int unsigned func;
    int unsigned tag;
    int unsigned gen;
    int unsigned beats;
    int unsigned len_dw;
    int unsigned vc;
    bit last;
    kind_e kind;
    int unsigned alloc_cycle;
    int unsigned send_cycle;
    logic [LINE_W-1:0] data[2];
    int unsigned ticket;
    bit cpl_sent;
    bit returned;
    bit may_fail;
    bit must_fail;
    bit orphan;
    int unsigned late_after;
    bit cpl_done;
    int unsigned done_cycle;
    int unsigned cto_cycles;
    int unsigned tag_use;
    bit timeout_seen;
  } chunk_t;

  typedef struct {
    int unsigned chunk;
    int unsigned beat;
  } beat_ref_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic tag_valid;
  logic [TAG_W-1:0] tag;
  logic [GEN_W-1:0] tag_gen;
  logic tag_alloc = 1'b0;
  dma_tag_req_t tag_req = '0;
  logic cpl_valid = 1'b0;
  rx_cpl_beat_t cpl = '0;
  logic cpl_bare_valid = 1'b0;
  tlp_hdr_t cpl_bare = '0;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_retired = '0;
  logic np_purge_valid = 1'b0;
  logic [TAG_W-1:0] np_purge_tag = '0;
  cto_code_t [NumFunctions-1:0] cto_code;
  func_vec_t func_in_reset = '0;
  logic link_down = 1'b0;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;
  err_event_t err;
  err_event_t err_bare;
  func_vec_t func_busy;

  // Every chunk that is not failed is sent in the cycle after it takes its tag
  logic sent_valid = 1'b0;
  logic [TAG_W-1:0] sent_tag = '0;
  logic [FUNC_W-1:0] sent_func = '0;

  always @(posedge clk) begin
    sent_valid <= rst_n && tag_alloc && tag_valid && !tag_req.failed;
    sent_tag   <= tag;
    sent_func  <= tag_req.func;
  end

  fdl_cpl_tracker #(
      .NUM_FUNCTIONS(NumFunctions),
      .NUM_TAGS     (NUM_TAGS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tag_valid_o     (tag_valid),
      .tag_o           (tag),
      .tag_gen_o       (tag_gen),
      .tag_alloc_i     (tag_alloc),
      .tag_req_i       (tag_req),
      .sent_valid_i    (sent_valid),
      .sent_tag_i      (sent_tag),
      .sent_func_i     (sent_func),
      .cancel_valid_i  (1'b0),
      .cancel_tag_i    ('0),
      .cpl_valid_i     (cpl_valid),
      .cpl_i           (cpl),
      .cpl_bare_valid_i(cpl_bare_valid),
      .cpl_bare_i      (cpl_bare),
      .p_retired_i     (p_retired),
      .np_purge_valid_i(np_purge_valid),
      .np_purge_tag_i  (np_purge_tag),
      .cto_code_i      (cto_code),
      .func_in_reset_i (func_in_reset),
      .link_down_i     (link_down),
      .s_axi_rid_o     (rid),
      .s_axi_rdata_o   (rdata),
      .s_axi_rresp_o   (rresp),
      .s_axi_rlast_o   (rlast),
      .s_axi_rvalid_o  (rvalid),
      .s_axi_rready_i  (rready),
      .err_o           (err),
      .err_bare_o      (err_bare),
      .func_busy_o     (func_busy)
  );

  always #1 clk = ~clk;

  // Model state
  chunk_t chunks[$];
  beat_ref_t expect_q[NumIds][$];
  int unsigned live_tag[int unsigned];
  int unsigned pending_cpl[$];
  int unsigned late_cpl[$];
  int unsigned urgent_cpl[$];
  int unsigned purge_q[$];
  int unsigned posted[NUM_VCS];
  int unsigned retired[NUM_VCS];
  int unsigned stall_left[NUM_VCS];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned beats_checked = 0;
  int unsigned expected_err[err_code_e];
  int unsigned seen_err[err_code_e];
  int unsigned ticket_holds = 0;
  int unsigned gen_drops = 0;
  int unsigned reuse_drops = 0;
  int unsigned wrap_drops = 0;
  int unsigned older_drops = 0;
  int unsigned gen_jumps = 0;

  // Tag reuse: uses of each tag, the chunks of each tag whose completion has
  // not been sent, and a watch on the tag of a read that timed out until it is
  // offered again
  int unsigned tag_uses[NUM_TAGS];
  int unsigned last_gen[NUM_TAGS];
  int unsigned no_cpl_yet[NUM_TAGS][$];
  bit watch_active[NUM_TAGS];
  int unsigned watch_chunk[NUM_TAGS];
  int unsigned watch_deadline[NUM_TAGS];
  int unsigned error_cycles[$];
  int unsigned timeout_late_max = 0;
  int unsigned late_hold = 0;

  // Traffic knobs
  bit allow_alloc = 1'b0;
  bit allow_cpl = 1'b1;
  bit allow_fail_kinds = 1'b1;
  bit block_function[NumFunctions];
  int unsigned id_range = 8;
  int unsigned bare_percent = 0;
  int unsigned bare_sent = 0;
  int unsigned bare_beside = 0;
  // With +bare_late, stale completions go on the second port as Cpl UR
  bit bare_late = 1'b0;
  int unsigned bare_stale[$];
  int unsigned bare_stale_sent = 0;
  int unsigned rready_percent = 80;
  int unsigned alloc_percent = 20;

  // Rate measurement
  bit rate_mode = 1'b0;
  bit measuring = 1'b0;
  int unsigned rate_beats = 0;
  int unsigned waiting_cycles = 0;
  int unsigned waiting_beats = 0;

  // Burst being split
  int unsigned burst_left = 0;
  int unsigned burst_id;
  int unsigned burst_func;
  int unsigned burst_vc;

  // Completion being sent
  bit sending = 1'b0;
  int unsigned send_chunk;
  int unsigned send_beat;
  bit send_late;

  function automatic int unsigned cto_cycles(int unsigned func);
    return 1 << (10 + cto_code[func]);
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int i = 0; i < LINE_W / 32; i++) line[32*i+:32] = $urandom;
    return line;
  endfunction

  function automatic kind_e random_kind();
    int unsigned roll;
    if (!allow_fail_kinds) return KIND_GOOD;
    roll = $urandom_range(99);
    if (roll < 6) return KIND_UR;
    if (roll < 9) return KIND_POISON;
    if (roll < 12) return KIND_DROP;
    if (roll < 15) return KIND_PURGE;
    if (roll < 17) return KIND_BAD_LENGTH;
    return KIND_GOOD;
  endfunction

  function automatic void cpl_sent_for(int unsigned index);
    int unsigned t = chunks[index].tag;
    foreach (no_cpl_yet[t][i]) begin
      if (no_cpl_yet[t][i] == index) begin
        no_cpl_yet[t].delete(i);
        break;
      end
    end
  endfunction

  // A chunk without a completion keeps its tag until its timeout and its
  // generation until the completion comes, however late
  function automatic void check_reuse(int unsigned t, int unsigned gen);
    foreach (no_cpl_yet[t][i]) begin
      chunk_t old = chunks[no_cpl_yet[t][i]];
      if (cycle < old.alloc_cycle + old.cto_cycles) begin
        $error("tag %0d given again %0d cycles after chunk %0d took it, before its timeout of %0d",
               t, cycle - old.alloc_cycle, no_cpl_yet[t][i], old.cto_cycles);
        errors++;
      end
      if (old.gen == gen) begin
        $error("tag %0d given with generation %0d, still reserved by chunk %0d", t, gen,
               no_cpl_yet[t][i]);
        errors++;
      end
    end
  endfunction

  // Generations after gen that the chunks of tag t still reserve, in a row
  function automatic int unsigned reserved_run(int unsigned t, int unsigned gen);
    int unsigned run = 0;
    bit reserved;
    do begin
      reserved = 1'b0;
      foreach (no_cpl_yet[t][i]) begin
        if (chunks[no_cpl_yet[t][i]].gen == (gen + run + 1) % NumGens) reserved = 1'b1;
      end
      if (reserved) run++;
    end while (reserved && run < NumGens);
    return run;
  endfunction

  // Allocation, driven on the falling edge from the offered tag
  task automatic drive_alloc();
    chunk_t c;
    tag_alloc = 1'b0;
    if (!tag_valid) return;
    if (burst_left == 0) begin
      if (!allow_alloc || $urandom_range(99) >= alloc_percent) return;
      burst_id = $urandom_range(id_range - 1);
      if ($urandom_range(9) == 0) burst_id = $urandom_range(NumIds - 1);
      burst_func = $urandom_range(NumFunctions - 1);
      if (block_function[burst_func]) return;
      burst_vc   = $urandom_range(NUM_VCS - 1);
      burst_left = $urandom_range(1, 4);
    end
    c.kind = KIND_GOOD;
    c.cpl_sent = 1'b0;
    c.returned = 1'b0;
    c.may_fail = 1'b0;
    c.must_fail = 1'b0;
    c.orphan = 1'b0;
    c.ticket = 0;
    c.late_after = 0;
    c.cpl_done = 1'b0;
    c.done_cycle = 0;
    c.id = burst_id;
    c.func = burst_func;
    c.vc = burst_vc;
    c.tag = int'(tag);
    c.gen = int'(tag_gen);
    c.alloc_cycle = cycle;
    c.cto_cycles = cto_cycles(c.func);
    c.tag_use = tag_uses[c.tag];
    c.timeout_seen = 1'b0;
    if (block_function[c.func] || (allow_fail_kinds && $urandom_range(29) == 0)) begin
      // The bridge answers the rest of a burst with one failed entry
      c.kind = KIND_FAILED;
      c.beats = block_function[c.func] ? burst_left : $urandom_range(1, 9);
      c.last = 1'b1;
      burst_left = 1;
    end else begin
      c.kind  = random_kind();
      c.beats = (rate_beats != 0) ? rate_beats : $urandom_range(1, 2);
      c.last  = burst_left == 1;
    end
    c.len_dw = (c.beats == 1) ? $urandom_range(1, 32) : $urandom_range(33, 64);
    c.data[0] = random_line();
    c.data[1] = random_line();
    c.send_cycle = cycle + $urandom_range(8, 300);
    burst_left--;

    check_reuse(c.tag, c.gen);
    if (tag_uses[c.tag] != 0 && c.gen != (last_gen[c.tag] + 1) % NumGens) gen_jumps++;
    last_gen[c.tag] = c.gen;
    tag_uses[c.tag]++;
    tag_alloc = 1'b1;
    tag_req.arid = AXI_ID_W'(c.id);
    tag_req.func = FUNC_W'(c.func);
    tag_req.len_dw = READ_LEN_W'(c.len_dw);
    tag_req.beats_m1 = BEAT_CNT_W'(c.beats - 1);
    tag_req.last = c.last;
    tag_req.failed = c.kind == KIND_FAILED;

    if (c.kind == KIND_FAILED) begin
      c.must_fail = 1'b1;
    end else begin
      live_tag[c.tag] = chunks.size();
    end
    if (c.kind != KIND_FAILED && c.kind != KIND_PURGE) no_cpl_yet[c.tag].push_back(chunks.size());
    case (c.kind)
      KIND_GOOD, KIND_UR, KIND_POISON, KIND_BAD_LENGTH: pending_cpl.push_back(chunks.size());
      KIND_PURGE: purge_q.push_back(chunks.size());
      KIND_DROP: expected_err[ERR_CPL_TIMEOUT]++;
      default: ;
    endcase
    if (c.kind == KIND_UR) expected_err[ERR_CPL_STATUS]++;
    if (c.kind == KIND_POISON) expected_err[ERR_POISONED]++;
    if (c.kind == KIND_BAD_LENGTH) expected_err[ERR_UNEXPECTED_CPL]++;
    for (int unsigned b = 0; b < c.beats; b++) begin
      expect_q[c.id].push_back('{chunk: chunks.size(), beat: b});
    end
    chunks.push_back(c);
  endtask

  // One completion beat a cycle, beats of a TLP back to back or with gaps
  task automatic drive_cpl();
    chunk_t c;
    info_cpl_t info;
    cpl_valid = 1'b0;
    if (!sending) begin
      if (urgent_cpl.size() != 0) begin
        send_chunk = urgent_cpl.pop_front();
        send_late = 1'b1;
        chunks[send_chunk].cpl_sent = 1'b1;
        if (bare_late && chunks[send_chunk].kind == KIND_UR) begin
          bare_stale.push_back(send_chunk);
          return;
        end
      end else if (!allow_cpl) begin
        return;
      end else if (late_cpl.size() != 0 && $urandom_range(3) == 0) begin
        int unsigned pick;
        int unsigned owner;
        pick = $urandom_range(late_cpl.size() - 1);
        send_chunk = late_cpl[pick];
        if (chunks[send_chunk].late_after > cycle) return;
        // Wait a while for the tag to find a new owner, the case that only
        // the generation tells apart
        if (!live_tag.exists(
                chunks[send_chunk].tag
            ) && cycle < chunks[send_chunk].late_after + 4000 && $urandom_range(
                3
            ) != 0)
          return;
        late_cpl.delete(pick);
        if (live_tag.exists(chunks[send_chunk].tag)) begin
          owner = live_tag[chunks[send_chunk].tag];
          if (owner != send_chunk) reuse_drops++;
        end
        if (tag_uses[chunks[send_chunk].tag] >= chunks[send_chunk].tag_use + 1 + NumGens) begin
          wrap_drops++;
        end
        foreach (no_cpl_yet[chunks[send_chunk].tag][i]) begin
          int unsigned other = no_cpl_yet[chunks[send_chunk].tag][i];
          if (other != send_chunk && chunks[other].alloc_cycle > chunks[send_chunk].alloc_cycle &&
              chunks[other].timeout_seen) begin
            older_drops++;
            break;
          end
        end
        send_late = 1'b1;
        expected_err[ERR_UNEXPECTED_CPL]++;
        gen_drops++;
        if (bare_late) begin
          bare_stale.push_back(send_chunk);
          return;
        end
      end else begin
        int unsigned pick;
        int unsigned index;
        bit found = 1'b0;
        for (int attempt = 0; attempt < 4 && !found && pending_cpl.size() != 0; attempt++) begin
          pick  = $urandom_range(pending_cpl.size() - 1);
          index = pending_cpl[pick];
          found = chunks[index].send_cycle <= cycle && !block_function[chunks[index].func];
          // With the second port on, most UR completions are left to it
          if (bare_percent != 0 && chunks[index].kind == KIND_UR && $urandom_range(3) != 0) begin
            found = 1'b0;
          end
        end
        if (!found || (!rate_mode && $urandom_range(3) == 0)) return;
        pending_cpl.delete(pick);
        send_chunk = index;
        send_late = 1'b0;
        chunks[index].cpl_sent = 1'b1;
        chunks[index].ticket = posted[chunks[index].vc];
        if (posted[chunks[index].vc] != retired[chunks[index].vc]) ticket_holds++;
      end
      cpl_sent_for(send_chunk);
      sending   = 1'b1;
      send_beat = 0;
    end else if (!rate_mode && $urandom_range(7) == 0) begin
      return;
    end

    c = chunks[send_chunk];
    info = '0;
    info.status = (c.kind == KIND_UR) ? CPL_UR : CPL_SC;
    info.completer = FUNC_W'(c.func);
    cpl = '0;
    cpl.p_ticket = TICKET_W'(c.ticket);
    cpl.beat.hdr.tlp_type = (c.kind == KIND_UR) ? TLP_CPL : TLP_CPLD;
    cpl.beat.hdr.len_dw = LEN_W'((c.kind == KIND_BAD_LENGTH) ? c.len_dw ^ 1 : c.len_dw);
    cpl.beat.hdr.vc = c.vc[0];
    cpl.beat.hdr.ep = c.kind == KIND_POISON;
    cpl.beat.hdr.gen = GEN_W'(c.gen);
    cpl.beat.hdr.req_id = 16'(c.func);
    cpl.beat.hdr.tag = TAG_W'(c.tag);
    cpl.beat.hdr.info = 64'(info);
    // Later beats carry no header, so they get noise there
    if (send_beat != 0) begin
      cpl.p_ticket = TICKET_W'($urandom);
      cpl.beat.hdr = tlp_hdr_t'({$urandom, $urandom, $urandom, $urandom});
    end
    cpl.beat.sop = send_beat == 0;
    cpl.beat.data_valid = c.kind != KIND_UR;
    cpl.beat.data = c.data[send_beat];
    cpl_valid = 1'b1;
    if (c.kind == KIND_UR || send_beat + 1 == c.beats) begin
      cpl.beat.eop = 1'b1;
      sending = 1'b0;
      chunks[send_chunk].cpl_done = 1'b1;
      chunks[send_chunk].done_cycle = cycle;
      if (live_tag.exists(c.tag) && live_tag[c.tag] == send_chunk) begin
        live_tag.delete(c.tag);
      end
    end
    send_beat++;
  endtask

  // With +bare=P, a UR completion goes on the second port in P percent of
  // the cycles where one is due, mostly beside a beat of the first port

  task automatic drive_bare();
    int unsigned pick;
    int unsigned index;
    bit found;
    cpl_bare_valid = 1'b0;
    found = 1'b0;
    if (bare_stale.size() != 0 && (cpl_valid || $urandom_range(3) == 0)) begin
      index = bare_stale.pop_front();
      bare_stale_sent++;
      send_bare(index);
      return;
    end
    if (!allow_cpl || bare_percent == 0 || $urandom_range(99) >= bare_percent) return;
    // Mostly beside a beat of the first port, the case this port exists for
    if (!cpl_valid && $urandom_range(15) != 0) return;
    foreach (pending_cpl[i]) begin
      index = pending_cpl[i];
      if (!found && chunks[index].kind == KIND_UR && chunks[index].send_cycle <= cycle &&
          !block_function[chunks[index].func]) begin
        found = 1'b1;
        pick  = i;
      end
    end
    if (!found) return;
    index = pending_cpl[pick];
    pending_cpl.delete(pick);
    chunks[index].cpl_sent = 1'b1;
    chunks[index].ticket   = posted[chunks[index].vc];
    send_bare(index);
  endtask

  task automatic send_bare(int unsigned index);
    chunk_t c;
    info_cpl_t info;
    cpl_sent_for(index);
    c = chunks[index];
    info = '0;
    info.status = CPL_UR;
    info.completer = FUNC_W'(c.func);
    cpl_bare = '0;
    cpl_bare.tlp_type = TLP_CPL;
    cpl_bare.len_dw = LEN_W'(c.len_dw);
    cpl_bare.vc = c.vc[0];
    cpl_bare.gen = GEN_W'(c.gen);
    cpl_bare.req_id = 16'(c.func);
    cpl_bare.tag = TAG_W'(c.tag);
    cpl_bare.info = 64'(info);
    cpl_bare_valid = 1'b1;
    bare_sent++;
    if (cpl_valid) bare_beside++;
    if (live_tag.exists(c.tag) && live_tag[c.tag] == index) live_tag.delete(c.tag);
  endtask

  task automatic drive_purge();
    int unsigned index;
    np_purge_valid = 1'b0;
    if (purge_q.size() == 0) return;
    index = purge_q[0];
    if (chunks[index].alloc_cycle + 4 > cycle) return;
    void'(purge_q.pop_front());
    np_purge_valid = 1'b1;
    np_purge_tag   = TAG_W'(chunks[index].tag);
    if (live_tag.exists(chunks[index].tag) && live_tag[chunks[index].tag] == index) begin
      live_tag.delete(chunks[index].tag);
    end
  endtask

  // Posted writes arrive and retire, with long stalls now and then
  task automatic drive_tickets();
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      if (!rate_mode && $urandom_range(9) < 3 && posted[vc] - retired[vc] < 1500) posted[vc]++;
      if (stall_left[vc] != 0) begin
        stall_left[vc]--;
      end else if ($urandom_range(999) == 0) begin
        stall_left[vc] = $urandom_range(100, 700);
      end else if (retired[vc] != posted[vc] && $urandom_range(9) < 6) begin
        retired[vc]++;
      end
      p_retired[vc] = TICKET_W'(retired[vc]);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      drive_alloc();
      drive_cpl();
      drive_bare();
      drive_purge();
      drive_tickets();
      rready = $urandom_range(99) < rready_percent;
    end
  end

  // A cycle counts as waiting when the front chunk of any ID has had its data
  // for CplToRCycles, and every waiting cycle must carry an R beat
  function automatic void rate_sample();
    bit waiting = 1'b0;
    for (int id = 0; id < NumIds; id++) begin
      if (expect_q[id].size() != 0) begin
        chunk_t c = chunks[expect_q[id][0].chunk];
        if (c.cpl_done && cycle >= c.done_cycle + CplToRCycles) waiting = 1'b1;
      end
    end
    if (waiting) begin
      waiting_cycles++;
      if (rvalid && rready) waiting_beats++;
    end
  endfunction

  // R checks against the reference queues
  always @(posedge clk) begin
    if (rst_n && measuring) rate_sample();
    if (rst_n && rvalid && rready) begin
      beat_ref_t ref_beat;
      chunk_t c;
      bit want_err;
      if (expect_q[rid].size() == 0) begin
        $error("R beat on ID %0d with nothing expected", rid);
        errors++;
      end else begin
        ref_beat = expect_q[rid].pop_front();
        c = chunks[ref_beat.chunk];
        want_err = c.kind != KIND_GOOD || c.must_fail;
        beats_checked++;
        if (rlast !== (c.last && ref_beat.beat + 1 == c.beats)) begin
          $error("ID %0d chunk %0d beat %0d: RLAST %0b", rid, ref_beat.chunk, ref_beat.beat, rlast);
          errors++;
        end
        if (want_err && rresp !== AXI_RESP_SLVERR) begin
          $error("ID %0d chunk %0d (kind %s): expected SLVERR, got %0d", rid, ref_beat.chunk,
                 c.kind.name(), rresp);
          errors++;
        end
        if (!want_err && rresp == AXI_RESP_SLVERR && !c.may_fail) begin
          $error("ID %0d chunk %0d: unexpected SLVERR (tag %0d, allocated %0d, completion %0s)",
                 rid, ref_beat.chunk, c.tag, c.alloc_cycle, c.cpl_sent ? "sent" : "not sent");
          errors++;
        end
        if (!want_err && rresp == AXI_RESP_OKAY) begin
          if (rdata !== c.data[ref_beat.beat]) begin
            $error("ID %0d chunk %0d beat %0d: data mismatch", rid, ref_beat.chunk, ref_beat.beat);
            errors++;
          end
          if (!c.cpl_sent) begin
            $error("ID %0d chunk %0d: data before its completion", rid, ref_beat.chunk);
            errors++;
          end
          if (retired[c.vc] < c.ticket) begin
            $error("ID %0d chunk %0d: data passed posted ticket %0d (retired %0d)", rid,
                   ref_beat.chunk, c.ticket, retired[c.vc]);
            errors++;
          end
        end
        if (c.kind == KIND_DROP && !c.may_fail && cycle < c.alloc_cycle + cto_cycles(c.func)) begin
          $error("ID %0d chunk %0d: timed out after %0d cycles", rid, ref_beat.chunk,
                 cycle - c.alloc_cycle);
          errors++;
        end
        if (ref_beat.beat + 1 == c.beats) begin
          chunks[ref_beat.chunk].returned = 1'b1;
          if (c.kind == KIND_DROP && $urandom_range(1) == 0) begin
            chunks[ref_beat.chunk].late_after = cycle + $urandom_range(late_hold);
            late_cpl.push_back(ref_beat.chunk);
          end
          if (c.kind == KIND_DROP && !c.may_fail) begin
            watch_active[c.tag] = 1'b1;
            watch_chunk[c.tag] = ref_beat.chunk;
            watch_deadline[c.tag] = cycle + 8 + OfferCycles +
                (SweepCycles + 4) * reserved_run(c.tag, c.gen);
          end
          if (c.kind == KIND_DROP && live_tag.exists(c.tag) && live_tag[c.tag] == ref_beat.chunk)
            live_tag.delete(c.tag);
        end
      end
    end
  end

  // Error events of both ports
  always @(posedge clk) begin
    if (rst_n) begin
      if (err.valid && err.code == ERR_CPL_TIMEOUT)
        check_timeout(int'(err.hdr.tag), int'(err.hdr.gen));
      if (err.valid && err.code != ERR_CPL_TIMEOUT) begin
        error_cycles.push_back(cycle);
        if (error_cycles.size() > 4096) void'(error_cycles.pop_front());
      end
      if (err.valid) begin
        if (seen_err.exists(err.code)) seen_err[err.code]++;
        else seen_err[err.code] = 1;
        if (!err.func_known || int'(err.func) >= NumFunctions) begin
          $error("error event with function %0d", err.func);
          errors++;
        end
      end
      if (err_bare.valid) begin
        if (seen_err.exists(err_bare.code)) seen_err[err_bare.code]++;
        else seen_err[err_bare.code] = 1;
        if (!err_bare.func_known || int'(err_bare.func) >= NumFunctions) begin
          $error("second port error event with function %0d", err_bare.func);
          errors++;
        end
      end
    end
  end

  // A logged timeout comes no earlier than its limit and at most
  // TimeoutLateCycles later, plus a sweep for every completion error logged
  // since the limit, because a timeout gives way to one on err_o. The log is
  // registered, so it comes a cycle after the timeout.
  function automatic void check_timeout(int unsigned t, int unsigned gen);
    bit found = 1'b0;
    foreach (no_cpl_yet[t][i]) begin
      chunk_t c = chunks[no_cpl_yet[t][i]];
      if (!found && c.gen == gen && !c.timeout_seen) begin
        int unsigned limit = c.alloc_cycle + c.cto_cycles;
        int unsigned deferrals = 0;
        int unsigned latest;
        foreach (error_cycles[e]) if (error_cycles[e] >= limit) deferrals++;
        latest = limit + TimeoutLateCycles + 1 + SweepCycles * deferrals;
        found = 1'b1;
        chunks[no_cpl_yet[t][i]].timeout_seen = 1'b1;
        if (cycle >= limit && deferrals == 0 && cycle - limit > timeout_late_max) begin
          timeout_late_max = cycle - limit;
        end
        if (cycle < limit || cycle > latest) begin
          $error("chunk %0d (tag %0d) timed out %0d cycles after it took its tag, limit %0d",
                 no_cpl_yet[t][i], t, cycle - c.alloc_cycle, c.cto_cycles);
          errors++;
        end
      end
    end
    if (!found) begin
      $error("timeout logged for tag %0d generation %0d without an open chunk", t, gen);
      errors++;
    end
  endfunction

  // The tag of a read that timed out is offered again within OfferCycles once
  // its SLVERR beats are out, and a sweep later for each generation after it
  // that is still reserved
  always @(posedge clk) begin
    if (rst_n) begin
      if (tag_valid && watch_active[int'(tag)]) watch_active[int'(tag)] = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (watch_active[t] && cycle > watch_deadline[t] && !(tag_valid && tag == TAG_W'(t))) begin
          $error("tag %0d of chunk %0d not offered again by cycle %0d", t, watch_chunk[t],
                 watch_deadline[t]);
          errors++;
          watch_active[t] = 1'b0;
        end
      end
    end
  end

  // A function with a chunk allocated and not yet returned must read busy
  always @(posedge clk) begin
    if (rst_n) begin
      for (
          int unsigned index = chunks.size() > 64 ? chunks.size() - 64 : 0;
          index < chunks.size();
          index++
      ) begin
        if (!chunks[index].returned && chunks[index].alloc_cycle + 2 < cycle &&
            !func_in_reset[chunks[index].func] && !func_busy[chunks[index].func]) begin
          $error("function %0d not busy while chunk %0d is open (tag %0d, kind %s, allocated %0d)",
                 chunks[index].func, index, chunks[index].tag, chunks[index].kind.name(),
                 chunks[index].alloc_cycle);
          errors++;
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  function automatic int unsigned open_beats();
    int unsigned total = 0;
    for (int id = 0; id < NumIds; id++) total += expect_q[id].size();
    return total;
  endfunction

  task automatic drain(input int unsigned limit, input string phase);
    int unsigned waited = 0;
    while ((open_beats() != 0 || pending_cpl.size() != 0 || purge_q.size() != 0 || sending) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (open_beats() != 0) begin
      $error("%s: %0d R beats never returned", phase, open_beats());
      errors++;
    end
  endtask

  task automatic check_err_counts(input string phase);
    err_code_e codes[] = '{ERR_UNEXPECTED_CPL, ERR_CPL_STATUS, ERR_POISONED, ERR_CPL_TIMEOUT};
    foreach (codes[i]) begin
      int unsigned want = expected_err.exists(codes[i]) ? expected_err[codes[i]] : 0;
      int unsigned got = seen_err.exists(codes[i]) ? seen_err[codes[i]] : 0;
      if (want != got) begin
        $error("%s: %s logged %0d times, expected %0d", phase, codes[i].name(), got, want);
        errors++;
      end
    end
  endtask

  // Function reset: the function's open reads fail at once, its orphans are
  // dropped quietly while their tags last, and it reads idle within its bound
  task automatic reset_phase();
    int unsigned func = ResetFunction;
    int unsigned start;
    int unsigned orphans[$];
    int unsigned early[$];
    int unsigned late[$];
    bit went_idle = 1'b0;

    block_function[func] = 1'b1;
    repeat (20) @(posedge clk);
    foreach (chunks[i]) begin
      if (chunks[i].func == func && !chunks[i].returned) begin
        chunks[i].may_fail = 1'b1;
        if (!chunks[i].cpl_sent && chunks[i].kind == KIND_GOOD) begin
          chunks[i].must_fail = 1'b1;
          chunks[i].orphan = 1'b1;
          orphans.push_back(i);
        end
      end
    end
    begin
      int unsigned kept[$];
      foreach (pending_cpl[i])
      if (chunks[pending_cpl[i]].func != func) kept.push_back(pending_cpl[i]);
      pending_cpl = kept;
    end
    @(negedge clk);
    func_in_reset[func] = 1'b1;
    start = cycle;

    // Recent orphans answer early and vanish without a trace. The others
    // answer after their timeout, with the old generation.
    foreach (orphans[i]) begin
      if (i % 2 == 0 && chunks[orphans[i]].alloc_cycle + 2000 > start) begin
        early.push_back(orphans[i]);
      end else begin
        chunks[orphans[i]].late_after = chunks[orphans[i]].alloc_cycle + cto_cycles(func) + 1024 +
            NUM_TAGS + 600;
        late.push_back(orphans[i]);
      end
    end
    repeat (100) @(posedge clk);
    foreach (early[i]) urgent_cpl.push_back(early[i]);

    while (cycle < start + cto_cycles(
        func
    ) + 200) begin
      @(posedge clk);
      if (!func_busy[func]) went_idle = 1'b1;
      if (func_busy[func] == 1'b0 && cycle < start + cto_cycles(func)) begin
        foreach (late[i]) begin
          if (chunks[late[i]].alloc_cycle + cto_cycles(func) > cycle) begin
            $error("function %0d idle at %0d while orphan %0d is held", func, cycle - start,
                   late[i]);
            errors++;
            break;
          end
        end
      end
    end
    if (!went_idle || func_busy[func]) begin
      $error("function %0d still busy %0d cycles after its reset began", func, cycle - start);
      errors++;
    end

    foreach (late[i]) late_cpl.push_back(late[i]);
    @(negedge clk);
    func_in_reset[func] = 1'b0;
    block_function[func] = 1'b0;

    // The function comes out of reset with a longer timeout, as its reset
    // value would give it. Orphans still held must keep the timeout they were
    // sent with, so their late completions find a new generation.
    cto_code[func] = cto_code_t'(ResetCto + 1);
  endtask

  // Link down fails every open read at once. It is held for fewer cycles than
  // a sweep takes, and the reads must come back well before any timeout.
  task automatic link_down_phase();
    int unsigned limit;
    int unsigned stale_ur[$];
    block_function = '{default: 1'b1};
    allow_cpl = 1'b0;
    repeat (10) @(posedge clk);
    wait (!sending);
    foreach (chunks[i]) begin
      if (!chunks[i].returned) begin
        chunks[i].may_fail = 1'b1;
        if (!chunks[i].cpl_sent) chunks[i].must_fail = 1'b1;
      end
    end
    // With +bare_late the UR completions of the open reads still come, after
    // the link down, on the second port
    foreach (pending_cpl[i]) begin
      if (bare_late && chunks[pending_cpl[i]].kind == KIND_UR) stale_ur.push_back(pending_cpl[i]);
    end
    pending_cpl.delete();
    purge_q.delete();
    @(negedge clk);
    link_down = 1'b1;
    limit = 2 * open_beats() + 200;
    repeat (8) @(posedge clk);
    @(negedge clk);
    link_down = 1'b0;
    foreach (stale_ur[i]) begin
      chunks[stale_ur[i]].cpl_sent = 1'b1;
      bare_stale.push_back(stale_ur[i]);
    end
    drain(limit, "link down");
    allow_cpl = 1'b1;
    block_function = '{default: 1'b0};
  endtask

  // Saturating reads with every completion good and no posted writes ahead
  task automatic rate_phase(input int unsigned cycles);
    allow_fail_kinds = 1'b0;
    rready_percent = 100;
    alloc_percent = 100;
    id_range = 4;
    allow_alloc = 1'b1;
    repeat (2000) @(posedge clk);
    measuring = 1'b1;
    repeat (cycles) @(posedge clk);
    measuring = 1'b0;
    allow_alloc = 1'b0;
    drain(40000, "rate");
    $display("R rate: %0d beats in %0d cycles with data waiting (%0d missed)", waiting_beats,
             waiting_cycles, waiting_cycles - waiting_beats);
    if (waiting_cycles < cycles / 2) begin
      $error("data waited in only %0d of %0d cycles", waiting_cycles, cycles);
      errors++;
    end
    if (waiting_beats != waiting_cycles) begin
      $error("R missed %0d of %0d cycles with data waiting", waiting_cycles - waiting_beats,
             waiting_cycles);
      errors++;
    end
  endtask

  string run_name;

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // Few tags wait long for their timeouts, so the small build runs longer
    if (!$value$plusargs("cycles=%d", cycles)) cycles = (NUM_TAGS < 64) ? 60000 : 30000;
    if (!$value$plusargs("bare=%d", bare_percent)) bare_percent = 0;
    bare_late = $test$plusargs("bare_late");
    if (!$value$plusargs("rate_beats=%d", rate_beats)) rate_beats = 0;
    if (!$value$plusargs("late_hold=%d", late_hold)) late_hold = 0;
    rate_mode = $test$plusargs("rate");
    void'($urandom(seed));
    for (int f = 0; f < NumFunctions; f++) begin
      cto_code[f] = (f == ResetFunction) ? cto_code_t'(ResetCto) :
          cto_code_t'($urandom_range(1, 2));
      block_function[f] = 1'b0;
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      posted[vc] = 0;
      retired[vc] = 0;
      stall_left[vc] = 0;
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (rate_mode) begin
      rate_phase(cycles);
      if (beats_checked < 1000) begin
        $error("only %0d R beats checked", beats_checked);
        errors++;
      end
      if (errors != 0) $fatal(1, "%0d errors, %0d R beats checked", errors, beats_checked);
      if (!$value$plusargs("test_name=%s", run_name)) run_name = TEST_NAME;
      $display("TEST PASSED: %s (%0d R beats)", run_name, beats_checked);
      $finish;
    end

    // Random traffic
    allow_alloc = 1'b1;
    repeat (cycles) @(posedge clk);
    allow_alloc = 1'b0;
    drain(40000, "random traffic");
    wait (late_cpl.size() == 0 && bare_stale.size() == 0 && !sending);
    repeat (200) @(posedge clk);
    check_err_counts("random traffic");

    // Function reset under traffic from the others, then late completions
    allow_fail_kinds = 1'b0;
    allow_alloc = 1'b1;
    repeat (3000) @(posedge clk);
    reset_phase();
    repeat (cto_cycles(ResetFunction) + 2000) @(posedge clk);
    allow_alloc = 1'b0;
    drain(40000, "function reset");
    wait (late_cpl.size() == 0 && bare_stale.size() == 0 && !sending);
    repeat (200) @(posedge clk);
    check_err_counts("function reset");

    // Link down with reads open
    allow_alloc = 1'b1;
    repeat (2000) @(posedge clk);
    allow_alloc = 1'b0;
    link_down_phase();
    allow_alloc = 1'b1;
    repeat (2000) @(posedge clk);
    allow_alloc = 1'b0;
    drain(40000, "after link down");

    if (beats_checked < 1000) begin
      $error("only %0d R beats checked", beats_checked);
      errors++;
    end
    if (ticket_holds == 0) begin
      $error("no completion had to wait for its ticket");
      errors++;
    end
    if (gen_drops == 0 || reuse_drops == 0) begin
      $error("%0d late completions sent, %0d to a reused tag", gen_drops, reuse_drops);
      errors++;
    end
    if (bare_late) begin
      $display("second port: %0d stale completions", bare_stale_sent);
      if (bare_stale_sent == 0) begin
        $error("no stale completion went on the second port");
        errors++;
      end
    end
    if (late_hold != 0 && (wrap_drops == 0 || older_drops == 0 || gen_jumps == 0)) begin
      $error("late completions: %0d after a generation wrap, %0d older than another, %0d skips",
             wrap_drops, older_drops, gen_jumps);
      errors++;
    end
    if (bare_percent != 0) begin
      $display("second port: %0d completions, %0d beside one on the first port", bare_sent,
               bare_beside);
      if (bare_beside == 0) begin
        $error("no two completions arrived in one cycle");
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%0d errors, %0d R beats checked", errors, beats_checked);
    if (!$value$plusargs("test_name=%s", run_name)) run_name = TEST_NAME;
    $display("TEST PASSED: %s (%0d R beats, %0d chunks, %0d late completions, %0d to reused tags)",
             run_name, beats_checked, chunks.size(), gen_drops, reuse_drops);
    $display("late completions after a generation wrap %0d, older than another %0d, skips %0d",
             wrap_drops, older_drops, gen_jumps);
    $display("latest timeout log %0d cycles past its limit", timeout_late_max);
    $finish;
  end

endmodule
