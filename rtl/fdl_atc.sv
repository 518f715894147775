// Address translation cache
//
// One operation a cycle enters a four-stage pipeline: a lookup from either port, a waiting
// lookup sent back in, or an answered request slot. Stage 1 reads the set's tags (and a fill
// picks its way), stage 2 compares the eight ways, stage 3 reads or writes the data RAM
// and matches a miss against the request slots, and stage 4 gives the result or parks the
// lookup on a slot. Invalidations walk the tags beside the pipeline, and epochs hold each
// invalidation completion back until every lookup that could have used a removed entry
// has been released.

`include "fdl_assert.svh"

module fdl_atc #(
    parameter  int unsigned NUM_FUNCTIONS      = fdl_pkg::NUM_FUNCTIONS,
    parameter  int unsigned SETS               = fdl_pkg::ATC_SETS,
    parameter  int unsigned WAYS               = fdl_pkg::ATC_WAYS,
    parameter  int unsigned SLOTS              = fdl_atc_pkg::NUM_SLOTS,
    parameter  int unsigned SLOTS_PER_FUNCTION = fdl_atc_pkg::FUNCTION_SLOT_CAP,
    parameter  int unsigned QUEUED_LIMIT       = fdl_atc_pkg::QUEUED_REQUEST_LIMIT,
    parameter  int unsigned IDS                = 1 << fdl_pkg::ATC_ID_W,
    parameter  int unsigned INV_DEPTH          = fdl_pkg::INV_QUEUE_DEPTH,
    localparam int unsigned SetW               = $clog2(SETS),
    localparam int unsigned WayW               = $clog2(WAYS),
    localparam int unsigned SlotW              = $clog2(SLOTS),
    localparam int unsigned IdW                = $clog2(IDS),
    localparam int unsigned Waiters            = fdl_atc_pkg::NUM_PORTS * IDS,
    localparam int unsigned WaiterW            = $clog2(Waiters)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Lookups from the DMA bridge: index 0 writes, 1 reads
    input  logic                                      lookup_valid_i [                           2],
    input  fdl_pkg::atc_req_t                         lookup_i       [                           2],
    output logic                                      lookup_ready_o [                           2],
    output logic                                      result_valid_o [                           2],
    output fdl_pkg::atc_rsp_t                         result_o       [                           2],
    // Epoch releases
    input  fdl_pkg::xlat_tag_t                        release_i      [   fdl_pkg::NUM_XLAT_RELEASE],
    // Translation requests and invalidation completions to the transmit queues
    output logic                                      misc_valid_o,
    output fdl_pkg::txq_desc_t                        misc_desc_o,
    output logic                [fdl_pkg::LINE_W-1:0] misc_line_o,
    input  logic                                      misc_ready_i,
    // Translation requests read back from the transmit queues' non-posted store
    input  logic                                      req_done_i,
    input  logic                [ fdl_pkg::FUNC_W-1:0] req_done_func_i,
    // Translation completions from the unpacker, tags 512 to 543, no backpressure
    input  logic                                      ats_cpl_valid_i,
    input  fdl_pkg::rx_beat_t                         ats_cpl_i,
    // Invalidation requests from the receive buffer
    input  logic                                      inv_valid_i,
    input  fdl_pkg::tlp_hdr_t                         inv_i,
    output logic                                      inv_ready_o,
    // Function state
    input  fdl_pkg::func_vec_t                        ats_enable_i,
    input  fdl_pkg::func_vec_t                        func_in_reset_i,
    input  fdl_pkg::func_vec_t  [fdl_pkg::NUM_VCS-1:0] posted_stall_i,
    input  fdl_pkg::cto_code_t  [  NUM_FUNCTIONS-1:0] cto_code_i,
    input  logic                                      link_down_i,
    output fdl_pkg::err_event_t                       err_o          [fdl_atc_pkg::ATC_ERR_SOURCES],
    output fdl_pkg::func_vec_t                        func_busy_o
);

  import fdl_pkg::*;
  import fdl_atc_pkg::*;

  // Function state and link down are registered on the way in, so they act a cycle late.
  // Translation requests travel on VC 0, so only its stalls matter, and the slots register
  // those per slot.
  func_vec_t ats_enable_q;
  func_vec_t in_reset_q;
  cto_code_t [NUM_FUNCTIONS-1:0] cto_code_q;
  logic link_down_q;
  logic req_done_q;
  logic [FUNC_W-1:0] req_done_func_q;
  func_vec_t unused_vc1_stall;

  assign unused_vc1_stall = posted_stall_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ats_enable_q <= '0;
      in_reset_q   <= '0;
      cto_code_q   <= '0;
      link_down_q  <= 1'b0;
      req_done_q   <= 1'b0;
    end else begin
      ats_enable_q <= ats_enable_i;
      in_reset_q   <= func_in_reset_i;
      cto_code_q   <= cto_code_i;
      link_down_q  <= link_down_i;
      req_done_q   <= req_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    req_done_func_q <= req_done_func_i;
  end

  // ---------------------------------------------------------------------------
  // Submodule wiring
  // ---------------------------------------------------------------------------

  // Request slots
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] slot_mergeable;
  logic [SLOTS-1:0] slot_crossed;
  func_vec_t slot_capped;
  logic [FUNC_W-1:0] slot_func[SLOTS];
  logic [PAGE_W-1:0] slot_page[SLOTS];
  atc_data_t slot_data[SLOTS];
  logic alloc;
  logic [SlotW-1:0] alloc_slot;
  logic slot_release;
  logic answer_valid;
  logic [SlotW-1:0] answer_slot;
  atc_outcome_e answer_outcome;
  logic [SIZE_W-1:0] answer_size;
  logic answer_take;
  logic request_valid;
  txq_desc_t request_desc;
  logic request_take;
  logic [SlotW-1:0] request_slot;
  logic arrive;
  logic [FUNC_W-1:0] arrive_func;

  // Waiters
  logic waiter_update;
  logic [WaiterW-1:0] waiter_index;
  atc_waiter_state_e waiter_state;
  logic [SlotW-1:0] waiter_slot;
  logic waiter_create;
  logic resolve;
  logic resolve_fail;
  logic candidate_valid;
  logic candidate_fail;
  logic candidate_disabled;
  logic [WaiterW-1:0] candidate_index;
  logic [FUNC_W-1:0] candidate_func;
  logic [PAGE_W-1:0] candidate_page;
  logic candidate_write;
  logic candidate_take;

  // Invalidations and epochs
  logic inv_head_valid;
  atc_inv_t inv_head;
  logic epoch_room;
  logic inv_take;
  logic inv_done;
  logic [EPOCH_W-1:0] epoch;
  logic count;
  logic [EPOCH_W-1:0] count_epoch;
  logic [NUM_EPOCHS-1:0] epoch_in_flight;
  logic inv_cpl_valid;
  txq_desc_t inv_cpl_desc;
  logic inv_cpl_take;
  func_vec_t inv_busy;
  func_vec_t reset_busy;

  // Transmit queue register, and the slot whose request it holds
  logic misc_valid_q;
  logic misc_request_q;
  txq_desc_t misc_desc_q;
  logic [SlotW-1:0] misc_slot_q;
  logic misc_turn_q;
  logic request_sent;
  logic request_held;

  // Errors: the pipeline, completions and invalidation overflow
  err_event_t error_event[ATC_ERR_SOURCES];

  // ---------------------------------------------------------------------------
  // Lookup ports
  // ---------------------------------------------------------------------------

  // Two-entry queues cut the ready path from the arbiter
  logic [NUM_PORTS-1:0] port_valid;
  logic [NUM_PORTS-1:0] port_take;
  atc_req_t port_request[NUM_PORTS];
  logic [1:0] unused_port_count[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    fdl_fifo #(
        .WIDTH($bits(atc_req_t)),
        .DEPTH(2)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (lookup_valid_i[port]),
        .in_ready_o (lookup_ready_o[port]),
        .in_data_i  (lookup_i[port]),
        .out_valid_o(port_valid[port]),
        .out_ready_i(port_take[port]),
        .out_data_o (port_request[port]),
        .count_o    (unused_port_count[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 0: pick one operation
  // ---------------------------------------------------------------------------

  // Answered slots go first. Waiters and new lookups take turns, and the two ports take
  // turns between themselves.
  logic port_turn_q;
  logic port_last_q;
  logic take_any_port;
  logic [NUM_PORTS-1:0] port_pick;
  atc_item_t issue;
  logic issue_valid;

  assign answer_take = answer_valid && !link_down_q;
  assign candidate_take = !answer_take && candidate_valid && !(port_valid != '0 && port_turn_q);
  assign take_any_port = !answer_take && !candidate_take;

  always_comb begin
    port_pick = '0;
    if (port_valid[0] && port_valid[1]) begin
      port_pick[!port_last_q] = 1'b1;
    end else begin
      port_pick = port_valid;
    end
  end

  assign port_take   = take_any_port ? port_pick : '0;
  assign issue_valid = answer_take || candidate_take || (port_take != '0);

  always_comb begin
    issue = '0;
    if (answer_take) begin
      issue.kind = (answer_outcome == OUTCOME_OK) ? ITEM_FILL : ITEM_RESOLVE;
      issue.slot = answer_slot;
      issue.outcome = answer_outcome;
      issue.size = answer_size;
      issue.func = slot_func[answer_slot];
      issue.page = slot_page[answer_slot];
    end else if (candidate_take) begin
      issue.kind = candidate_fail ? ITEM_FAIL : ITEM_LOOKUP;
      issue.from_waiter = 1'b1;
      issue.disabled = candidate_disabled;
      issue.port = candidate_index[WaiterW-1];
      issue.id = candidate_index[IdW-1:0];
      issue.func = candidate_func;
      issue.page = candidate_page;
      issue.write = candidate_write;
    end else begin
      issue.kind = ITEM_LOOKUP;
      issue.port = port_take[1];
      issue.id = port_request[port_take[1]].id;
      issue.func = port_request[port_take[1]].func;
      issue.page = port_request[port_take[1]].page;
      issue.write = port_request[port_take[1]].write;
    end
    issue.set = atc_set(issue.func, issue.page[2*SET_W-1:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_turn_q <= 1'b0;
      port_last_q <= 1'b0;
    end else begin
      if (candidate_take) port_turn_q <= 1'b1;
      if (port_take != '0) begin
        port_turn_q <= 1'b0;
        port_last_q <= port_take[1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  // Answered slots in flight are dropped at link down, because their slots are freed
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  atc_item_t s1_q;
  atc_item_t s2_q;
  atc_item_t s3_q;
  atc_item_t s4_q;

  function automatic logic is_slot_item(atc_item_e kind);
    return kind == ITEM_FILL || kind == ITEM_RESOLVE;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_valid;
      s2_valid_q <= s1_valid_q && !(link_down_q && is_slot_item(s1_q.kind));
      s3_valid_q <= s2_valid_q && !(link_down_q && is_slot_item(s2_q.kind));
      s4_valid_q <= s3_valid_q && !(link_down_q && is_slot_item(s3_q.kind));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: read the set, install a fill
  // ---------------------------------------------------------------------------

  atc_tag_t set_tags[WAYS];
  logic fill;
  atc_tag_t fill_tag;
  logic [WayW-1:0] fill_way;

  // A function entering reset or link down in this cycle is not checked here: the reset
  // walk starts after the write lands, and link down clears every tag.
  assign fill = s1_valid_q && (s1_q.kind == ITEM_FILL) && !slot_crossed[s1_q.slot[SlotW-1:0]];

  always_comb begin
    fill_tag.valid = 1'b1;
    fill_tag.func  = s1_q.func;
    fill_tag.page  = s1_q.page;
    fill_tag.size  = s1_q.size;
  end

  fdl_atc_tags #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_valid_i   (s1_valid_q),
      .read_set_i     (s1_q.set[SetW-1:0]),
      .read_tags_o    (set_tags),
      .fill_i         (fill),
      .fill_tag_i     (fill_tag),
      .fill_way_o     (fill_way),
      .inv_valid_i    (inv_head_valid),
      .inv_i          (inv_head),
      .epoch_room_i   (epoch_room),
      .inv_take_o     (inv_take),
      .inv_done_o     (inv_done),
      .func_in_reset_i(in_reset_q),
      .link_down_i    (link_down_q),
      .reset_busy_o   (reset_busy)
  );

  atc_tag_t s2_tags_q[WAYS];
  logic s2_install_q;
  logic [WayW-1:0] s2_way_q;

  always_ff @(posedge clk_i) begin
    s1_q <= issue;
    s2_q <= s1_q;
    s2_q.epoch <= epoch;
    s2_tags_q <= set_tags;
    s2_install_q <= fill;
    s2_way_q <= fill_way;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: compare the ways
  // ---------------------------------------------------------------------------

  logic [WAYS-1:0] way_hit;
  logic [WayW-1:0] hit_way;

  always_comb begin
    hit_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      way_hit[way] = s2_tags_q[way].valid && (s2_tags_q[way].func == s2_q.func) &&
          (((s2_tags_q[way].page ^ s2_q.page) & atc_keep_mask(s2_tags_q[way].size)) == '0);
    end
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = WayW'(way);
    end
  end

  logic s3_hit_q;
  logic s3_install_q;
  logic [WayW-1:0] s3_way_q;
  logic [SIZE_W-1:0] s3_size_q;

  always_ff @(posedge clk_i) begin
    s3_q <= s2_q;
    s3_hit_q <= (way_hit != '0);
    s3_install_q <= s2_install_q;
    s3_way_q <= (s2_q.kind == ITEM_FILL) ? s2_way_q : hit_way;
    s3_size_q <= s2_tags_q[hit_way].size;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: data RAM and the slot compare of a miss
  // ---------------------------------------------------------------------------

  logic ram_request;
  logic ram_write;
  atc_data_t ram_read_data;

  assign ram_write   = s3_valid_q && (s3_q.kind == ITEM_FILL) && s3_install_q;
  assign ram_request = ram_write || (s3_valid_q && (s3_q.kind == ITEM_LOOKUP) && s3_hit_q);

  fdl_ram_1p #(
      .WIDTH($bits(atc_data_t)),
      .DEPTH(SETS * WAYS)
  ) u_data (
      .clk_i  (clk_i),
      .req_i  (ram_request),
      .we_i   (ram_write),
      .addr_i ({s3_q.set[SetW-1:0], s3_way_q}),
      .wdata_i(slot_data[s3_q.slot[SlotW-1:0]]),
      .rdata_o(ram_read_data)
  );

  // A slot that is free now cannot be merged into, and an allocation in the cycle before
  // is matched against the operation ahead instead
  logic [SLOTS-1:0] slot_match;
  logic same_as_ahead;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_match[slot] = !slot_free[slot] && (slot_func[slot] == s3_q.func) &&
          (slot_page[slot] == s3_q.page);
    end
  end

  assign same_as_ahead = s4_valid_q && (s4_q.kind == ITEM_LOOKUP) && (s4_q.func == s3_q.func) &&
      (s4_q.page == s3_q.page);

  logic s4_hit_q;
  logic [SIZE_W-1:0] s4_size_q;
  logic [SLOTS-1:0] s4_match_q;
  logic s4_same_as_ahead_q;

  always_ff @(posedge clk_i) begin
    s4_q <= s3_q;
    s4_hit_q <= s3_hit_q;
    s4_size_q <= s3_size_q;
    s4_match_q <= slot_match;
    s4_same_as_ahead_q <= same_as_ahead;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: result, or park the lookup on a slot
  // ---------------------------------------------------------------------------

  logic ok;
  logic result;

  fdl_atc_result #(
      .SLOTS(SLOTS),
      .IDS  (IDS)
  ) u_result (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s4_valid_i      (s4_valid_q),
      .s4_i            (s4_q),
      .hit_i           (s4_hit_q),
      .size_i          (s4_size_q),
      .match_i         (s4_match_q),
      .same_as_ahead_i (s4_same_as_ahead_q),
      .data_i          (ram_read_data),
      .ats_enable_i    (ats_enable_q),
      .func_in_reset_i (in_reset_q),
      .link_down_i     (link_down_q),
      .slot_free_i     (slot_free),
      .slot_mergeable_i(slot_mergeable),
      .slot_capped_i   (slot_capped),
      .alloc_o         (alloc),
      .alloc_slot_o    (alloc_slot),
      .waiter_update_o (waiter_update),
      .waiter_index_o  (waiter_index),
      .waiter_state_o  (waiter_state),
      .waiter_slot_o   (waiter_slot),
      .waiter_create_o (waiter_create),
      .resolve_o       (resolve),
      .resolve_fail_o  (resolve_fail),
      .lookup_done_o   (result),
      .ok_o            (ok),
      .result_valid_o  (result_valid_o),
      .result_o        (result_o),
      .err_o           (error_event[0])
  );

  assign slot_release = resolve;

  // Epoch count of ok results
  assign count = ok;
  assign count_epoch = s4_q.epoch;

  always_comb begin
    epoch_in_flight = '0;
    if (s2_valid_q && s2_q.kind == ITEM_LOOKUP) epoch_in_flight[s2_q.epoch] = 1'b1;
    if (s3_valid_q && s3_q.kind == ITEM_LOOKUP) epoch_in_flight[s3_q.epoch] = 1'b1;
    if (s4_valid_q && s4_q.kind == ITEM_LOOKUP) epoch_in_flight[s4_q.epoch] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------

  fdl_atc_slots #(
      .NUM_FUNCTIONS     (NUM_FUNCTIONS),
      .SLOTS             (SLOTS),
      .SLOTS_PER_FUNCTION(SLOTS_PER_FUNCTION),
      .QUEUED_LIMIT      (QUEUED_LIMIT)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .free_o          (slot_free),
      .mergeable_o     (slot_mergeable),
      .crossed_o       (slot_crossed),
      .capped_o        (slot_capped),
      .slot_func_o     (slot_func),
      .slot_page_o     (slot_page),
      .slot_data_o     (slot_data),
      .alloc_i         (alloc),
      .alloc_slot_i    (alloc_slot),
      .alloc_func_i    (s4_q.func),
      .alloc_page_i    (s4_q.page),
      .release_i       (slot_release),
      .release_slot_i  (s4_q.slot[SlotW-1:0]),
      .answer_valid_o  (answer_valid),
      .answer_slot_o   (answer_slot),
      .answer_outcome_o(answer_outcome),
      .answer_size_o   (answer_size),
      .answer_take_i   (answer_take),
      .req_valid_o     (request_valid),
      .req_desc_o      (request_desc),
      .req_slot_o      (request_slot),
      .req_take_i      (request_take),
      .req_sent_i      (request_sent),
      .req_sent_slot_i (misc_slot_q),
      .req_held_i      (request_held),
      .req_held_func_i (misc_desc_q.func),
      .req_done_i      (req_done_q),
      .req_done_func_i (req_done_func_q),
      .cpl_valid_i     (ats_cpl_valid_i),
      .cpl_i           (ats_cpl_i),
      .cross_i         (arrive),
      .cross_func_i    (arrive_func),
      .func_in_reset_i (in_reset_q),
      .stall_i         (posted_stall_i[0]),
      .cto_code_i      (cto_code_q),
      .link_down_i     (link_down_q),
      .err_o           (error_event[1])
  );

  fdl_atc_waiters #(
      .SLOTS(SLOTS),
      .IDS  (IDS)
  ) u_waiters (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .update_i            (waiter_update),
      .update_index_i      (waiter_index),
      .update_state_i      (waiter_state),
      .update_slot_i       (waiter_slot),
      .create_i            (waiter_create),
      .create_func_i       (s4_q.func),
      .create_page_i       (s4_q.page),
      .create_write_i      (s4_q.write),
      .resolve_i           (resolve),
      .resolve_slot_i      (s4_q.slot[SlotW-1:0]),
      .resolve_fail_i      (resolve_fail),
      .free_slot_i         (slot_free != '0),
      .capped_i            (slot_capped),
      .candidate_valid_o   (candidate_valid),
      .candidate_fail_o    (candidate_fail),
      .candidate_disabled_o(candidate_disabled),
      .candidate_index_o   (candidate_index),
      .candidate_func_o    (candidate_func),
      .candidate_page_o    (candidate_page),
      .candidate_write_o   (candidate_write),
      .candidate_take_i    (candidate_take),
      .ats_enable_i        (ats_enable_q),
      .func_in_reset_i     (in_reset_q),
      .link_down_i         (link_down_q)
  );

  fdl_atc_inval #(
      .INV_DEPTH(INV_DEPTH)
  ) u_inval (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .inv_valid_i      (inv_valid_i),
      .inv_i            (inv_i),
      .inv_ready_o      (inv_ready_o),
      .cross_o          (arrive),
      .cross_func_o     (arrive_func),
      .head_valid_o     (inv_head_valid),
      .head_o           (inv_head),
      .epoch_room_o     (epoch_room),
      .head_take_i      (inv_take),
      .walk_done_i      (inv_done),
      .epoch_o          (epoch),
      .count_i          (count),
      .count_epoch_i    (count_epoch),
      .release_i        (release_i),
      .epoch_in_flight_i(epoch_in_flight),
      .cpl_valid_o      (inv_cpl_valid),
      .cpl_desc_o       (inv_cpl_desc),
      .cpl_take_i       (inv_cpl_take),
      .cpl_held_i       (misc_valid_q && !misc_request_q),
      .func_in_reset_i  (in_reset_q),
      .link_down_i      (link_down_q),
      .busy_o           (inv_busy),
      .err_o            (error_event[2])
  );

  // ---------------------------------------------------------------------------
  // Transmit queue port
  // ---------------------------------------------------------------------------

  // Invalidation completions and translation requests take turns when both wait
  logic misc_load;
  logic misc_block;

  // The offer is withdrawn as soon as the link goes down, and nothing is loaded until the
  // slots and the closed invalidations have seen the link down. Its slot is freed and its
  // invalidation discarded at link down, so neither may reach the next session.
  assign misc_block = link_down_i || link_down_q;
  assign request_sent = misc_valid_o && misc_ready_i && misc_request_q;
  assign request_held = misc_valid_q && misc_request_q;

  assign misc_load = !misc_valid_q || misc_ready_i || misc_block;
  assign inv_cpl_take = misc_load && !misc_block && inv_cpl_valid &&
      (!request_valid || !misc_turn_q);
  assign request_take = misc_load && !misc_block && request_valid && !inv_cpl_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misc_valid_q <= 1'b0;
      misc_turn_q <= 1'b0;
      misc_request_q <= 1'b0;
    end else if (misc_load) begin
      misc_valid_q   <= inv_cpl_take || request_take;
      misc_request_q <= request_take;
      if (inv_cpl_take) misc_turn_q <= 1'b1;
      if (request_take) misc_turn_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_cpl_take) begin
      misc_desc_q <= inv_cpl_desc;
    end else if (request_take) begin
      misc_desc_q <= request_desc;
      misc_slot_q <= request_slot;
    end
  end

  assign misc_valid_o = misc_valid_q && !link_down_i;
  assign misc_desc_o  = misc_desc_q;
  assign misc_line_o  = '0;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  fdl_atc_errors #(
      .SOURCES(ATC_ERR_SOURCES)
  ) u_errors (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(error_event),
      .err_o  (err_o)
  );

  // ---------------------------------------------------------------------------
  // Busy functions
  // ---------------------------------------------------------------------------

  // Every accepted lookup counts from its acceptance to its result
  logic [NUM_PORTS-1:0] accept;
  localparam int unsigned BusyFuncW = $clog2(NUM_FUNCTIONS);

  logic [BusyFuncW-1:0] accept_func[NUM_PORTS];
  logic [BusyFuncW-1:0] result_func[1];
  func_vec_t lookup_busy;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_accept
    assign accept[port] = lookup_valid_i[port] && lookup_ready_o[port];
    assign accept_func[port] = lookup_i[port].func[BusyFuncW-1:0];
  end

  assign result_func[0] = s4_q.func[BusyFuncW-1:0];

  fdl_busy_count #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .NUM_INC      (NUM_PORTS),
      .NUM_DEC      (1),
      .COUNT_W      (WaiterW + 2)
  ) u_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(accept),
      .inc_func_i (accept_func),
      .dec_valid_i(result),
      .dec_func_i (result_func),
      .busy_o     (lookup_busy)
  );

  assign func_busy_o = lookup_busy | reset_busy | inv_busy;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `FDL_ASSERT(
      MiscHeld,
      misc_valid_o && !misc_ready_i && !link_down_i |=> link_down_i || (misc_valid_o && $stable
      (misc_desc_o)))
  `FDL_ASSERT(MiscWithdrawnAtLinkDown, link_down_i || link_down_q |-> !misc_valid_o)
  `FDL_ASSERT(MiscNoPayload, misc_valid_o |-> !tlp_has_data(misc_desc_o.hdr.tlp_type))
  `FDL_ASSERT(OneRamAccess, !(ram_write && s3_hit_q && s3_q.kind == ITEM_LOOKUP))
  `FDL_ASSERT(FillNotCrossed, fill |-> !slot_crossed[s1_q.slot[SlotW-1:0]])
  `FDL_ASSERT(ResultEpochOpen, ok |-> s4_q.epoch == epoch || s4_q.epoch == epoch - 1'b1)
  `FDL_ASSERT_KNOWN(ResultValidKnown, {result_valid_o[0], result_valid_o[1], misc_valid_o})

`ifndef SYNTHESIS
  // Exactly one result for every accepted lookup, with the id of the lookup
  logic [Waiters-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (accept[port]) open_q[{1'(port), lookup_i[port].id[IdW-1:0]}] <= 1'b1;
        if (result_valid_o[port]) open_q[{1'(port), result_o[port].id[IdW-1:0]}] <= 1'b0;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_result_check
    `FDL_ASSERT(AcceptClosedId, accept[port] |-> !open_q[{1'(port), lookup_i[port].id[IdW-1:0]}])
    `FDL_ASSERT(ResultOpenId,
                result_valid_o[port] |-> open_q[{1'(port), result_o[port].id[IdW-1:0]}])
  end
`endif

endmodule
