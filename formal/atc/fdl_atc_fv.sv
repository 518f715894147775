// Whole translation cache: no invalidation completes while a use of a translation it removed is held
//
// We play the DMA bridge, the packer, the transmit queues and the host. The host keeps a
// version for each function and page, bumps it when it sends an invalidation, and encodes
// the function, page and version in every translated page it returns, so we can tell
// from a result alone which mapping it read.

module fdl_atc_fv
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
#(
    parameter bit WithLinkDown = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // DMA bridge: one lookup offer per port, with its id, function and page
    input logic [1:0] lookup_valid_i,
    input logic [1:0] lookup_id_i,
    input logic [3:0] lookup_func_i,
    input logic [1:0] lookup_page_i,

    // Packer and transmit queues: which held uses are released, and the queue port
    input logic [3:0] release_i,
    input logic       misc_ready_i,

    // Host: an answer for one slot, with the version current at the request or now
    input logic answer_i,
    input logic answer_slot_i,
    input logic answer_now_i,
    input logic answer_read_ok_i,
    input logic answer_write_ok_i,

    // Host: an invalidation of one function and page
    input logic       inv_send_i,
    input logic [1:0] inv_func_i,
    input logic       inv_page_i,

    input logic link_down_i
);

  // Sizes of the cache under proof
  localparam int unsigned Functions = 4;
  localparam int unsigned Sets = 2;
  localparam int unsigned Ways = 2;
  localparam int unsigned Slots = 2;
  localparam int unsigned SlotsPerFunction = 1;
  localparam int unsigned Ids = 2;
  localparam int unsigned InvDepth = 4;

  // Harness sizes: a key is a function and a page, and a use is an ok result not released
  localparam int unsigned Keys = 8;
  localparam int unsigned KeyW = 3;
  localparam int unsigned VerW = 3;
  localparam int unsigned Uses = 4;
  localparam int unsigned SeqW = 2;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  always_comb begin
    if (!WithLinkDown) assume (!link_down_i);
  end

  // Start: one read of function 0, page 0, whose translation the host answers at once, and
  // nothing else until it has been installed. Everything after is left free. This brings
  // a hit, an invalidation walk and its completion within the depth, which a free start
  // does not reach in solver time.
  localparam int unsigned StartCycles = 17;

  logic [5:0] cycle_q;
  logic starting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign starting = (cycle_q < 6'(StartCycles));

  // Translated page of a key and version. Bit 6 is set so that no version reads as zero.
  function automatic logic [PAGE_W-1:0] encode(logic [KeyW-1:0] key, logic [VerW-1:0] version);
    return PAGE_W'({1'b1, version, key});
  endfunction

  // ---------------------------------------------------------------------------
  // Cache under proof
  // ---------------------------------------------------------------------------

  logic lookup_valid[2];
  atc_req_t lookup[2];
  logic lookup_ready[2];
  logic result_valid[2];
  atc_rsp_t result[2];
  xlat_tag_t release_tag[NUM_XLAT_RELEASE];
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  logic cpl_valid;
  rx_beat_t cpl_beat;
  logic inv_valid;
  tlp_hdr_t inv_hdr;
  logic inv_ready;
  err_event_t err[ATC_ERR_SOURCES];
  func_vec_t busy;
  cto_code_t [Functions-1:0] cto_code;

  assign cto_code = '0;

  fdl_atc #(
      .NUM_FUNCTIONS     (Functions),
      .SETS              (Sets),
      .WAYS              (Ways),
      .SLOTS             (Slots),
      .SLOTS_PER_FUNCTION(SlotsPerFunction),
      .IDS               (Ids),
      .INV_DEPTH         (InvDepth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid),
      .lookup_i       (lookup),
      .lookup_ready_o (lookup_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .release_i      (release_tag),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready_i),
      .req_done_i     (1'b0),
      .req_done_func_i('0),
      .ats_cpl_valid_i(cpl_valid),
      .ats_cpl_i      (cpl_beat),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv_hdr),
      .inv_ready_o    (inv_ready),
      .ats_enable_i   (func_vec_t'({Functions{1'b1}})),
      .func_in_reset_i('0),
      .cto_code_i     (cto_code),
      .link_down_i    (link_down_i),
      .err_o          (err),
      .func_busy_o    (busy)
  );

  // ---------------------------------------------------------------------------
  // Harness state
  // ---------------------------------------------------------------------------

  // Open lookups by port and id
  logic [1:0] open_q[2];
  logic [KeyW-1:0] open_key_q[2][Ids];

  // Held uses
  logic [Uses-1:0] use_valid_q;
  logic [KeyW-1:0] use_key_q[Uses];
  logic [VerW-1:0] use_ver_q[Uses];
  logic [EPOCH_W-1:0] use_epoch_q[Uses];

  // Host mapping versions, and the newest version that a completed invalidation left
  logic [VerW-1:0] ver_q[Keys];
  logic [VerW-1:0] done_ver_q[Keys];

  // Translation requests at the host, by slot
  logic [Slots-1:0] asked_q;
  logic [GEN_W-1:0] asked_gen_q[Slots];
  logic [KeyW-1:0] asked_key_q[Slots];
  logic [VerW-1:0] asked_ver_q[Slots];

  // Invalidations outstanding at the host, by arrival number
  logic [SeqW-1:0] inv_next_q;
  logic [SeqW-1:0] inv_oldest_q;
  logic [SeqW:0] inv_open_q;
  logic [KeyW-1:0] inv_key_q[InvDepth];
  logic [VerW-1:0] inv_ver_q[InvDepth];

  // ---------------------------------------------------------------------------
  // DMA bridge
  // ---------------------------------------------------------------------------

  // A lookup is offered only while the use table has room for its result
  logic [2:0] held_count;
  logic [2:0] open_count;
  logic [1:0] accept;

  always_comb begin
    held_count = '0;
    open_count = '0;
    for (int index = 0; index < Uses; index++) held_count += 3'(use_valid_q[index]);
    for (int port = 0; port < 2; port++) begin
      for (int id = 0; id < Ids; id++) open_count += 3'(open_q[port][id]);
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      lookup[port] = '0;
      lookup[port].id = ATC_ID_W'(lookup_id_i[port]);
      lookup[port].func = FUNC_W'(lookup_func_i[2*port+:2]);
      lookup[port].page = PAGE_W'(lookup_page_i[port]);
      lookup[port].write = (port == 0);
    end
    lookup_valid[0] = lookup_valid_i[0] && !open_q[0][lookup_id_i[0]] &&
        (4'(held_count) + 4'(open_count) < 4'(Uses));
    lookup_valid[1] = lookup_valid_i[1] && !open_q[1][lookup_id_i[1]] &&
        (4'(held_count) + 4'(open_count) + 4'(lookup_valid[0]) < 4'(Uses));
    for (int port = 0; port < 2; port++) begin
      accept[port] = lookup_valid[port] && lookup_ready[port];
    end
  end

  // Results: a new use takes the lowest free entry
  logic [Uses-1:0] use_new[2];
  logic [KeyW-1:0] result_key[2];
  logic [VerW-1:0] result_ver[2];
  logic [PAGE_W-1:0] result_expected[2];

  always_comb begin
    logic [Uses-1:0] taken;
    taken = use_valid_q;
    for (int port = 0; port < 2; port++) begin
      use_new[port] = '0;
      result_key[port] = open_key_q[port][result[port].id[0]];
      result_ver[port] = result[port].page[KeyW+:VerW];
      result_expected[port] = encode(result_key[port], result_ver[port]);
      if (result_valid[port] && result[port].ok) begin
        for (int index = Uses - 1; index >= 0; index--) begin
          if (!taken[index]) begin
            use_new[port] = '0;
            use_new[port][index] = 1'b1;
          end
        end
        taken = taken | use_new[port];
      end
    end
  end

  // Releases, one lane per use entry
  always_comb begin
    for (int lane = 0; lane < NUM_XLAT_RELEASE; lane++) begin
      release_tag[lane] = '0;
      if (lane < Uses) begin
        release_tag[lane].valid = use_valid_q[lane] && release_i[lane];
        release_tag[lane].epoch = use_epoch_q[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------

  logic sent;
  logic request_sent;
  logic inv_cpl_sent;
  info_mem_t request_info;
  logic [KeyW-1:0] request_key;
  logic request_slot;
  logic [SeqW-1:0] inv_cpl_seq;

  assign sent = misc_valid && misc_ready_i;
  assign request_sent = sent && misc_desc.hdr.tlp_type == TLP_TRANS_REQ;
  assign inv_cpl_sent = sent && misc_desc.hdr.tlp_type == TLP_INV_CPL;
  assign request_info = info_mem_t'(misc_desc.hdr.info);
  assign request_key = {misc_desc.hdr.req_id[1:0], request_info.addr_dw[10]};
  assign request_slot = misc_desc.hdr.tag[0];
  assign inv_cpl_seq = misc_desc.hdr.tag[SeqW-1:0];

  // Answers: at most one a cycle, never during link down
  logic answer;
  trans_result_t answer_result;
  info_cpl_t answer_info;

  assign answer = answer_i && asked_q[answer_slot_i] && !link_down_i;

  always_comb begin
    answer_result = '0;
    answer_result.page = 52'(encode(asked_key_q[answer_slot_i],
                                    answer_now_i ? ver_q[asked_key_q[answer_slot_i]] :
                                    asked_ver_q[answer_slot_i]));
    answer_result.size_log2 = 6'(MIN_PAGE_LOG2);
    answer_result.read_ok = answer_read_ok_i;
    answer_result.write_ok = answer_write_ok_i;
    answer_info = '0;
    answer_info.status = CPL_SC;
    answer_info.byte_count = 13'd8;
    cpl_beat = '0;
    cpl_beat.hdr.tlp_type = TLP_CPLD;
    cpl_beat.hdr.len_dw = LEN_W'(2);
    cpl_beat.hdr.tag = ATS_TAG_BASE | TAG_W'(answer_slot_i);
    cpl_beat.hdr.gen = asked_gen_q[answer_slot_i];
    cpl_beat.hdr.req_id = 16'(asked_key_q[answer_slot_i][KeyW-1:1]);
    cpl_beat.hdr.info = 64'(answer_info);
    cpl_beat.data = LINE_W'(answer_result);
    cpl_beat.data_valid = 1'b1;
    cpl_beat.sop = 1'b1;
    cpl_beat.eop = 1'b1;
    cpl_valid = answer;
  end

  // Invalidations: the host keeps at most the advertised depth outstanding, counting one
  // until its completion has been taken
  logic [KeyW-1:0] inv_key;
  logic inv_arrive;
  info_inv_t inv_info;

  // No invalidation is sent while the link is down, nor in the cycle after, which the cache
  // still counts as down
  logic link_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_down_q <= 1'b0;
    end else begin
      link_down_q <= link_down_i;
    end
  end

  assign inv_key = {inv_func_i, inv_page_i};
  assign inv_valid = inv_send_i && !link_down_i && !link_down_q &&
      (inv_open_q < (SeqW + 1)'(InvDepth)) && (ver_q[inv_key] != '1);
  assign inv_arrive = inv_valid && inv_ready && !link_down_i;

  always_comb begin
    inv_info = '0;
    inv_info.target = FUNC_W'(inv_func_i);
    inv_info.size_log2 = 6'(MIN_PAGE_LOG2);
    inv_info.page = 52'(inv_page_i);
    inv_hdr = '0;
    inv_hdr.tlp_type = TLP_INV_REQ;
    inv_hdr.tag = TAG_W'(inv_next_q);
    inv_hdr.info = 64'(inv_info);
  end

  // ---------------------------------------------------------------------------
  // Account
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '{default: '0};
      use_valid_q <= '0;
      ver_q <= '{default: '0};
      done_ver_q <= '{default: '0};
      asked_q <= '0;
      inv_next_q <= '0;
      inv_oldest_q <= '0;
      inv_open_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (accept[port]) begin
          open_q[port][lookup_id_i[port]] <= 1'b1;
          open_key_q[port][lookup_id_i[port]] <= {lookup_func_i[2*port+:2], lookup_page_i[port]};
        end
        if (result_valid[port]) open_q[port][result[port].id[0]] <= 1'b0;
      end

      for (int index = 0; index < Uses; index++) begin
        if (release_tag[index].valid) use_valid_q[index] <= 1'b0;
        for (int port = 0; port < 2; port++) begin
          if (use_new[port][index]) begin
            use_valid_q[index] <= 1'b1;
            use_key_q[index] <= result_key[port];
            use_ver_q[index] <= result_ver[port];
            use_epoch_q[index] <= result[port].epoch;
          end
        end
      end

      if (request_sent) begin
        asked_q[request_slot] <= 1'b1;
        asked_gen_q[request_slot] <= misc_desc.hdr.gen;
        asked_key_q[request_slot] <= request_key;
        asked_ver_q[request_slot] <= ver_q[request_key];
      end
      if (answer) asked_q[answer_slot_i] <= 1'b0;

      if (inv_arrive) begin
        ver_q[inv_key] <= ver_q[inv_key] + 1'b1;
        inv_key_q[inv_next_q] <= inv_key;
        inv_ver_q[inv_next_q] <= ver_q[inv_key] + 1'b1;
        inv_next_q <= inv_next_q + 1'b1;
      end
      if (inv_cpl_sent) begin
        done_ver_q[inv_key_q[inv_cpl_seq]] <= inv_ver_q[inv_cpl_seq];
        inv_oldest_q <= inv_oldest_q + 1'b1;
      end
      inv_open_q <= inv_open_q + (SeqW + 1)'(inv_arrive) - (SeqW + 1)'(inv_cpl_sent);

      // Link down drops the host's requests and every invalidation not completed
      if (link_down_i) begin
        asked_q <= '0;
        inv_open_q <= '0;
        inv_oldest_q <= inv_next_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A held use is stale for an invalidation when the invalidation removed its version
  logic stale_held;

  always_comb begin
    stale_held = 1'b0;
    for (int index = 0; index < Uses; index++) begin
      if (use_valid_q[index] && use_key_q[index] == inv_key_q[inv_cpl_seq] &&
          use_ver_q[index] < inv_ver_q[inv_cpl_seq]) begin
        stale_held = 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      // No invalidation completes while a use of a translation it removed is held
      if (inv_cpl_sent) assert (!stale_held);

      // Completions in arrival order, for invalidations that are outstanding
      if (inv_cpl_sent) begin
        assert (inv_open_q != '0);
        assert (inv_cpl_seq == inv_oldest_q);
      end

      // An ok result reads a translation of its own function and page that no completed
      // invalidation has removed
      for (int port = 0; port < 2; port++) begin
        if (result_valid[port]) assert (open_q[port][result[port].id[0]]);
        if (result_valid[port] && result[port].ok) begin
          assert (result[port].page == result_expected[port]);
          assert (result_ver[port] >= done_ver_q[result_key[port]]);
        end
      end

      // Requests name a slot the host has not been asked on, a function and a page
      if (request_sent) begin
        assert (misc_desc.hdr.tag[TAG_W-1:1] == ATS_TAG_BASE[TAG_W-1:1]);
        assert (!asked_q[request_slot]);
        assert (misc_desc.hdr.req_id[15:2] == '0);
        assert (request_info.addr_dw[61:11] == '0 && request_info.addr_dw[9:0] == '0);
      end

      // Nothing is offered while the link is down
      if (link_down_i) assert (!misc_valid);
    end
  end

  always_comb begin
    if (starting) begin
      assume (!lookup_valid_i[0]);
      assume (lookup_valid_i[1] == (cycle_q == 6'd1));
      assume (lookup_id_i[1] == 1'b0);
      assume (lookup_func_i[3:2] == 2'd0);
      assume (!lookup_page_i[1]);
      assume (!inv_send_i);
      assume (answer_i == (asked_q != '0));
      assume (!answer_slot_i);
      assume (answer_read_ok_i && answer_write_ok_i);
      assume (!link_down_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Reached states
  // ---------------------------------------------------------------------------

  // A stale use was held after its invalidation arrived and has been released
  logic stale_released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_released_q <= 1'b0;
    end else begin
      for (int index = 0; index < Uses; index++) begin
        if (release_tag[index].valid && use_ver_q[index] < ver_q[use_key_q[index]]) begin
          stale_released_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (!starting && result_valid[0] && result[0].ok);
      cover (inv_cpl_sent);
      cover (inv_cpl_sent && stale_released_q);
    end
  end

  logic unused_harness;
  assign unused_harness = ^{misc_line, busy, err[0].valid, err[1].valid, err[2].valid};

endmodule
