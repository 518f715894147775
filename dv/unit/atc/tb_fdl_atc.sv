// Translation cache against a host page table model with versions and an epoch scoreboard

module tb_fdl_atc;
  import fdl_pkg::*;

  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned NumIds = 32;
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotsPerFunction = 16;
  localparam int unsigned InvDepth = 32;
  localparam int unsigned ResetExtra = 512;
  localparam int unsigned MinReset = 16;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  // Completion kinds the host can answer with
  typedef enum int {
    ANSWER_GOOD,
    ANSWER_UR,
    ANSWER_POISONED,
    ANSWER_BAD_SIZE,
    ANSWER_BAD_LENGTH,
    ANSWER_LOST,
    ANSWER_BAD_LOWER
  } answer_e;

  // One version of a host mapping: a page of 2^size_log2 bytes of one function
  typedef struct {
    int func;
    longint base;
    int size_log2;
    longint xbase;
    bit read_ok;
    bit write_ok;
    bit fault;
    longint created;
    longint removed;
    int removed_by;
  } region_t;

  typedef struct {
    int func;
    longint page;
    bit write;
    longint accept;
  } lookup_t;

  typedef struct {
    int tag;
    int func;
    longint page;
    int size_log2;
    longint arrival;
    bit optional;
    bit completed;
    longint completed_at;
    bit overflow;
  } inv_t;

  typedef struct {
    int tag;
    int gen;
    int func;
    longint page;
    longint sent;
    longint due;
    answer_e kind;
    logic [63:0] payload;
    bit crossed;
    bit stale;
  } answer_t;

  typedef struct {
    int region;
    int epoch;
    longint due;
    longint released;
  } use_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic lookup_valid[2];
  atc_req_t lookup[2];
  logic lookup_ready[2];
  logic result_valid[2];
  atc_rsp_t result[2];
  xlat_tag_t release_tag[NUM_XLAT_RELEASE];
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  logic misc_ready_drawn = 1'b0;
  logic misc_ready;
  logic req_done = 1'b0;
  logic [FUNC_W-1:0] req_done_func = '0;
  logic ats_cpl_valid = 1'b0;
  rx_beat_t ats_cpl = '0;
  logic inv_valid = 1'b0;
  tlp_hdr_t inv = '0;
  logic inv_ready;
  func_vec_t ats_enable = '0;
  func_vec_t func_in_reset = '0;
  func_vec_t [NUM_VCS-1:0] posted_stall = '0;
  cto_code_t [NUM_FUNCTIONS-1:0] cto_code;
  logic link_down = 1'b0;
  err_event_t err[fdl_atc_pkg::ATC_ERR_SOURCES];
  func_vec_t func_busy;

  fdl_atc u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_valid_i (lookup_valid),
      .lookup_i       (lookup),
      .lookup_ready_o (lookup_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .release_i      (release_tag),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready),
      .req_done_i     (req_done),
      .req_done_func_i(req_done_func),
      .ats_cpl_valid_i(ats_cpl_valid),
      .ats_cpl_i      (ats_cpl),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv),
      .inv_ready_o    (inv_ready),
      .ats_enable_i   (ats_enable),
      .func_in_reset_i(func_in_reset),
      .posted_stall_i (posted_stall),
      .cto_code_i     (cto_code),
      .link_down_i    (link_down),
      .err_o          (err),
      .func_busy_o    (func_busy)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  string test_name;
  int unsigned errors = 0;
  longint cycle = 0;

  region_t regions[$];
  inv_t invs[$];
  answer_t answers[$];
  use_t uses[$];
  lookup_t open_lookup[2][NumIds];
  bit is_open[2][NumIds];
  int last_gen[NumSlots];
  bit request_open[NumSlots];
  int request_func[NumSlots];
  longint request_page[NumSlots];
  longint request_sent[NumSlots];
  bit request_crossed[NumSlots];
  bit held_timeout[NumSlots];
  longint blocked_last[NUM_FUNCTIONS];
  longint failed_answer_last[NUM_FUNCTIONS];
  longint lost_sent_last[NUM_FUNCTIONS];
  longint stalled_last[NUM_FUNCTIONS];
  longint refused_last[NUM_FUNCTIONS];
  longint inv_arrival_last[NUM_FUNCTIONS];
  bit stale_pending = 0;
  int stale_count = 0;
  int stale_tag;
  int stale_gen;

  // Knobs
  int lookup_percent = 0;
  int misc_ready_percent = 100;
  int answer_delay_min = 4;
  int answer_delay_max = 40;
  int release_delay_max = 30;
  int bad_answer_percent = 0;
  int lost_percent = 0;
  int malformed_percent = 0;
  bit hold_answers = 0;
  int active_funcs[$];
  longint page_pool[NUM_FUNCTIONS][$];
  int fixed_func = -1;
  longint fixed_page = -1;

  // Counters
  int unsigned results_ok = 0;
  int unsigned results_fail = 0;
  int unsigned requests_seen = 0;
  int unsigned merges_possible = 0;
  int unsigned inv_completions = 0;
  int unsigned err_count[16];
  int unsigned unexpected_injected = 0;
  int unsigned malformed_sent = 0;
  int unsigned stale_mid_walk = 0;
  int max_slots_open = 0;
  int last_request_tag = -1;

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // ---------------------------------------------------------------------------
  // Host page table
  // ---------------------------------------------------------------------------

  function automatic longint page_mask(int size_log2);
    return ~((longint'(1) << (size_log2 - 12)) - 1);
  endfunction

  function automatic bit covers(region_t region, int func, longint page);
    return region.func == func && ((page & page_mask(region.size_log2)) == region.base);
  endfunction

  // Current region of a page, or -1
  function automatic int current_region(int func, longint page);
    for (int index = regions.size() - 1; index >= 0; index--) begin
      if (regions[index].removed == Never && covers(regions[index], func, page)) return index;
    end
    return -1;
  endfunction

  function automatic longint translate(region_t region, longint page);
    return (region.xbase & page_mask(region.size_log2)) | (page & ~page_mask(region.size_log2));
  endfunction

  function automatic longint fresh_xbase(int size_log2);
    longint value;
    value = {$urandom(), $urandom()};
    value = value & 64'h000F_FFFF_FFFF_FFFF;
    return value & page_mask(size_log2);
  endfunction

  function automatic int add_region(int func, longint page, int size_log2, bit read_ok,
                                    bit write_ok, bit fault);
    region_t region;
    region.func = func;
    region.base = page & page_mask(size_log2);
    region.size_log2 = size_log2;
    region.xbase = fresh_xbase(size_log2);
    region.read_ok = read_ok;
    region.write_ok = write_ok;
    region.fault = fault;
    region.created = cycle;
    region.removed = Never;
    region.removed_by = -1;
    regions.push_back(region);
    return regions.size() - 1;
  endfunction

  // Translation completion payload for the host's current view of a page
  function automatic logic [63:0] host_payload(int func, longint page);
    trans_result_t answer;
    int index;
    answer = '0;
    index = current_region(func, page);
    if (index < 0) begin
      answer.fault = 1'b1;
      answer.size_log2 = 6'd12;
      return 64'(answer);
    end
    answer.page = regions[index].xbase[51:0];
    answer.size_log2 = 6'(regions[index].size_log2);
    answer.read_ok = regions[index].read_ok;
    answer.write_ok = regions[index].write_ok;
    answer.fault = regions[index].fault;
    return 64'(answer);
  endfunction

  // ---------------------------------------------------------------------------
  // DMA bridge: lookups on both ports
  // ---------------------------------------------------------------------------

  function automatic bit pick_lookup(int port, output atc_req_t request);
    int free_ids[$];
    int func;
    longint page;
    for (int id = 0; id < NumIds; id++) if (!is_open[port][id]) free_ids.push_back(id);
    if (free_ids.size() == 0 || active_funcs.size() == 0) return 0;
    func = (fixed_func >= 0) ? fixed_func : active_funcs[$urandom_range(active_funcs.size() - 1)];
    if (fixed_page >= 0) begin
      page = fixed_page;
    end else begin
      if (page_pool[func].size() == 0) return 0;
      page = page_pool[func][$urandom_range(page_pool[func].size() - 1)];
    end
    request.id = ATC_ID_W'(free_ids[$urandom_range(free_ids.size() - 1)]);
    request.func = FUNC_W'(func);
    request.page = PAGE_W'(page);
    request.write = (port == 0);
    return 1;
  endfunction

  // Directed lookups wait in these queues and go requests_before random ones
  atc_req_t directed[2][$];
  logic lookup_ready_seen[2];
  bit port_enable[2] = '{1, 1};

  always @(negedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (!lookup_valid[port] || lookup_ready_seen[port]) begin
        atc_req_t request;
        lookup_valid[port] <= 1'b0;
        if (rst_n && directed[port].size() != 0 && !is_open[port][directed[port][0].id]) begin
          lookup_valid[port] <= 1'b1;
          lookup[port] <= directed[port].pop_front();
        end else if (rst_n && directed[port].size() == 0 && port_enable[port] &&
                     $urandom_range(99) < lookup_percent && pick_lookup(port, request)) begin
          lookup_valid[port] <= 1'b1;
          lookup[port] <= request;
        end
      end
    end
  end

  initial begin
    for (int port = 0; port < 2; port++) begin
      lookup_valid[port] = 1'b0;
      lookup[port] = '0;
      lookup_ready_seen[port] = 1'b0;
    end
    for (int index = 0; index < NUM_XLAT_RELEASE; index++) release_tag[index] = '0;
    for (int func = 0; func < NUM_FUNCTIONS; func++) begin
      cto_code[func] = 4'd0;
      blocked_last[func] = -1;
      failed_answer_last[func] = -Never;
      lost_sent_last[func] = -Never;
      stalled_last[func] = -Never;
      refused_last[func] = -Never;
      inv_arrival_last[func] = -Never;
    end
    for (int slot = 0; slot < NumSlots; slot++) last_gen[slot] = -1;
  end

  // Lookups accepted, with their id marked open
  always @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      lookup_ready_seen[port] <= lookup_valid[port] && lookup_ready[port];
      if (rst_n && lookup_valid[port] && lookup_ready[port]) begin
        int id;
        id = int'(lookup[port].id);
        if (is_open[port][id]) fail($sformatf("port %0d id %0d reused while open", port, id));
        is_open[port][id] = 1;
        open_lookup[port][id].func = int'(lookup[port].func);
        open_lookup[port][id].page = longint'(lookup[port].page);
        open_lookup[port][id].write = lookup[port].write;
        open_lookup[port][id].accept = cycle;
      end
    end
  end

  // A function counts as blocked while it is in reset, disabled or the link is down. Its
  // requests are not sent while it is stalled on VC 0 or the transmit queues refuse them,
  // so they can time out.
  always @(posedge clk) begin
    for (int func = 0; func < NUM_FUNCTIONS; func++) begin
      if (func_in_reset[func] || !ats_enable[func] || link_down) blocked_last[func] = cycle;
      if (posted_stall[0][func]) stalled_last[func] = cycle;
    end
    if (misc_valid && !misc_ready && misc_desc.hdr.tlp_type == TLP_TRANS_REQ) begin
      refused_last[int'(misc_desc.func)] = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Results against the page table
  // ---------------------------------------------------------------------------

  // A version may be used while its invalidation has not completed
  function automatic bit usable(int index, longint since);
    int inv_index;
    if (regions[index].created > cycle) return 0;
    if (regions[index].removed_by < 0) return 1;
    inv_index = regions[index].removed_by;
    if (inv_index >= invs.size()) return 1;
    return invs[inv_index].completed_at >= since;
  endfunction

  function automatic bit version_denies(int index, bit write);
    return regions[index].fault || (write ? !regions[index].write_ok : !regions[index].read_ok);
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (rst_n && result_valid[port]) begin
        int id;
        lookup_t request;
        id = int'(result[port].id);
        if (!is_open[port][id]) begin
          fail($sformatf("result on port %0d for id %0d that is not open", port, id));
        end else begin
          request = open_lookup[port][id];
          if ($test$plusargs("verbose")) begin
            $display("[%0d] result port %0d id %0d function %0d page %h ok %0d page %h epoch %0d",
                     cycle, port, id, request.func, request.page, result[port].ok,
                     result[port].page, result[port].epoch);
          end
          is_open[port][id] = 0;
          if (result[port].ok) check_ok(port, request, result[port]);
          else check_fail(port, request);
        end
      end
    end
  end

  task automatic check_ok(int port, lookup_t request, atc_rsp_t response);
    int found;
    use_t use_entry;
    found = -1;
    results_ok++;
    for (int index = 0; index < regions.size(); index++) begin
      if (covers(regions[index], request.func, request.page) &&
          translate(regions[index], request.page) == longint'(response.page)) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail($sformatf("ok result page %h for function %0d page %h matches no mapping", response.page,
                     request.func, request.page));
      return;
    end
    if (regions[found].removed_by >= 0 && regions[found].removed_by < invs.size() &&
        invs[regions[found].removed_by].completed) begin
      fail($sformatf("function %0d page %h used a mapping whose invalidation tag %0d completed",
                     request.func, request.page, invs[regions[found].removed_by].tag));
    end
    if (regions[found].removed_by < 0 && regions[found].removed <= request.accept) begin
      fail($sformatf("function %0d page %h used a mapping dropped at cycle %0d, before the lookup",
                     request.func, request.page, regions[found].removed));
    end
    if (version_denies(found, request.write)) begin
      fail($sformatf("ok result for function %0d page %h that its mapping forbids", request.func,
                     request.page));
    end
    if (regions[found].removed_by >= 0 && regions[found].removed_by < invs.size() &&
        invs[regions[found].removed_by].arrival < cycle) begin
      stale_mid_walk++;
    end
    use_entry.region = found;
    use_entry.epoch = int'(response.epoch);
    use_entry.due = cycle + $urandom_range(release_delay_max);
    use_entry.released = Never;
    uses.push_back(use_entry);
  endtask

  task automatic check_fail(int port, lookup_t request);
    bit cause;
    results_fail++;
    cause = (blocked_last[request.func] >= request.accept);
    cause |= (failed_answer_last[request.func] >= request.accept - 8);
    cause |= (lost_sent_last[request.func] >= request.accept - (longint'(1) << 10) - 64);
    cause |= (stalled_last[request.func] >= request.accept - (longint'(1) << 10) - 64);
    cause |= (refused_last[request.func] >= request.accept - (longint'(1) << 10) - 64);
    for (int index = 0; index < regions.size(); index++) begin
      if (covers(regions[index], request.func, request.page) &&
          regions[index].created <= cycle && usable(index, request.accept) &&
          version_denies(index, request.write)) begin
        cause = 1;
      end
    end
    if (current_region(request.func, request.page) < 0) cause = 1;
    if (!cause) begin
      fail($sformatf("ok=0 on port %0d for function %0d page %h without a cause", port,
                     request.func, request.page));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Packer and queues: releases after random delays, up to six a cycle
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    int used;
    used = 0;
    for (int index = 0; index < NUM_XLAT_RELEASE; index++) release_tag[index] <= '0;
    foreach (uses[index]) begin
      if (uses[index].released == Never && uses[index].due <= cycle && used < NUM_XLAT_RELEASE) begin
        release_tag[used] <= '{valid: 1'b1, epoch: EPOCH_W'(uses[index].epoch)};
        uses[index].released = cycle;
        used++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host: translation requests, completions, invalidations
  // ---------------------------------------------------------------------------

  // Transmit queues: a translation request that they take waits there until its header is
  // read back, which they report with its function, one a cycle. They take at most 32, and
  // the cache must never offer one while 32 wait. No request of a function with any waiting
  // may be taken while 24 or more wait.
  localparam int unsigned QueueCap = 32;
  localparam int unsigned QueueLimit = 24;

  typedef struct {
    int func;
    longint due;
  } queued_t;

  queued_t queued[$];
  int waiting_of[NUM_FUNCTIONS];
  int waiting_total = 0;
  int most_waiting = 0;
  bit hold_reports = 0;
  int report_delay_max = 12;
  int forced_reports[$];
  longint report_seen = -Never;
  int last_request_func = -1;
  longint last_request_at = -Never;

  always @(negedge clk) begin
    int index;
    index = -1;
    req_done <= 1'b0;
    if (rst_n && forced_reports.size() != 0) begin
      foreach (queued[entry]) if (index < 0 && queued[entry].func == forced_reports[0]) index = entry;
      if (index >= 0) void'(forced_reports.pop_front());
    end else if (rst_n && !hold_reports) begin
      foreach (queued[entry]) if (index < 0 && queued[entry].due <= cycle) index = entry;
    end
    if (index >= 0) begin
      req_done <= 1'b1;
      req_done_func <= FUNC_W'(queued[index].func);
      queued.delete(index);
    end
  end

  always @(negedge clk) begin
    misc_ready_drawn <= ($urandom_range(99) < misc_ready_percent) &&
        !(misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ && queued.size() >= QueueCap);
    if (rst_n && misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ &&
        queued.size() >= QueueCap) begin
      fail($sformatf("translation request of function %0d offered with %0d in the transmit queues",
                     misc_desc.func, queued.size()));
    end
  end

  // The queues stay ready while the link is down, so an offer that a link down withdraws
  // meets a ready port
  assign misc_ready = misc_ready_drawn || link_down;

  // The cache counts exactly the requests that the queues took and have not reported, the
  // report registered on its way in included. A request withdrawn at a link down was never
  // taken and must not count.
  always @(negedge clk) begin
    if (rst_n &&
        int'(u_dut.u_slots.waiting_total_q) != waiting_total + int'(u_dut.req_done_q)) begin
      fail($sformatf("the cache counts %0d requests in the transmit queues, which hold %0d",
                     u_dut.u_slots.waiting_total_q, waiting_total + int'(u_dut.req_done_q)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queued.delete();
      forced_reports.delete();
      waiting_total = 0;
      foreach (waiting_of[func]) waiting_of[func] = 0;
    end else begin
      if (req_done) begin
        waiting_of[int'(req_done_func)]--;
        waiting_total--;
        report_seen = cycle;
      end
      if (misc_valid && misc_ready && misc_desc.hdr.tlp_type == TLP_TRANS_REQ) begin
        queued_t entry;
        entry.func = int'(misc_desc.func);
        entry.due = cycle + $urandom_range(report_delay_max, 1);
        last_request_func = entry.func;
        last_request_at = cycle;
        if (waiting_of[entry.func] != 0 && waiting_total >= QueueLimit) begin
          fail($sformatf("request of function %0d taken with %0d of its own and %0d in all waiting",
                         entry.func, waiting_of[entry.func], waiting_total));
        end
        queued.push_back(entry);
        waiting_of[entry.func]++;
        waiting_total++;
        if (waiting_total > most_waiting) most_waiting = waiting_total;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && misc_valid && misc_ready) begin
      if (misc_desc.hdr.tlp_type == TLP_TRANS_REQ) take_request(misc_desc);
      else if (misc_desc.hdr.tlp_type == TLP_INV_CPL) take_inv_cpl(misc_desc);
      else fail($sformatf("misc TLP of type %h", misc_desc.hdr.tlp_type));
      if (misc_line !== '0) fail("misc line carries data");
    end
  end

  task automatic take_request(txq_desc_t desc);
    tlp_hdr_t hdr;
    info_mem_t info;
    int slot;
    int func;
    longint page;
    answer_t answer;
    int open_count;
    hdr = desc.hdr;
    info = info_mem_t'(hdr.info);
    func = int'(hdr.req_id);
    page = longint'(info.addr_dw[61:10]);
    requests_seen++;
    if (hdr.len_dw != 2 || hdr.first_be != 4'hF || hdr.last_be != 4'hF || hdr.vc != 1'b0 ||
        hdr.ep || hdr.ro || info.at != AT_UNTRANSLATED || info.addr_dw[9:0] != '0) begin
      fail($sformatf("translation request fields: %p", hdr));
    end
    if (hdr.tag < ATS_TAG_BASE || hdr.tag >= ATS_TAG_BASE + NumSlots) begin
      fail($sformatf("translation request tag %0d outside the range", hdr.tag));
      return;
    end
    if (int'(desc.func) != func || hdr.req_id[15:FUNC_W] != '0 || desc.xlat.valid) begin
      fail("translation request function or epoch tag");
    end
    slot = int'(hdr.tag - ATS_TAG_BASE);
    last_request_tag = int'(hdr.tag);

    // The request offered when the link went down was withdrawn with its slot
    if (stale_pending && int'(hdr.tag) == stale_tag) begin
      stale_pending = 0;
      if (int'(hdr.gen) == stale_gen) begin
        fail($sformatf("translation request tag %0d held at link down left afterwards", hdr.tag));
      end
    end
    if (request_open[slot]) fail($sformatf("tag %0d reused while its answer is due", hdr.tag));
    if (last_gen[slot] == int'(hdr.gen)) fail($sformatf("tag %0d reused with its generation", hdr.tag));
    last_gen[slot] = int'(hdr.gen);

    // A request that timed out while the transmit queues refused it is answered, and the
    // block must drop that answer as unexpected
    if (held_timeout[slot]) begin
      held_timeout[slot] = 0;
      answer.tag = int'(hdr.tag);
      answer.gen = int'(hdr.gen);
      answer.func = func;
      answer.page = page;
      answer.sent = cycle;
      answer.due = cycle + $urandom_range(answer_delay_max, answer_delay_min);
      answer.payload = host_payload(func, page);
      answer.crossed = 0;
      answer.stale = 1;
      answer.kind = ANSWER_GOOD;
      answers.push_back(answer);
      return;
    end

    // Misses to one page share a request unless an invalidation or reset crossed it
    foreach (request_open[other]) begin
      if (request_open[other] && request_func[other] == func && request_page[other] == page &&
          !request_crossed[other] && blocked_last[func] < request_sent[other]) begin
        fail($sformatf("second request for function %0d page %h while tag %0d is open", func,
                       page, 512 + other));
      end
    end
    request_open[slot] = 1;
    request_func[slot] = func;
    request_page[slot] = page;
    request_sent[slot] = cycle;
    request_crossed[slot] = (inv_arrival_last[func] == cycle);
    open_count = 0;
    foreach (request_open[other]) if (request_open[other]) open_count++;
    if (open_count > max_slots_open) max_slots_open = open_count;

    // The answer is taken from the page table now and delivered later
    answer.tag = int'(hdr.tag);
    answer.gen = int'(hdr.gen);
    answer.func = func;
    answer.page = page;
    answer.sent = cycle;
    answer.due = cycle + $urandom_range(answer_delay_max, answer_delay_min);
    answer.payload = host_payload(func, page);
    answer.crossed = 0;
    answer.stale = 0;
    answer.kind = ANSWER_GOOD;
    if ($urandom_range(99) < malformed_percent) begin
      answer.kind = ANSWER_BAD_LOWER;
    end else if ($urandom_range(99) < lost_percent) begin
      answer.kind = ANSWER_LOST;
    end else if ($urandom_range(99) < bad_answer_percent) begin
      answer.kind = answer_e'($urandom_range(ANSWER_BAD_LENGTH, ANSWER_UR));
    end
    answers.push_back(answer);
  endtask

  // Completion beat of one answer
  function automatic rx_beat_t answer_beat(answer_t answer);
    rx_beat_t beat;
    info_cpl_t info;
    trans_result_t payload;
    beat = '0;
    info = '0;
    info.status = CPL_SC;
    info.byte_count = 13'd8;
    payload = trans_result_t'(answer.payload);
    beat.hdr.tlp_type = TLP_CPLD;
    beat.hdr.len_dw = LEN_W'(2);
    beat.hdr.tag = TAG_W'(answer.tag);
    beat.hdr.gen = GEN_W'(answer.gen);
    beat.hdr.req_id = 16'(answer.func);
    unique case (answer.kind)
      ANSWER_UR: begin
        beat.hdr.tlp_type = TLP_CPL;
        beat.hdr.len_dw = '0;
        info.status = CPL_UR;
        info.byte_count = '0;
      end
      ANSWER_POISONED: beat.hdr.ep = 1'b1;
      ANSWER_BAD_SIZE: payload.size_log2 = ($urandom_range(1) == 1) ? 6'd11 : 6'd31;
      ANSWER_BAD_LENGTH: beat.hdr.len_dw = LEN_W'(1);
      ANSWER_BAD_LOWER: info.lower_addr = 7'($urandom_range(127, 1));
      default: ;
    endcase
    beat.hdr.info = 64'(info);
    beat.data = LINE_W'(payload);
    beat.data_valid = (beat.hdr.tlp_type == TLP_CPLD);
    beat.sop = 1'b1;
    beat.eop = 1'b1;
    return beat;
  endfunction

  function automatic bit answer_fails(answer_t answer);
    trans_result_t payload;
    payload = trans_result_t'(answer.payload);
    return answer.kind != ANSWER_GOOD || payload.fault;
  endfunction

  // Extra completions that the block must drop as unexpected
  rx_beat_t injected[$];

  always @(negedge clk) begin
    info_cpl_t injected_info;
    ats_cpl_valid <= 1'b0;
    if (rst_n && !link_down && injected.size() != 0) begin
      ats_cpl_valid <= 1'b1;
      injected_info = info_cpl_t'(injected[0].hdr.info);
      if (injected_info.lower_addr != '0) malformed_sent++;
      else unexpected_injected++;
      ats_cpl <= injected.pop_front();
    end else if (rst_n && !hold_answers) begin
      int due_index;
      due_index = -1;
      foreach (answers[index]) if (due_index < 0 && answers[index].due <= cycle) due_index = index;
      if (due_index >= 0) begin
        begin
          answer_t answer;
          int slot;
          answer = answers[due_index];
          answers.delete(due_index);
          slot = answer.tag - 512;
          if (answer.stale) unexpected_injected++;
          else request_open[slot] = 0;
          if (answer.kind == ANSWER_LOST) begin
            lost_sent_last[answer.func] = answer.sent;
          end else if (!link_down) begin
            ats_cpl_valid <= 1'b1;
            ats_cpl <= answer_beat(answer);
            if (answer.kind == ANSWER_BAD_LOWER) malformed_sent++;
            if (answer_fails(answer)) failed_answer_last[answer.func] = cycle;
          end
        end
      end
    end
  end

  // Invalidations from the host, one a cycle at most
  inv_t inv_queue[$];
  logic inv_ready_seen = 1'b0;

  task automatic send_inv(int func, longint page, int size_log2);
    inv_t entry;
    entry.tag = $urandom_range(1023);
    entry.func = func;
    entry.page = page & page_mask(size_log2 > 63 ? 63 : size_log2);
    entry.size_log2 = size_log2;
    entry.optional = 0;
    entry.completed = 0;
    entry.completed_at = Never;
    entry.overflow = 0;
    inv_queue.push_back(entry);
  endtask

  // Remap the region of a page and invalidate the old one
  task automatic remap(int func, longint page, bit grow);
    int index;
    int size_log2;
    int inv_size;
    index = current_region(func, page);
    if (index < 0) return;
    size_log2 = regions[index].size_log2;
    inv_size = grow ? size_log2 + $urandom_range(3) : size_log2;
    void'(add_region(func, page, size_log2, 1'($urandom_range(7) != 0),
                     1'($urandom_range(7) != 0), 1'($urandom_range(15) == 0)));
    regions[index].removed = cycle;
    regions[index].removed_by = invs.size() + inv_queue.size();
    send_inv(func, page, inv_size);
  endtask

  always @(negedge clk) begin
    if (!inv_valid || inv_ready_seen) begin
      inv_valid <= 1'b0;
      if (rst_n && inv_queue.size() != 0) begin
        inv_t entry;
        info_inv_t info;
        tlp_hdr_t hdr;
        entry = inv_queue.pop_front();
        info = '0;
        info.target = FUNC_W'(entry.func);
        info.size_log2 = 6'(entry.size_log2);
        info.page = 52'(entry.page);
        hdr = '0;
        hdr.tlp_type = TLP_INV_REQ;
        hdr.req_id = 16'h0;
        hdr.tag = TAG_W'(entry.tag);
        hdr.info = 64'(info);
        inv_valid <= 1'b1;
        inv <= hdr;
        invs.push_back(entry);
      end
    end
  end


  // Arrival: crosses open requests of the function, and fills the queue of 32
  always @(posedge clk) begin
    inv_ready_seen <= inv_valid && inv_ready;
    if (rst_n && inv_valid && inv_ready) begin
      int index;
      info_inv_t info;
      info = info_inv_t'(inv.info);
      index = invs.size() - 1;
      invs[index].arrival = cycle;
      inv_arrival_last[info.target] = cycle;
      if (link_down || func_in_reset[info.target]) begin
        invs[index].optional = 1;
      end else begin
        foreach (request_open[slot]) begin
          if (request_open[slot] && request_func[slot] == int'(info.target)) begin
            request_crossed[slot] = 1;
          end
        end
        foreach (answers[other]) begin
          if (answers[other].func == int'(info.target)) answers[other].crossed = 1;
        end
        if (pending_at_arrival() > InvDepth) begin
          invs[index].overflow = 1;
          invs[index].optional = 1;
        end
      end
    end
  end

  // Invalidations accepted into the block and not yet completed or discarded and not yet completed or discarded
  function automatic int pending_invs();
    int count;
    count = 0;
    foreach (invs[index]) begin
      if (!invs[index].completed && !invs[index].optional) count++;
    end
    return count;
  endfunction

  // The block still counts a completion that leaves in the cycle of an arrival
  function automatic int pending_at_arrival();
    int count;
    count = 0;
    foreach (invs[index]) begin
      if (!invs[index].optional && (!invs[index].completed || invs[index].completed_at == cycle)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int overflow_count();
    int count;
    count = 0;
    foreach (invs[index]) if (invs[index].overflow) count++;
    return count;
  endfunction

  // Completions in arrival order, each after every use of a version it removes
  task automatic take_inv_cpl(txq_desc_t desc);
    int match;
    info_inv_t info;
    match = -1;
    inv_completions++;
    info = info_inv_t'(desc.hdr.info);
    if (desc.hdr.req_id != 16'(info.target) || int'(desc.func) != int'(info.target) ||
        desc.hdr.vc != 1'b0 || desc.hdr.len_dw != '0 || desc.xlat.valid) begin
      fail($sformatf("invalidation completion fields: %p", desc.hdr));
    end
    foreach (invs[index]) begin
      if (match < 0 && !invs[index].completed && !invs[index].overflow &&
          invs[index].tag == int'(desc.hdr.tag) && invs[index].func == int'(info.target)) begin
        match = index;
      end
    end
    if (match < 0) begin
      fail($sformatf("invalidation completion for tag %0d that is not pending", desc.hdr.tag));
      return;
    end
    for (int index = 0; index < match; index++) begin
      if (!invs[index].completed && !invs[index].optional) begin
        fail($sformatf("invalidation tag %0d completed requests_before the earlier tag %0d",
                       invs[match].tag, invs[index].tag));
      end
      invs[index].optional = 1;
    end
    foreach (uses[index]) begin
      if (regions[uses[index].region].removed_by == match && uses[index].released >= cycle - 1) begin
        fail($sformatf("invalidation tag %0d completed while a use of its mapping is not released",
                       invs[match].tag));
      end
    end
    invs[match].completed = 1;
    invs[match].completed_at = cycle;
  endtask

  // Nothing is offered to the transmit queues while the link is down
  logic link_down_seen = 1'b0;

  always @(posedge clk) begin
    link_down_seen <= link_down;
    if (rst_n && (link_down || link_down_seen) && misc_valid) begin
      fail($sformatf("%s offered during link down",
                     misc_desc.hdr.tlp_type == TLP_TRANS_REQ ? "translation request" :
                     "invalidation completion"));
    end
  end

  // Whether the invalidation whose completion is offered removed a translation that a use
  // still holds, found as take_inv_cpl finds it, and sampled by the property below
  function automatic bit stale_use_held(tlp_hdr_t hdr);
    info_inv_t info;
    int match;
    info = info_inv_t'(hdr.info);
    match = -1;
    foreach (invs[index]) begin
      if (match < 0 && !invs[index].completed && !invs[index].overflow &&
          invs[index].tag == int'(hdr.tag) && invs[index].func == int'(info.target)) begin
        match = index;
      end
    end
    if (match < 0) return 0;
    foreach (uses[index]) begin
      if (regions[uses[index].region].removed_by == match && uses[index].released >= cycle - 1) begin
        return 1;
      end
    end
    return 0;
  endfunction

  logic offered_stale = 1'b0;

  always @(negedge clk) offered_stale <= stale_use_held(misc_desc.hdr);

  // No invalidation completes while a use of a translation it removed is held
  InvCplNoStaleUse :
  assert property (@(posedge clk) disable iff (!rst_n)
      misc_valid && misc_ready && misc_desc.hdr.tlp_type == TLP_INV_CPL |-> !offered_stale)
  else $error("invalidation completion taken while a use of a removed translation is held");

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  err_event_t err_log[$];

  int unsigned most_in_cycle = 0;

  always @(posedge clk) begin
    int unsigned in_cycle;
    in_cycle = 0;
    foreach (err[source]) begin
      if (rst_n && err[source].valid) begin
        in_cycle++;
        err_count[err[source].code]++;
        err_log.push_back(err[source]);
        if (!err[source].func_known) fail("error event without its function");
        if (!(err[source].code inside {ERR_TRANS_FAULT, ERR_CPL_TIMEOUT, ERR_UNEXPECTED_CPL,
                                       ERR_UNSUPPORTED, ERR_MALFORMED})) begin
          fail($sformatf("error event with code %0d", err[source].code));
        end
        if (err[source].code == ERR_CPL_TIMEOUT && misc_valid &&
            misc_desc.hdr.tlp_type == TLP_TRANS_REQ && misc_desc.hdr.tag == err[source].hdr.tag) begin
          held_timeout[int'(err[source].hdr.tag) - 512] = 1;
        end
        if (err[source].code == ERR_CPL_TIMEOUT && lost_sent_last[err[source].func] == -Never &&
            stalled_last[err[source].func] == -Never &&
            refused_last[err[source].func] == -Never) begin
          fail($sformatf("timeout logged on function %0d whose requests all left and were answered",
                         err[source].func));
        end
      end
    end
    if (in_cycle > most_in_cycle) most_in_cycle = in_cycle;
  end

  // ---------------------------------------------------------------------------
  // Helpers for the tests
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int open_lookups();
    int count;
    count = 0;
    foreach (is_open[port, id]) if (is_open[port][id]) count++;
    return count;
  endfunction

  function automatic int requests_of(int func);
    int count;
    count = 0;
    foreach (request_open[slot]) if (request_open[slot] && request_func[slot] == func) count++;
    return count;
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((open_lookups() != 0 || directed[0].size() != 0 || directed[1].size() != 0 ||
            lookup_valid[0] || lookup_valid[1]) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%0d lookups still open after %0d cycles", open_lookups(), limit));
  endtask

  task automatic release_all(int limit);
    int waited;
    bit pending;
    waited = 0;
    do begin
      pending = 0;
      foreach (uses[index]) if (uses[index].released == Never) pending = 1;
      if (pending) @(posedge clk);
      waited++;
    end while (pending && waited < limit);
  endtask

  task automatic wait_invs(int limit);
    int waited;
    waited = 0;
    while ((pending_invs() != 0 || inv_queue.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%0d invalidations not completed after %0d cycles",
                                        pending_invs(), limit));
  endtask

  task automatic push_lookup(int port, int func, longint page);
    atc_req_t request;
    int id;
    id = 0;
    for (int index = 0; index < directed[port].size(); index++) begin
      if (int'(directed[port][index].id) >= id) id = int'(directed[port][index].id) + 1;
    end
    while (id < NumIds && is_open[port][id]) id++;
    request.id = ATC_ID_W'(id % NumIds);
    request.func = FUNC_W'(func);
    request.page = PAGE_W'(page);
    request.write = (port == 0);
    directed[port].push_back(request);
  endtask

  task automatic enable(int func);
    ats_enable[func] = 1'b1;
    if (!(func inside {active_funcs})) active_funcs.push_back(func);
  endtask

  // Function reset as the function manager runs it, checking the busy bound
  task automatic function_reset(int func);
    longint start;
    longint bound;
    int quiet;
    bound = (longint'(1) << (10 + int'(cto_code[func]))) + ResetExtra;
    start = cycle;
    @(negedge clk);
    func_in_reset[func] = 1'b1;
    foreach (invs[index]) if (invs[index].func == func) invs[index].optional = 1;
    foreach (inv_queue[index]) if (inv_queue[index].func == func) inv_queue[index].optional = 1;
    quiet = 0;
    while (quiet < 4 || cycle - start < MinReset) begin
      @(posedge clk);
      quiet = func_busy[func] ? 0 : quiet + 1;
      if (cycle - start > bound) begin
        fail($sformatf("function %0d busy %0d cycles into its reset", func, cycle - start));
        break;
      end
    end
    $display("[%0d] function %0d reset took %0d cycles, bound %0d", cycle, func, cycle - start,
             bound);
    @(negedge clk);
    func_in_reset[func] = 1'b0;
    ats_enable[func] = 1'b0;
    @(negedge clk);
    ats_enable[func] = 1'b1;
  endtask

  // Regions of every size for each active function, with a pool of pages inside them
  task automatic build_page_table(int pages_per_size);
    foreach (active_funcs[index]) begin
      int func;
      func = active_funcs[index];
      for (int size_log2 = 12; size_log2 <= 30; size_log2 += (size_log2 < 22) ? 1 : 4) begin
        longint base;
        base = {$urandom(), $urandom()} & 64'h0000_00FF_FFFF_FFFF;
        base = base & page_mask(size_log2);
        void'(add_region(func, base, size_log2, 1'($urandom_range(9) != 0),
                         1'($urandom_range(5) != 0), 1'($urandom_range(19) == 0)));
        for (int page = 0; page < pages_per_size; page++) begin
          page_pool[func].push_back(base | ($urandom() & ~page_mask(size_log2)));
        end
      end
      page_pool[func].push_back(64'h000A_BCDE_0000 + func);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random traffic with every host behaviour
  task automatic test_random();
    enable(3);
    enable(17);
    enable(42);
    enable(63);
    build_page_table(3);
    lookup_percent = 70;
    misc_ready_percent = 80;
    bad_answer_percent = 4;
    lost_percent = 2;
    release_delay_max = 60;
    for (int round = 0; round < 40; round++) begin
      // A quarter of the rounds hold the requests in the transmit queues for a while
      report_delay_max = ($urandom_range(3) == 0) ? 400 : 12;
      wait_cycles(600);

      // Requests held back by the transmit queues while an invalidation arrives are sent
      // after it, so their answers must still be used
      if ($urandom_range(1) == 1) begin
        int func;
        func = active_funcs[$urandom_range(active_funcs.size() - 1)];
        misc_ready_percent = 0;
        wait_cycles(30);
        remap(func, page_pool[func][$urandom_range(page_pool[func].size() - 1)],
              1'($urandom_range(3) == 0));
        wait_cycles(10);
        misc_ready_percent = 80;
      end
      if (round % 13 == 12) begin
        answer_t late;
        late.tag = 512 + $urandom_range(31);
        late.gen = $urandom_range(15);
        late.func = 5;
        late.payload = '0;
        late.kind = ANSWER_GOOD;
        injected.push_back(answer_beat(late));
      end
      if (round == 20) function_reset(17);

      // A burst beyond the queue depth, with no lookups so that the overflow errors are
      // the only ones logged
      if (round == 30) begin
        lookup_percent = 0;
        misc_ready_percent = 100;
        drain(4000);
        wait_cycles(20);
        for (int index = 0; index < 40; index++) send_inv(63, 64'h4_0000 + index, 12);
        wait_cycles(60);
        lookup_percent = 70;
        misc_ready_percent = 80;
      end
    end
    lookup_percent = 0;
    drain(4000);
    release_all(200);
    wait_invs(6000);
    if (err_count[ERR_UNSUPPORTED] != overflow_count()) begin
      fail($sformatf("%0d overflow errors logged, %0d invalidations overflowed",
                     err_count[ERR_UNSUPPORTED], overflow_count()));
    end
    if (overflow_count() == 0) fail("the burst did not overflow the queue");
  endtask

  // A request held back until after an invalidation of its function arrived is still used
  task automatic test_inval_before_send();
    enable(33);
    void'(add_region(33, 64'hB000, 12, 1, 1, 0));
    misc_ready_percent = 0;
    push_lookup(1, 33, 64'hB000);
    wait_cycles(20);
    if (!misc_valid) fail("no translation request is offered");
    send_inv(33, 64'hB100, 12);
    wait_cycles(5);
    misc_ready_percent = 100;
    drain(300);
    wait_invs(300);
    if (requests_seen != 1) begin
      fail($sformatf("%0d requests: the answer to a request sent after the invalidation was dropped",
                     requests_seen));
    end
    if (results_ok != 1) fail("the lookup did not get its translation");
  endtask

  // Back-to-back hits on both ports and on one port alone
  task automatic test_hit_rate();
    longint start;
    int unsigned count;
    real rate;
    enable(9);
    fixed_func = 9;
    void'(add_region(9, 64'h100, 12, 1, 1, 0));
    void'(add_region(9, 64'h200, 21, 1, 1, 0));
    page_pool[9].push_back(64'h100);
    page_pool[9].push_back(64'h201);
    page_pool[9].push_back(64'h3FF);
    release_delay_max = 4;
    lookup_percent = 100;
    wait_cycles(200);
    for (int phase = 0; phase < 2; phase++) begin
      wait_cycles(50);
      count = 0;
      start = cycle;
      while (cycle - start < 2000) begin
        @(posedge clk);
        if (result_valid[0]) count++;
        if (result_valid[1]) count++;
      end
      rate = real'(count) / 2000.0;
      $display("lookup rate on hits, %s: %0.3f a cycle", phase == 0 ? "both ports" : "one port",
               rate);
      if (rate < 1.0) fail($sformatf("lookup rate %0.3f below one a cycle", rate));
      if (phase == 0) begin
        lookup_percent = 0;
        drain(200);
        lookup_percent = 100;
        port_enable[0] = 0;
      end
    end
    lookup_percent = 0;
    drain(200);
    if (results_fail != 0) fail("hits failed");
  endtask

  // Hits, misses and merges over every page size
  task automatic test_page_sizes();
    enable(5);
    for (int size_log2 = 12; size_log2 <= 30; size_log2++) begin
      longint base;
      longint other;
      int unsigned requests_before;
      base = (64'h3_0000 + longint'(size_log2) * 64'h4_0000) & page_mask(size_log2);
      other = base | (~page_mask(size_log2) & 64'h2_AAAA);
      void'(add_region(5, base, size_log2, 1, 1, 0));

      // A miss on both ports merges into one request, a second page of a large one
      // takes its own
      requests_before = requests_seen;
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        push_lookup(0, 5, base);
        push_lookup(1, 5, base);
      end
      push_lookup(1, 5, other);
      drain(400);
      if (requests_seen - requests_before != ((other == base) ? 1 : 2)) begin
        fail($sformatf("size %0d: %0d requests", size_log2, requests_seen - requests_before));
      end

      // Both pages hit now
      requests_before = requests_seen;
      push_lookup(0, 5, base);
      push_lookup(1, 5, other);
      push_lookup(1, 5, base);
      drain(400);
      if (requests_seen != requests_before) fail($sformatf("size %0d: a hit sent a request", size_log2));
    end
    release_all(100);
    if (results_fail != 0) fail("a lookup of a mapped page failed");
  endtask

  // 32 translations outstanding with more misses waiting for a slot
  task automatic test_slots_full();
    enable(6);
    enable(7);
    hold_answers = 1;
    for (int index = 0; index < 40; index++) begin
      void'(add_region(6 + index % 2, 64'h5000 + index, 12, 1, 1, 0));
      push_lookup(index % 2, 6 + index % 2, 64'h5000 + index);
    end
    wait_cycles(300);
    if (requests_seen != NumSlots) fail($sformatf("%0d requests outstanding, expected 32",
                                                  requests_seen));
    hold_answers = 0;
    drain(2000);
    if (requests_seen != 40) fail($sformatf("%0d requests for 40 pages", requests_seen));
    if (results_fail != 0) fail("a waiting miss failed");
  endtask

  // Failures of every kind and permission faults
  task automatic test_faults();
    enable(11);
    void'(add_region(11, 64'h7000, 12, 1, 0, 0));
    void'(add_region(11, 64'h7001, 12, 0, 1, 0));
    void'(add_region(11, 64'h7002, 12, 1, 1, 1));
    push_lookup(0, 11, 64'h7000);
    push_lookup(1, 11, 64'h7000);
    push_lookup(1, 11, 64'h7001);
    push_lookup(0, 11, 64'h7001);
    push_lookup(0, 11, 64'h7002);
    push_lookup(1, 11, 64'h7003);
    drain(500);
    wait_cycles(10);
    if (results_ok != 2 || results_fail != 4) begin
      fail($sformatf("%0d ok and %0d failed, expected 2 and 4", results_ok, results_fail));
    end
    if (err_count[ERR_TRANS_FAULT] != 4) begin
      fail($sformatf("%0d translation faults logged, expected 4", err_count[ERR_TRANS_FAULT]));
    end
    bad_answer_percent = 100;
    for (int index = 0; index < 12; index++) begin
      void'(add_region(11, 64'h7100 + index, 12, 1, 1, 0));
      push_lookup(1, 11, 64'h7100 + index);
    end
    drain(1000);
    wait_cycles(10);
    if (results_fail != 16) fail($sformatf("%0d failed, expected 16", results_fail));
    if (err_count[ERR_TRANS_FAULT] != 16) fail("every bad completion must be logged");
  endtask

  // A lost answer times out, and its late answer is dropped as unexpected
  task automatic test_timeout();
    answer_t late;
    longint start;
    enable(12);
    void'(add_region(12, 64'h9000, 12, 1, 1, 0));
    lost_percent = 100;
    push_lookup(1, 12, 64'h9000);
    start = cycle;
    while (results_fail == 0 && cycle - start < 4000) @(posedge clk);
    if (cycle - start < 1024) fail($sformatf("timed out after %0d cycles", cycle - start));
    if (cycle - start > 1024 + 64) fail($sformatf("timeout took %0d cycles", cycle - start));
    if (results_fail != 1) fail("the lost translation did not fail");
    wait_cycles(8);
    if (err_count[ERR_CPL_TIMEOUT] != 1) fail("timeout not logged");
    late.tag = 512 + 0;
    late.gen = last_gen[0];
    late.func = 12;
    late.payload = host_payload(12, 64'h9000);
    late.kind = ANSWER_GOOD;
    injected.push_back(answer_beat(late));
    late.gen = last_gen[0] + 1;
    injected.push_back(answer_beat(late));
    late.tag = 512 + 20;
    injected.push_back(answer_beat(late));
    wait_cycles(10);
    if (err_count[ERR_UNEXPECTED_CPL] != 3) fail("late completions not logged as unexpected");
    lost_percent = 0;
    push_lookup(1, 12, 64'h9000);
    drain(300);
    if (results_ok != 1) fail("the page is not translated after the timeout");
  endtask

  // Invalidations under lookups, and a lookup hitting the stale entry mid-walk
  task automatic test_inval_walk();
    int index;
    enable(20);
    enable(21);
    active_funcs.delete();
    active_funcs.push_back(20);
    active_funcs.push_back(21);
    build_page_table(4);
    lookup_percent = 60;
    release_delay_max = 200;
    wait_cycles(400);
    for (int round = 0; round < 30; round++) begin
      remap(20 + round % 2, page_pool[20 + round % 2][$urandom_range(page_pool[20].size() - 1)],
            1'(round % 3 == 0));
      wait_cycles($urandom_range(10, 120));
    end
    lookup_percent = 0;
    drain(2000);
    release_all(400);
    wait_invs(4000);

    // The stale page is looked up again and again while its walk runs
    active_funcs.delete();
    index = add_region(22, 64'hC000, 12, 1, 1, 0);
    enable(22);
    push_lookup(1, 22, 64'hC000);
    drain(300);
    stale_mid_walk = 0;
    fixed_func = 22;
    fixed_page = 64'hC000;
    lookup_percent = 100;
    wait_cycles(5);
    remap(22, 64'hC000, 0);
    wait_cycles(100);
    lookup_percent = 0;
    drain(300);
    release_all(400);
    wait_invs(1000);
    $display("%0d uses of the stale page after its invalidation arrived", stale_mid_walk);
    if (stale_mid_walk == 0) fail("no lookup used the stale entry during the walk");
    fixed_func = -1;
    fixed_page = -1;
  endtask

  // An invalidation overtakes the completion of a translation taken from the old mapping
  task automatic test_inval_overtake();
    enable(30);
    void'(add_region(30, 64'hD000, 12, 1, 1, 0));
    hold_answers = 1;
    push_lookup(0, 30, 64'hD000);
    push_lookup(1, 30, 64'hD000);
    wait_cycles(40);
    if (requests_seen != 1) fail("no translation request");
    remap(30, 64'hD000, 0);
    wait_cycles(4);
    push_lookup(1, 30, 64'hD000);
    wait_cycles(20);
    if (requests_seen != 2) fail("a miss after the invalidation merged into the crossed request");
    hold_answers = 0;
    drain(500);
    if (requests_seen < 2) fail("the crossed translation was used");
    wait_invs(500);
    push_lookup(1, 30, 64'hD000);
    drain(200);
    if (results_fail != 0) fail("a lookup failed after the crossed completion");
  endtask

  // A burst of 33 invalidations: 32 queue, the last is dropped and logged
  task automatic test_inval_burst();
    enable(40);
    enable(41);
    for (int index = 0; index < 8; index++) begin
      void'(add_region(40, 64'hE000 + index, 12, 1, 1, 0));
      push_lookup(0, 40, 64'hE000 + index);
    end
    drain(500);
    release_delay_max = 500;
    for (int index = 0; index < 8; index++) push_lookup(1, 40, 64'hE000 + index);
    drain(500);
    for (int index = 0; index < 33; index++) begin
      if (index < 8) remap(40, 64'hE000 + index, 0);
      else send_inv(41, 64'hF000 + index, 12);
    end
    wait_cycles(60);
    if (err_count[ERR_UNSUPPORTED] != 1) begin
      fail($sformatf("%0d overflow errors, expected 1", err_count[ERR_UNSUPPORTED]));
    end
    wait_invs(6000);
    if (inv_completions != 32) fail($sformatf("%0d completions, expected 32", inv_completions));
  endtask

  // Reset a function with a translation outstanding while another misses on the same page
  task automatic test_func_reset();
    int late_slot;
    enable(50);
    enable(51);
    cto_code[50] = 4'd1;
    void'(add_region(50, 64'h6000, 12, 1, 1, 0));
    void'(add_region(51, 64'h6000, 12, 1, 1, 0));
    void'(add_region(50, 64'h6100, 12, 1, 1, 0));
    push_lookup(0, 50, 64'h6100);
    drain(200);
    hold_answers = 1;
    push_lookup(1, 50, 64'h6000);
    push_lookup(0, 50, 64'h6000);
    wait_cycles(30);
    late_slot = -1;
    foreach (request_open[slot]) if (request_open[slot]) late_slot = slot;
    if (late_slot < 0) fail("no request outstanding requests_before the reset");
    send_inv(50, 64'h7777, 12);
    fork
      function_reset(50);
      begin
        wait_cycles(20);
        push_lookup(1, 51, 64'h6000);
      end
    join
    hold_answers = 0;
    drain(500);
    wait_cycles(100);
    if (err_count[ERR_UNEXPECTED_CPL] != 0) fail("the orphaned answer was logged");
    push_lookup(1, 50, 64'h6100);
    push_lookup(1, 51, 64'h6000);
    drain(300);
    if (results_fail != 2) fail($sformatf("%0d failed, expected the two reset lookups",
                                          results_fail));
  endtask

  // Link down with requests pending
  task automatic test_link_down();
    longint fresh;
    enable(60);
    enable(61);
    active_funcs.delete();
    active_funcs.push_back(60);
    active_funcs.push_back(61);
    build_page_table(2);
    lookup_percent = 50;
    answer_delay_min = 100;
    answer_delay_max = 300;
    wait_cycles(400);
    remap(60, page_pool[60][0], 0);

    // A miss on a page of its own, so a request waits in the offer at the link down
    fresh = 64'h0000_0012_3456_7000;
    while (current_region(61, fresh) >= 0) fresh += 64'h0000_0001_0000_0000;
    void'(add_region(61, fresh, 12, 1, 1, 0));
    push_lookup(1, 61, fresh);
    misc_ready_percent = 0;
    wait_cycles(20);
    @(negedge clk);
    link_down = 1'b1;
    if (misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ) begin
      stale_pending = 1;
      stale_count++;
      stale_tag = int'(misc_desc.hdr.tag);
      stale_gen = int'(misc_desc.hdr.gen);
    end
    lookup_percent = 0;
    answers.delete();
    foreach (request_open[slot]) request_open[slot] = 0;
    foreach (invs[index]) if (!invs[index].completed) invs[index].optional = 1;
    // Every waiting lookup fails, one a cycle
    wait_cycles(100);
    if (open_lookups() != 0) begin
      fail("lookups still open during link down");
      foreach (is_open[port, id]) begin
        if (is_open[port][id]) begin
          $display("open: port %0d id %0d function %0d page %h accepted at %0d, waiter %0d", port,
                   id, open_lookup[port][id].func, open_lookup[port][id].page,
                   open_lookup[port][id].accept, u_dut.u_waiters.state_q[port*32+id]);
        end
      end
    end
    lookup_percent = 50;
    wait_cycles(20);
    @(negedge clk);
    link_down = 1'b0;
    wait_cycles(30);
    misc_ready_percent = 100;
    answer_delay_min = 4;
    answer_delay_max = 40;
    wait_cycles(1000);
    lookup_percent = 0;
    drain(2000);
    release_all(200);
    wait_invs(2000);
    if (stale_count == 0) fail("no translation request was held across link down");
  endtask

  task automatic wait_offer(tlp_type_e kind, int limit);
    int waited;
    waited = 0;
    while (!(misc_valid && misc_desc.hdr.tlp_type == kind) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("no TLP of type %h offered after %0d cycles", kind, limit));
  endtask

  task automatic link_pulse(int length);
    @(negedge clk);
    link_down = 1'b1;
    foreach (invs[index]) if (!invs[index].completed) invs[index].optional = 1;
    wait_cycles(length);
    @(negedge clk);
    link_down = 1'b0;
  endtask

  // Offers that the transmit queues have not taken at link down are withdrawn for good
  task automatic test_link_down_withdraw();
    int unsigned completions_before;
    int unsigned requests_before;
    enable(62);
    void'(add_region(62, 64'h8800, 12, 1, 1, 0));
    void'(add_region(62, 64'h8900, 12, 1, 1, 0));

    // Invalidation completion in the offer
    misc_ready_percent = 0;
    send_inv(62, 64'h8800, 12);
    wait_offer(TLP_INV_CPL, 300);
    completions_before = inv_completions;
    link_pulse(20);
    wait_cycles(30);
    misc_ready_percent = 100;
    wait_cycles(300);
    if (inv_completions != completions_before) begin
      fail("an invalidation completion held at link down was sent afterwards");
    end

    // Translation request in the offer, its lookup failed by the link down
    misc_ready_percent = 0;
    requests_before = requests_seen;
    push_lookup(1, 62, 64'h8900);
    wait_offer(TLP_TRANS_REQ, 300);
    stale_pending = 1;
    stale_count++;
    stale_tag = int'(misc_desc.hdr.tag);
    stale_gen = int'(misc_desc.hdr.gen);
    link_pulse(20);
    drain(100);
    if (results_fail != 1) fail("the lookup waiting at link down did not fail");
    wait_cycles(30);
    misc_ready_percent = 100;
    wait_cycles(300);
    if (requests_seen != requests_before) fail("a translation request held at link down was sent");

    // Both paths work again
    push_lookup(1, 62, 64'h8900);
    drain(300);
    if (requests_seen != requests_before + 1) fail("no new translation request after link up");
    if (results_ok != 1) fail("the lookup after link up did not get its translation");
    remap(62, 64'h8900, 0);
    wait_invs(500);
    if (inv_completions != completions_before + 1) fail("no invalidation completion after link up");
  endtask

  // Permission faults on both ports, unexpected completions and an invalidation overflow
  // in the same cycles, every event logged
  task automatic test_error_burst();
    enable(24);
    enable(63);
    void'(add_region(24, 64'h2400, 12, 0, 0, 0));
    push_lookup(1, 24, 64'h2400);
    drain(300);
    fixed_func = 24;
    fixed_page = 64'h2400;
    lookup_percent = 100;
    wait_cycles(10);
    for (int index = 0; index < 40; index++) begin
      answer_t late;
      late.tag = 512 + (index % 32);
      late.gen = index % 16;
      late.func = 7;
      late.payload = '0;
      late.kind = ANSWER_GOOD;
      injected.push_back(answer_beat(late));
      send_inv(63, 64'h6_0000 + index, 12);
    end
    wait_cycles(100);
    lookup_percent = 0;
    drain(300);
    wait_invs(6000);
    wait_cycles(10);
    $display("%0d permission faults, %0d unexpected completions, %0d overflows, %0d events in one cycle",
             results_fail, unexpected_injected, overflow_count(), most_in_cycle);
    if (err_count[ERR_TRANS_FAULT] != results_fail) begin
      fail($sformatf("%0d translation faults logged for %0d failed lookups",
                     err_count[ERR_TRANS_FAULT], results_fail));
    end
    if (err_count[ERR_UNSUPPORTED] != overflow_count()) begin
      fail($sformatf("%0d overflow errors logged, %0d invalidations overflowed",
                     err_count[ERR_UNSUPPORTED], overflow_count()));
    end
    if (overflow_count() == 0 || most_in_cycle < 3) fail("the three sources never met");
  endtask

  // Completions with a lower address other than 0 fail their requests at once
  task automatic test_malformed_cpl();
    answer_t stray;
    longint start;
    enable(25);
    for (int index = 0; index < 4; index++) begin
      void'(add_region(25, 64'h2500 + index, 12, 1, 1, 0));
    end
    malformed_percent = 100;
    push_lookup(0, 25, 64'h2500);
    push_lookup(1, 25, 64'h2500);
    for (int index = 1; index < 4; index++) push_lookup(1, 25, 64'h2500 + index);
    start = cycle;
    drain(300);
    if (results_fail != 5) fail($sformatf("%0d lookups failed, expected 5", results_fail));
    if (requests_seen != 4) fail($sformatf("%0d requests, expected 4", requests_seen));
    $display("malformed answers failed their lookups within %0d cycles", cycle - start);

    // One that matches no request is malformed too, not unexpected
    stray.tag = 512 + 30;
    stray.gen = 9;
    stray.func = 25;
    stray.payload = host_payload(25, 64'h2500);
    stray.kind = ANSWER_BAD_LOWER;
    injected.push_back(answer_beat(stray));
    wait_cycles(10);
    if (err_count[ERR_MALFORMED] != 5) begin
      fail($sformatf("%0d malformed completions logged, expected 5", err_count[ERR_MALFORMED]));
    end
    if (err_count[ERR_TRANS_FAULT] != 0 || err_count[ERR_UNEXPECTED_CPL] != 0) begin
      fail("a malformed completion was also logged as a fault or as unexpected");
    end

    // Nothing was installed, and good answers translate the same pages
    malformed_percent = 0;
    for (int index = 0; index < 4; index++) push_lookup(0, 25, 64'h2500 + index);
    drain(300);
    if (results_ok != 4) fail($sformatf("%0d lookups ok after good answers, expected 4", results_ok));
    if (requests_seen != 8) fail("a malformed answer was installed");
  endtask

  // Software clears the enable bit while lookups wait for their translation
  task automatic test_enable_clear();
    int unsigned waiting;
    enable(26);
    enable(27);
    for (int index = 0; index < 4; index++) begin
      void'(add_region(26, 64'h2600 + index, 12, 1, 1, 0));
      void'(add_region(27, 64'h2600 + index, 12, 1, 1, 0));
    end
    hold_answers = 1;
    for (int index = 0; index < 4; index++) begin
      push_lookup(index % 2, 26, 64'h2600 + index);
      push_lookup(1, 26, 64'h2600 + index);
      push_lookup(0, 27, 64'h2600 + index);
    end
    wait_cycles(60);
    waiting = open_lookups();
    if (waiting != 12) fail($sformatf("%0d lookups waiting, expected 12", waiting));

    // Function 26 loses its translation, 27 keeps it
    @(negedge clk);
    ats_enable[26] = 1'b0;
    wait_cycles(4);
    hold_answers = 0;
    drain(500);
    wait_cycles(10);
    if (results_fail != 8 || results_ok != 4) begin
      fail($sformatf("%0d failed and %0d ok, expected 8 and 4", results_fail, results_ok));
    end
    if (err_count[ERR_TRANS_FAULT] != 8) begin
      fail($sformatf("%0d translation faults logged for 8 requests ended by the cleared bit",
                     err_count[ERR_TRANS_FAULT]));
    end
    foreach (err_log[index]) begin
      if (err_log[index].code == ERR_TRANS_FAULT && err_log[index].func != FUNC_W'(26)) begin
        fail($sformatf("translation fault logged on function %0d", err_log[index].func));
      end
    end

    // The answers were installed, so the pages hit once the bit is set again
    @(negedge clk);
    ats_enable[26] = 1'b1;
    wait_cycles(4);
    for (int index = 0; index < 4; index++) push_lookup(0, 26, 64'h2600 + index);
    drain(300);
    if (results_ok != 8) fail("lookups after the bit was set again did not hit");
    if (requests_seen != 8) fail($sformatf("%0d requests, expected 8", requests_seen));
  endtask

  // A function reset while its translation request waits in the transmit queue register
  task automatic test_reset_held_request();
    enable(28);
    void'(add_region(28, 64'h2800, 12, 1, 1, 0));
    misc_ready_percent = 0;
    push_lookup(1, 28, 64'h2800);
    wait_offer(TLP_TRANS_REQ, 300);
    fork
      function_reset(28);
      begin
        wait_cycles(6);
        misc_ready_percent = 100;
      end
    join
    drain(300);
    wait_cycles(100);
    if (requests_seen != 1) fail("the orphaned request did not leave");
    if (err_count[ERR_UNEXPECTED_CPL] != 0) fail("the answer to the orphaned request was logged");
    if (u_dut.u_slots.free_o != '1) fail("the orphaned slot was not freed by its answer");
    push_lookup(1, 28, 64'h2800);
    drain(300);
    if (results_ok != 1) fail("no translation after the reset");
  endtask

  // Core reset in mid-traffic, and a lookup in the first cycle after it ends
  task automatic test_core_reset();
    longint start;
    enable(44);
    enable(45);
    active_funcs.delete();
    active_funcs.push_back(44);
    active_funcs.push_back(45);
    build_page_table(3);
    lookup_percent = 70;
    misc_ready_percent = 80;
    wait_cycles(800);
    remap(44, page_pool[44][0], 0);
    wait_cycles(30);

    // Everything in flight is lost with the reset, in the block and in the models
    @(negedge clk);
    rst_n = 1'b0;
    lookup_percent = 0;
    answers.delete();
    injected.delete();
    inv_queue.delete();
    foreach (is_open[port, id]) is_open[port][id] = 0;
    foreach (request_open[slot]) request_open[slot] = 0;
    foreach (uses[index]) if (uses[index].released == Never) uses[index].released = cycle;
    foreach (invs[index]) if (!invs[index].completed) invs[index].optional = 1;
    for (int slot = 0; slot < NumSlots; slot++) last_gen[slot] = -1;
    repeat (6) begin
      @(posedge clk);
      if (lookup_ready[0] || lookup_ready[1] || inv_ready || misc_valid || result_valid[0] ||
          result_valid[1] || err[0].valid || err[1].valid || err[2].valid ||
          func_busy != '0) begin
        fail("a port is active while the block is in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    push_lookup(1, 44, page_pool[44][1]);
    start = cycle;
    while (!(lookup_valid[1] && lookup_ready[1]) && cycle - start < 10) @(posedge clk);
    if (cycle - start > 3) fail($sformatf("first lookup after reset waited %0d cycles",
                                          cycle - start));
    lookup_percent = 70;
    wait_cycles(1500);
    lookup_percent = 0;
    drain(3000);
    release_all(200);
    wait_invs(3000);
  endtask

  // One function misses on far more pages than its slot cap against a host that holds
  // every answer, and then is reset with its slots still out
  task automatic test_slot_cap();
    longint start;
    int unsigned count;
    int unsigned fails_expected;
    enable(6);
    enable(7);
    enable(8);
    cto_code[6] = 4'd6;
    cto_code[7] = 4'd6;
    void'(add_region(8, 64'h8000, 12, 1, 1, 0));
    push_lookup(1, 8, 64'h8000);
    drain(300);

    // Function 6 fills its cap and the rest of its misses wait
    hold_answers = 1;
    for (int index = 0; index < 40; index++) begin
      void'(add_region(6, 64'h6_0000 + index, 12, 1, 1, 0));
      push_lookup(index % 2, 6, 64'h6_0000 + index);
    end
    wait_cycles(300);
    if (requests_of(6) != SlotsPerFunction) begin
      fail($sformatf("function 6 holds %0d slots, its cap is %0d", requests_of(6),
                     SlotsPerFunction));
    end

    // Another function's first miss gets a slot at once
    void'(add_region(7, 64'h7_0000, 12, 1, 1, 0));
    push_lookup(1, 7, 64'h7_0000);
    start = cycle;
    while (requests_of(7) == 0 && cycle - start < 100) @(posedge clk);
    if (requests_of(7) != 1) fail("the first miss of function 7 found no slot");

    // Hits of a third function keep one result a cycle beside the waiting misses
    fixed_func = 8;
    fixed_page = 64'h8000;
    release_delay_max = 4;
    lookup_percent = 100;
    wait_cycles(50);
    count = 0;
    start = cycle;
    while (cycle - start < 1000) begin
      @(posedge clk);
      if (result_valid[0]) count++;
      if (result_valid[1]) count++;
    end
    $display("hit rate with %0d lookups open: %0.3f a cycle", open_lookups(),
             real'(count) / 1000.0);
    if (count < 1000) fail($sformatf("%0d hit results in 1000 cycles", count));
    lookup_percent = 0;
    fixed_func = -1;
    fixed_page = -1;
    wait_cycles(50);

    // The reset fails all 40 misses of function 6 and orphans its slots, and function 7
    // still gets its whole cap
    function_reset(6);
    fails_expected = 40;
    for (int index = 1; index < SlotsPerFunction; index++) begin
      void'(add_region(7, 64'h7_0000 + index, 12, 1, 1, 0));
      push_lookup(index % 2, 7, 64'h7_0000 + index);
    end
    wait_cycles(200);
    if (requests_of(7) != SlotsPerFunction) begin
      fail($sformatf("function 7 holds %0d slots beside the orphans, expected %0d",
                     requests_of(7), SlotsPerFunction));
    end

    // The orphans count against function 6 until their answers come
    push_lookup(1, 6, 64'h6_0000);
    wait_cycles(200);
    if (requests_of(6) != SlotsPerFunction) begin
      fail($sformatf("function 6 sent a request past its orphaned slots (%0d open)",
                     requests_of(6)));
    end
    hold_answers = 0;
    drain(2000);
    if (results_fail != fails_expected) begin
      fail($sformatf("%0d lookups failed, expected the %0d of the reset", results_fail,
                     fails_expected));
    end
    if (err_count[ERR_UNEXPECTED_CPL] != 0) fail("an orphaned answer was logged");
  endtask

  // A miss after a function reset never joins the orphaned request of the same page
  task automatic test_reset_rejoin();
    int old_region;
    int orphan_tag;
    enable(52);
    old_region = add_region(52, 64'h5200, 12, 1, 1, 0);
    hold_answers = 1;
    push_lookup(1, 52, 64'h5200);
    wait_cycles(30);
    orphan_tag = -1;
    foreach (request_open[slot]) if (request_open[slot]) orphan_tag = 512 + slot;
    if (orphan_tag < 0) fail("no request outstanding before the reset");

    // The host remaps the page while the function is reset, with no invalidation
    fork
      function_reset(52);
      begin
        wait_cycles(4);
        regions[old_region].removed = cycle;
        void'(add_region(52, 64'h5200, 12, 1, 1, 0));
      end
    join
    push_lookup(1, 52, 64'h5200);
    push_lookup(0, 52, 64'h5200);
    wait_cycles(40);
    if (requests_seen != 2 || last_request_tag == orphan_tag) begin
      fail($sformatf("%0d requests, the miss after the reset joined the orphan", requests_seen));
    end

    // The orphan's answer comes first and must not be installed
    hold_answers = 0;
    drain(500);
    if (results_ok != 2 || results_fail != 1) begin
      fail($sformatf("%0d ok and %0d failed, expected 2 and 1", results_ok, results_fail));
    end
    if (err_count[ERR_UNEXPECTED_CPL] != 0) fail("the orphaned answer was logged");
  endtask

  // Software clears the enable bit and sets it again before the answers come, then looks
  // up with the bit clear, and lets a translation time out with the bit clear
  task automatic test_enable_toggle();
    longint start;
    int unsigned requests_before;
    int unsigned faults_before;
    int timeout_tag;
    enable(29);
    for (int index = 0; index < 6; index++) begin
      void'(add_region(29, 64'h2900 + index, 12, 1, 1, 0));
    end

    // Six lookups wait on four requests when the bit drops for three cycles
    hold_answers = 1;
    for (int index = 0; index < 4; index++) push_lookup(index % 2, 29, 64'h2900 + index);
    push_lookup(0, 29, 64'h2901);
    push_lookup(1, 29, 64'h2902);
    wait_cycles(40);
    if (open_lookups() != 6 || requests_seen != 4) begin
      fail($sformatf("%0d lookups on %0d requests, expected 6 on 4", open_lookups(),
                     requests_seen));
    end
    @(negedge clk);
    ats_enable[29] = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    ats_enable[29] = 1'b1;
    start = cycle;
    while (open_lookups() != 0 && cycle - start < 40) @(posedge clk);
    if (open_lookups() != 0) fail($sformatf("%0d lookups still wait 40 cycles after the clear",
                                            open_lookups()));
    hold_answers = 0;
    drain(500);
    wait_cycles(10);
    if (results_ok != 0 || results_fail != 6) begin
      fail($sformatf("%0d ok and %0d failed, expected 0 and 6", results_ok, results_fail));
    end
    if (err_count[ERR_TRANS_FAULT] != 6) begin
      fail($sformatf("%0d translation faults logged for 6 requests", err_count[ERR_TRANS_FAULT]));
    end

    // With the bit clear, a hit and a miss fail at once and send nothing
    @(negedge clk);
    ats_enable[29] = 1'b0;
    wait_cycles(3);
    requests_before = requests_seen;
    faults_before = err_count[ERR_TRANS_FAULT];
    push_lookup(1, 29, 64'h2900);
    push_lookup(0, 29, 64'h2904);
    drain(40);
    wait_cycles(10);
    if (requests_seen != requests_before) fail("a lookup with the bit clear sent a request");
    if (results_fail != 8) fail($sformatf("%0d failed, expected 8", results_fail));
    if (err_count[ERR_TRANS_FAULT] != faults_before + 2) begin
      fail("each lookup with the bit clear must be logged once");
    end
    foreach (err_log[index]) begin
      tlp_hdr_t hdr;
      info_mem_t info;
      hdr = err_log[index].hdr;
      info = info_mem_t'(hdr.info);
      if (err_log[index].code == ERR_TRANS_FAULT &&
          (hdr.tlp_type != TLP_TRANS_REQ || hdr.req_id != 16'd29 || hdr.tag != '0 ||
           !(longint'(info.addr_dw[61:10]) inside {[64'h2900 : 64'h2905]}) ||
           info.addr_dw[9:0] != '0)) begin
        fail($sformatf("translation fault logged with header %p", hdr));
      end
    end

    // The answers were installed although every lookup waiting on them had failed
    @(negedge clk);
    ats_enable[29] = 1'b1;
    wait_cycles(3);
    for (int index = 0; index < 4; index++) push_lookup(index % 2, 29, 64'h2900 + index);
    drain(300);
    if (results_ok != 4 || requests_seen != requests_before) begin
      fail("the answers installed while the bit was clear do not hit");
    end

    // A translation that times out with the bit clear is logged as a completion timeout
    lost_percent = 100;
    push_lookup(1, 29, 64'h2905);
    wait_cycles(30);
    timeout_tag = last_request_tag;
    if (requests_seen != requests_before + 1) fail("no request for the lost translation");
    @(negedge clk);
    ats_enable[29] = 1'b0;
    drain(40);
    wait_cycles(1100);
    if (err_count[ERR_CPL_TIMEOUT] != 1) begin
      fail($sformatf("%0d timeouts logged, expected 1", err_count[ERR_CPL_TIMEOUT]));
    end
    foreach (err_log[index]) begin
      if (err_log[index].code == ERR_CPL_TIMEOUT && int'(err_log[index].hdr.tag) != timeout_tag) begin
        fail($sformatf("timeout logged with tag %0d, the request had %0d", err_log[index].hdr.tag,
                       timeout_tag));
      end
    end
    if (results_fail != 9 || err_count[ERR_TRANS_FAULT] != faults_before + 3) begin
      fail("the lookup ended by the clear must fail once and be logged once");
    end
    lost_percent = 0;
  endtask

  // Misses of function 10, stalled on VC 0, keep their slots unsent while the request of
  // function 11, stalled on VC 1 only, goes. Once the stall ends the requests are sent,
  // their answers are lost, and they time out a timeout after the miss, not after the send.
  // A reset of function 13, stalled on VC 0, frees its unsent slot.
  task automatic test_stall_send();
    longint start;
    longint first_send;
    longint first_fail;
    bit offered_stalled;
    int unsigned requests_before;
    enable(10);
    enable(11);
    enable(13);
    void'(add_region(10, 64'hA000, 12, 1, 1, 0));
    void'(add_region(10, 64'hA001, 12, 1, 1, 0));
    void'(add_region(11, 64'hB000, 12, 1, 1, 0));
    void'(add_region(13, 64'hD000, 12, 1, 1, 0));
    @(negedge clk);
    posted_stall[0][10] = 1'b1;
    posted_stall[1][11] = 1'b1;
    posted_stall[0][13] = 1'b1;
    wait_cycles(4);
    push_lookup(1, 10, 64'hA000);
    push_lookup(0, 10, 64'hA001);
    push_lookup(1, 11, 64'hB000);

    // Half the timeout with the stalls on
    offered_stalled = 0;
    start = cycle;
    while (cycle - start < 512) begin
      @(posedge clk);
      if (misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ && int'(misc_desc.func) == 10) begin
        offered_stalled = 1;
      end
    end
    if (offered_stalled) fail("a translation request of a function stalled on VC 0 was offered");
    if (requests_seen != 1 || results_ok != 1) begin
      fail($sformatf("%0d requests and %0d ok results, expected the one of function 11",
                     requests_seen, results_ok));
    end
    if (results_fail != 0 || open_lookups() != 2) begin
      fail($sformatf("%0d lookups failed and %0d still open during the stalls, expected 0 and 2",
                     results_fail, open_lookups()));
    end

    // The stall of function 10 ends and its answers are lost
    lost_percent = 100;
    @(negedge clk);
    posted_stall[0][10] = 1'b0;
    while (requests_seen < 3 && cycle - start < 612) @(posedge clk);
    if (requests_seen != 3) fail($sformatf("%0d requests after the stall ended, expected 3",
                                           requests_seen));
    $display("requests of function 10 sent %0d cycles after its stall ended", cycle - start - 512);
    first_send = Never;
    foreach (request_func[slot]) begin
      if (request_func[slot] == 10 && request_sent[slot] >= start &&
          request_sent[slot] < first_send) begin
        first_send = request_sent[slot];
      end
    end
    while (results_fail == 0 && cycle - start < 4000) @(posedge clk);
    first_fail = cycle;
    $display("first timeout of function 10 %0d cycles after its miss, %0d after its send",
             first_fail - start, first_fail - first_send);
    if (first_fail - start < 1024 || first_fail - start > 1024 + 64) begin
      fail($sformatf("timed out %0d cycles after the miss", first_fail - start));
    end
    while (results_fail < 2 && cycle - start < 4000) @(posedge clk);
    wait_cycles(8);
    if (results_fail != 2 || err_count[ERR_CPL_TIMEOUT] != 2) begin
      fail($sformatf("%0d failed and %0d timeouts logged, expected 2 and 2", results_fail,
                     err_count[ERR_CPL_TIMEOUT]));
    end
    lost_percent = 0;

    // A reset frees the unsent slot of function 13 at once
    requests_before = requests_seen;
    push_lookup(1, 13, 64'hD000);
    start = cycle;
    while (cycle - start < 200) begin
      @(posedge clk);
      if (misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ && int'(misc_desc.func) == 13) begin
        offered_stalled = 1;
      end
    end
    if (offered_stalled) fail("the translation request of function 13, stalled on VC 0, was offered");
    if (open_lookups() != 1) fail("the lookup of function 13 did not wait for its stall");
    function_reset(13);
    wait_cycles(4);
    if (results_fail != 3) fail("the stalled lookup of function 13 did not fail at its reset");
    if (u_dut.u_slots.free_o != '1) fail("the unsent slot of function 13 was not freed");
    if (requests_seen != requests_before) fail("the reset sent the stalled request");
    @(negedge clk);
    posted_stall[0][13] = 1'b0;
    push_lookup(1, 13, 64'hD000);
    drain(300);
    if (results_ok != 2 || requests_seen != requests_before + 1) begin
      fail("function 13 was not translated after its stall ended");
    end
  endtask

  // Function 10, stalled on VC 0, misses on three pages, one of them from both ports, and
  // function 11 on a page of its own. The request of function 11 is offered and answered.
  // Those of function 10 are never offered, and each of its slots times out after the
  // timeout that its function had at the miss, counted from the miss. Its four lookups
  // fail, one timeout is logged for each slot, and the slots are freed while the stall
  // lasts. A later miss of function 10 takes a slot of its own and is translated once the
  // stall ends.
  task automatic test_stall_timeout();
    longint start;
    longint first_fail;
    longint last_fail;
    bit offered_stalled;
    enable(10);
    enable(11);
    void'(add_region(10, 64'hA000, 12, 1, 1, 0));
    void'(add_region(10, 64'hA001, 12, 1, 1, 0));
    void'(add_region(10, 64'hA002, 12, 1, 1, 0));
    void'(add_region(11, 64'hB000, 12, 1, 1, 0));
    @(negedge clk);
    posted_stall[0][10] = 1'b1;
    cto_code[10] = 4'd1;
    wait_cycles(4);
    push_lookup(1, 10, 64'hA000);
    push_lookup(0, 10, 64'hA000);
    push_lookup(1, 10, 64'hA001);
    push_lookup(0, 10, 64'hA002);
    push_lookup(1, 11, 64'hB000);
    start = cycle;

    // The code drops once the misses hold their slots, and must not shorten their timeout
    wait_cycles(40);
    if (u_dut.u_slots.held_q[10] != 3) begin
      fail($sformatf("function 10 holds %0d slots, expected 3", u_dut.u_slots.held_q[10]));
    end
    @(negedge clk);
    cto_code[10] = 4'd0;

    offered_stalled = 0;
    first_fail = Never;
    while (results_fail < 4 && cycle - start < 4000) begin
      @(posedge clk);
      if (misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ && int'(misc_desc.func) == 10) begin
        offered_stalled = 1;
      end
      if (results_fail != 0 && first_fail == Never) first_fail = cycle;
    end
    last_fail = cycle;
    $display("lookups of function 10 failed %0d to %0d cycles after their misses",
             first_fail - start, last_fail - start);
    if (offered_stalled) fail("a translation request of function 10, stalled on VC 0, was offered");
    if (requests_seen != 1 || results_ok != 1) begin
      fail($sformatf("%0d requests and %0d ok results, expected the one of function 11",
                     requests_seen, results_ok));
    end
    if (results_fail != 4) fail($sformatf("%0d lookups of function 10 failed, expected 4",
                                          results_fail));
    if (first_fail - start < 2048 || last_fail - start > 2048 + 64) begin
      fail($sformatf("timed out %0d to %0d cycles after the misses, expected %0d to %0d",
                     first_fail - start, last_fail - start, 2048, 2048 + 64));
    end
    wait_cycles(8);
    if (err_count[ERR_CPL_TIMEOUT] != 3) begin
      fail($sformatf("%0d timeouts logged, expected one for each of the 3 slots",
                     err_count[ERR_CPL_TIMEOUT]));
    end
    if (u_dut.u_slots.free_o != '1) fail("the timed-out slots of function 10 were not freed");

    // A new miss during the stall waits, and is answered after it
    push_lookup(1, 10, 64'hA000);
    start = cycle;
    while (cycle - start < 200) begin
      @(posedge clk);
      if (misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ && int'(misc_desc.func) == 10) begin
        offered_stalled = 1;
      end
    end
    if (offered_stalled || open_lookups() != 1) begin
      fail("the new miss of function 10 did not wait for its stall");
    end
    @(negedge clk);
    posted_stall[0][10] = 1'b0;
    drain(300);
    if (results_ok != 2 || requests_seen != 2) begin
      fail("function 10 was not translated after its stall ended");
    end
  endtask

  // The transmit queues refuse every translation request, so the request of function 12
  // waits in the register and its slot times out there, a timeout after the miss. The slot
  // is not taken again while the request waits, so a second miss of the page takes another
  // slot. Once the queues take requests again the first one leaves with its own tag, its
  // answer is dropped as unexpected, and the second one is answered.
  task automatic test_timeout_offer_held();
    longint start;
    int first_tag;
    enable(12);
    void'(add_region(12, 64'h9000, 12, 1, 1, 0));
    misc_ready_percent = 0;
    push_lookup(1, 12, 64'h9000);
    start = cycle;
    while (!(misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ) && cycle - start < 100) begin
      @(posedge clk);
    end
    first_tag = int'(misc_desc.hdr.tag);
    while (results_fail == 0 && cycle - start < 4000) @(posedge clk);
    $display("the lookup failed %0d cycles after its miss, with its request held", cycle - start);
    if (cycle - start < 1024 || cycle - start > 1024 + 64) begin
      fail($sformatf("timed out %0d cycles after the miss", cycle - start));
    end
    wait_cycles(8);
    if (err_count[ERR_CPL_TIMEOUT] != 1) fail("timeout not logged");
    if (!misc_valid || int'(misc_desc.hdr.tag) != first_tag) begin
      fail("the held request was withdrawn");
    end
    if (u_dut.u_slots.free_o[first_tag-512]) fail("the slot is offered again while its request waits");

    push_lookup(1, 12, 64'h9000);
    wait_cycles(40);
    if (u_dut.u_slots.held_q[12] != 1 || u_dut.u_slots.free_o[first_tag-512]) begin
      fail("the second miss did not take a slot of its own");
    end

    @(negedge clk);
    misc_ready_percent = 100;
    start = cycle;
    while (requests_seen == 0 && cycle - start < 100) @(posedge clk);
    if (last_request_tag != first_tag) fail("the held request did not leave first");
    drain(300);
    wait_cycles(100);
    if (requests_seen != 2 || results_ok != 1 || results_fail != 1) begin
      fail($sformatf("%0d requests, %0d ok and %0d failed, expected 2, 1 and 1", requests_seen,
                     results_ok, results_fail));
    end
    if (last_request_tag == first_tag) fail("the second miss reused the held request's tag");
    if (unexpected_injected != 1 || err_count[ERR_UNEXPECTED_CPL] != 1) begin
      fail($sformatf("%0d answers to the timed-out request, %0d logged as unexpected, expected 1",
                     unexpected_injected, err_count[ERR_UNEXPECTED_CPL]));
    end
  endtask

  task automatic wait_requests(int count, int limit);
    longint start;
    start = cycle;
    while (requests_seen < count && cycle - start < limit) @(posedge clk);
  endtask

  // Functions 20 and 21 each have 12 requests in the transmit queues, which hold their
  // reports, against a host that holds its answers. Function 22 has none there, so its miss
  // is sent with 24 waiting, and so is one of function 23, while the next misses of 20 and
  // 22 wait in their slots. Three reports of function 21 take the total to 23 and one of
  // the two goes, three cycles after the last report, and a fourth report lets the other
  // go.
  task automatic test_queue_share();
    int first_func;
    enable(20);
    enable(21);
    enable(22);
    enable(23);
    hold_reports = 1;
    hold_answers = 1;
    for (int page = 0; page < 12; page++) begin
      void'(add_region(20, 64'h20000 + page, 12, 1, 1, 0));
      void'(add_region(21, 64'h21000 + page, 12, 1, 1, 0));
      push_lookup(0, 20, 64'h20000 + page);
      push_lookup(1, 21, 64'h21000 + page);
    end
    void'(add_region(20, 64'h2000C, 12, 1, 1, 0));
    void'(add_region(22, 64'h22000, 12, 1, 1, 0));
    void'(add_region(22, 64'h22001, 12, 1, 1, 0));
    void'(add_region(23, 64'h23000, 12, 1, 1, 0));
    wait_requests(24, 400);
    if (requests_seen != 24 || waiting_of[20] != 12 || waiting_of[21] != 12) begin
      fail($sformatf("%0d requests sent, %0d of function 20 and %0d of function 21 waiting",
                     requests_seen, waiting_of[20], waiting_of[21]));
    end

    // Function 22 has none waiting
    push_lookup(1, 22, 64'h22000);
    wait_requests(25, 100);
    if (requests_seen != 25 || last_request_func != 22) begin
      fail("the miss of function 22 was not sent with 24 requests of others waiting");
    end

    // Only function 23 has none waiting now
    push_lookup(0, 20, 64'h2000C);
    push_lookup(1, 22, 64'h22001);
    wait_cycles(20);
    push_lookup(1, 23, 64'h23000);
    wait_cycles(100);
    if (requests_seen != 26 || last_request_func != 23) begin
      fail($sformatf("%0d requests sent, the last of function %0d, expected 26 and function 23",
                     requests_seen, last_request_func));
    end

    // Reports bring the total below 24, one place at a time
    repeat (3) forced_reports.push_back(21);
    wait_requests(27, 100);
    $display("request of function %0d sent %0d cycles after the third report", last_request_func,
             last_request_at - report_seen);
    if (requests_seen != 27 || !(last_request_func inside {20, 22})) begin
      fail("no waiting request was sent with 23 in the queues");
    end else if (last_request_at - report_seen > 3) begin
      fail($sformatf("the request left %0d cycles after the report, expected 3",
                     last_request_at - report_seen));
    end
    first_func = last_request_func;
    wait_cycles(100);
    if (requests_seen != 27) fail("a second request was sent with 24 in the queues");
    forced_reports.push_back(21);
    wait_requests(28, 100);
    if (requests_seen != 28 || last_request_func != (first_func == 20 ? 22 : 20)) begin
      fail("the other waiting request was not sent after the fourth report");
    end
    if (most_waiting != 26) fail($sformatf("at most %0d requests waited, expected 26", most_waiting));

    hold_reports = 0;
    hold_answers = 0;
    drain(2000);
    if (results_ok != 28) fail($sformatf("%0d ok results, expected 28", results_ok));
  endtask

  // Functions 24 to 55 each have one request in the transmit queues, which hold their
  // reports, and the host answers them. They miss on one page, which their functions
  // spread over 32 sets. A miss of function 60 then waits in its slot
  // instead of in the output register, and an invalidation completion of function 24 still
  // goes out. One report frees a place, and the miss is sent three cycles later.
  task automatic test_queue_full();
    longint start;
    bit offered;
    hold_reports = 1;
    for (int func = 24; func < 24 + QueueCap; func++) begin
      enable(func);
      void'(add_region(func, 64'h30000, 12, 1, 1, 0));
      push_lookup(func % 2, func, 64'h30000);
    end
    enable(60);
    void'(add_region(60, 64'h3C000, 12, 1, 1, 0));
    wait_requests(QueueCap, 400);
    drain(400);
    if (requests_seen != QueueCap || waiting_total != QueueCap || results_ok != QueueCap) begin
      fail($sformatf("%0d requests sent, %0d waiting and %0d ok results, expected 32 each",
                     requests_seen, waiting_total, results_ok));
    end

    // The miss holds its slot, and the register stays free for the completion
    push_lookup(1, 60, 64'h3C000);
    send_inv(24, 64'h30000, 12);
    offered = 0;
    start = cycle;
    while (cycle - start < 300) begin
      @(posedge clk);
      if (misc_valid && misc_desc.hdr.tlp_type == TLP_TRANS_REQ) offered = 1;
    end
    if (offered || requests_seen != QueueCap) begin
      fail("a translation request was offered with 32 in the transmit queues");
    end
    if (open_lookups() != 1) fail($sformatf("%0d lookups open, expected 1", open_lookups()));
    if (inv_completions != 1) begin
      fail("the invalidation completion did not go out with 32 requests in the transmit queues");
    end

    forced_reports.push_back(30);
    wait_requests(QueueCap + 1, 100);
    if (requests_seen != QueueCap + 1 || last_request_func != 60) begin
      fail("the miss of function 60 was not sent after a report");
    end else if (last_request_at - report_seen > 3) begin
      fail($sformatf("the request left %0d cycles after the report, expected 3",
                     last_request_at - report_seen));
    end

    hold_reports = 0;
    drain(400);
    if (results_ok != QueueCap + 1) fail($sformatf("%0d ok results, expected 33", results_ok));
    start = cycle;
    while (waiting_total != 0 && cycle - start < 100) @(posedge clk);
    wait_cycles(2);
    if (u_dut.u_slots.waiting_total_q != '0) begin
      fail($sformatf("%0d requests still counted after every report",
                     u_dut.u_slots.waiting_total_q));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test_kind;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "atc_random";
    if (!$value$plusargs("test=%s", test_kind)) test_kind = test_name;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_kind)
      "atc_random": test_random();
      "atc_hit_rate": test_hit_rate();
      "atc_page_sizes": test_page_sizes();
      "atc_slots_full": test_slots_full();
      "atc_faults": test_faults();
      "atc_timeout": test_timeout();
      "atc_inval_walk": test_inval_walk();
      "atc_inval_overtake": test_inval_overtake();
      "atc_inval_before_send": test_inval_before_send();
      "atc_core_reset": test_core_reset();
      "atc_inval_burst": test_inval_burst();
      "atc_func_reset": test_func_reset();
      "atc_link_down": test_link_down();
      "atc_link_down_withdraw": test_link_down_withdraw();
      "atc_error_burst": test_error_burst();
      "atc_malformed_cpl": test_malformed_cpl();
      "atc_enable_clear": test_enable_clear();
      "atc_reset_held_request": test_reset_held_request();
      "atc_slot_cap": test_slot_cap();
      "atc_reset_rejoin": test_reset_rejoin();
      "atc_enable_toggle": test_enable_toggle();
      "atc_stall_send": test_stall_send();
      "atc_stall_timeout": test_stall_timeout();
      "atc_timeout_offer_held": test_timeout_offer_held();
      "atc_queue_share": test_queue_share();
      "atc_queue_full": test_queue_full();
      default: $fatal(1, "unknown test %s", test_kind);
    endcase

    wait_cycles(20);
    if (open_lookups() != 0) fail($sformatf("%0d lookups never got a result", open_lookups()));
    $display("%0d ok, %0d failed, %0d requests, %0d invalidation completions, errors logged:",
             results_ok, results_fail, requests_seen, inv_completions);
    $display("  fault %0d, timeout %0d, unexpected %0d, unsupported %0d",
             err_count[ERR_TRANS_FAULT], err_count[ERR_CPL_TIMEOUT],
             err_count[ERR_UNEXPECTED_CPL], err_count[ERR_UNSUPPORTED]);
    $display("at most %0d translation requests waited in the transmit queues", most_waiting);
    if (results_ok + results_fail == 0) fail("no lookup was checked");
    if (err_count[ERR_MALFORMED] != malformed_sent) begin
      fail($sformatf("%0d malformed completions logged, %0d sent", err_count[ERR_MALFORMED],
                     malformed_sent));
    end
    if (err_count[ERR_UNEXPECTED_CPL] != unexpected_injected) begin
      fail($sformatf("%0d unexpected completions logged, %0d injected",
                     err_count[ERR_UNEXPECTED_CPL], unexpected_injected));
    end
    if (errors == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
