// Translation request slots of the translation cache
//
// Each of the 32 slots owns one translation tag. A miss allocates a slot, the slot's request
// is offered to the transmit queues, and the completion or the timeout puts the slot in the
// answered state until the lookup pipeline has installed or dropped the answer and woken
// its waiters. A slot of a function in reset is orphaned and keeps its tag until its late
// completion or its timeout, so that no other request can be matched to that answer. A
// function holds at most SLOTS_PER_FUNCTION slots, its orphans included. A slot of a
// function whose posted TLPs are stalled on VC 0 is not offered until the stall ends, and
// its timeout runs from the miss all the same. Nor is a slot offered while its function has
// requests in the transmit queues and QUEUED_LIMIT or more of the cache's requests wait there,
// and no slot is offered while the queues' 32 places are all counted.

`include "fdl_assert.svh"

module fdl_atc_slots
  import fdl_atc_pkg::*;
#(
    parameter  int unsigned NUM_FUNCTIONS      = fdl_pkg::NUM_FUNCTIONS,
    parameter  int unsigned SLOTS              = NUM_SLOTS,
    parameter  int unsigned SLOTS_PER_FUNCTION = fdl_atc_pkg::FUNCTION_SLOT_CAP,
    parameter  int unsigned QUEUED_LIMIT       = fdl_atc_pkg::QUEUED_REQUEST_LIMIT,
    localparam int unsigned SlotW              = $clog2(SLOTS),
    localparam int unsigned HeldW              = $clog2(SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot contents for the miss compare and the fill
    output logic               [          SLOTS-1:0] free_o,
    output logic               [          SLOTS-1:0] mergeable_o,
    output logic               [          SLOTS-1:0] crossed_o,
    output fdl_pkg::func_vec_t                       capped_o,
    output logic               [fdl_pkg::FUNC_W-1:0] slot_func_o[SLOTS],
    output logic               [fdl_pkg::PAGE_W-1:0] slot_page_o[SLOTS],
    output atc_data_t                                slot_data_o[SLOTS],

    // Allocation and release from the last pipeline stage
    input logic                       alloc_i,
    input logic [          SlotW-1:0] alloc_slot_i,
    input logic [fdl_pkg::FUNC_W-1:0] alloc_func_i,
    input logic [fdl_pkg::PAGE_W-1:0] alloc_page_i,
    input logic                       release_i,
    input logic [          SlotW-1:0] release_slot_i,

    // Answered slot offered to the pipeline
    output logic                      answer_valid_o,
    output logic         [ SlotW-1:0] answer_slot_o,
    output atc_outcome_e              answer_outcome_o,
    output logic         [SIZE_W-1:0] answer_size_o,
    input  logic                      answer_take_i,

    // Translation request offered to the transmit queues
    output logic                           req_valid_o,
    output fdl_pkg::txq_desc_t             req_desc_o,
    output logic               [SlotW-1:0] req_slot_o,
    input  logic                           req_take_i,
    input  logic                           req_sent_i,
    input  logic               [SlotW-1:0] req_sent_slot_i,

    // Request in the output register, and requests read back by the transmit queues
    input logic                       req_held_i,
    input logic [fdl_pkg::FUNC_W-1:0] req_held_func_i,
    input logic                       req_done_i,
    input logic [fdl_pkg::FUNC_W-1:0] req_done_func_i,

    // Translation completions
    input logic              cpl_valid_i,
    input fdl_pkg::rx_beat_t cpl_i,

    // An invalidation of this function arrived
    input logic                       cross_i,
    input logic [fdl_pkg::FUNC_W-1:0] cross_func_i,

    input  fdl_pkg::func_vec_t                      func_in_reset_i,
    input  fdl_pkg::func_vec_t                      stall_i,
    input  fdl_pkg::cto_code_t  [NUM_FUNCTIONS-1:0] cto_code_i,
    input  logic                                    link_down_i,
    output fdl_pkg::err_event_t                     err_o
);

  import fdl_pkg::*;

  atc_slot_state_e state_q[SLOTS];
  atc_outcome_e outcome_q[SLOTS];
  logic [SLOTS-1:0] loaded_q;
  logic [SLOTS-1:0] sent_q;
  logic [SLOTS-1:0] sent_now;
  logic [SLOTS-1:0] queued_q;
  logic [SLOTS-1:0] stalled_q;
  logic [SLOTS-1:0] crossed_q;
  logic [SLOTS-1:0] issued_q;
  logic [GEN_W-1:0] gen_q[SLOTS];
  logic [FUNC_W-1:0] func_q[SLOTS];
  logic [PAGE_W-1:0] page_q[SLOTS];
  logic [SIZE_W-1:0] size_q[SLOTS];
  atc_data_t data_q[SLOTS];
  logic [TIMER_W-1:0] timer_q[SLOTS];
  cto_code_t code_q[SLOTS];

  // Completion, registered on arrival
  logic cpl_valid_q;
  tlp_hdr_t cpl_hdr_q;
  trans_result_t cpl_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= cpl_valid_i && cpl_i.sop && !link_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_i && cpl_i.sop) begin
      cpl_hdr_q <= cpl_i.hdr;
      cpl_result_q <= trans_result_t'(cpl_i.data[63:0]);
    end
  end

  // Completion match
  info_cpl_t cpl_info;
  logic [SlotW-1:0] cpl_slot;
  logic cpl_in_range;
  logic cpl_match;
  logic cpl_failed;
  logic cpl_malformed;
  logic [SLOTS-1:0] cpl_hit;

  assign cpl_info = info_cpl_t'(cpl_hdr_q.info);

  logic unused_completion;
  assign unused_completion = ^{cpl_i.data_valid, cpl_i.eop, cpl_result_q.rsvd, cpl_info.rsvd,
                               cpl_info.byte_count, cpl_info.completer};
  assign cpl_slot = cpl_hdr_q.tag[SlotW-1:0];
  assign cpl_in_range = (cpl_hdr_q.tag[TAG_W-1:SlotW] == ATS_TAG_BASE[TAG_W-1:SlotW]);
  assign cpl_match = cpl_valid_q && cpl_in_range && sent_q[cpl_slot] &&
      (state_q[cpl_slot] == SLOT_PENDING || state_q[cpl_slot] == SLOT_ORPHAN) &&
      (cpl_hdr_q.gen == gen_q[cpl_slot]) && (cpl_hdr_q.req_id == 16'(func_q[cpl_slot]));
  assign cpl_malformed = (cpl_info.lower_addr != '0);
  assign cpl_failed = cpl_malformed || (cpl_hdr_q.tlp_type != TLP_CPLD) || (cpl_info.status != CPL_SC) ||
      cpl_hdr_q.ep || (cpl_hdr_q.len_dw != LEN_W'(2)) || cpl_result_q.fault ||
      (cpl_result_q.size_log2 < 6'(MIN_PAGE_LOG2)) || (cpl_result_q.size_log2 > 6'(MAX_PAGE_LOG2));

  always_comb begin
    cpl_hit = '0;
    cpl_hit[cpl_slot] = cpl_match;
  end

  // Timeouts: bit 10+code of the timer is set once 2^(10+code) cycles have passed since
  // the miss, with the code that the function had when the miss took the slot
  logic [SLOTS-1:0] expired;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [4:0] limit_bit;
      limit_bit = 5'd10 + 5'(code_q[slot]);
      expired[slot] = timer_q[slot][limit_bit] &&
          (state_q[slot] == SLOT_PENDING || state_q[slot] == SLOT_ORPHAN);
    end
  end

  // Stall of each slot's function, registered here rather than per function so that the
  // function select stays off the path from the pick to the transmit queue register. A new
  // slot takes the bit of the function that the miss brings.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        stalled_q[slot] <= (alloc_i && alloc_slot_i == SlotW'(slot)) ? stall_i[alloc_func_i] :
            stall_i[func_q[slot]];
      end
    end
  end

  // Requests taken by the transmit queues and not yet reported back. Link down does not
  // clear the counts, because the queues report the requests that they drop.
  logic [QUEUED_W-1:0] waiting_q[NUM_FUNCTIONS];
  logic [QUEUED_W-1:0] waiting_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_total_q <= '0;
      for (int func = 0; func < NUM_FUNCTIONS; func++) begin
        waiting_q[func] <= '0;
      end
    end else begin
      waiting_total_q <= waiting_total_q + QUEUED_W'(req_sent_i) - QUEUED_W'(req_done_i);
      for (int func = 0; func < NUM_FUNCTIONS; func++) begin
        waiting_q[func] <= waiting_q[func] +
            QUEUED_W'(req_sent_i && req_held_func_i == FUNC_W'(func)) -
            QUEUED_W'(req_done_i && req_done_func_i == FUNC_W'(func));
      end
    end
  end

  func_vec_t waiting_some;

  always_comb begin
    waiting_some = '0;
    for (int func = 0; func < NUM_FUNCTIONS; func++) begin
      waiting_some[func] = waiting_q[func] != '0;
    end
  end

  // Crowded slots for the next pick, from the counts as they stand in the next cycle with
  // the request in the register added. A take in this cycle fills the register, so it adds
  // one to the total and to its own function, and it is added last to keep the pick's
  // path short. Every slot is crowded once the total reaches the queues' cap, so the
  // register never holds a request that the queues have no place for.
  func_vec_t waiting_next;
  logic [QUEUED_W:0] total_next;
  logic total_full;
  logic total_near;
  logic port_full;
  logic port_near;
  logic [SLOTS-1:0] crowded_q;

  always_comb begin
    waiting_next = '0;
    for (int func = 0; func < NUM_FUNCTIONS; func++) begin
      waiting_next[func] = (int'(waiting_q[func]) > 1) ||
          (waiting_q[func] == QUEUED_W'(1) && !(req_done_i && req_done_func_i == FUNC_W'(func))) ||
          (req_held_i && req_held_func_i == FUNC_W'(func));
    end
  end

  assign total_next = (QUEUED_W + 1)'(waiting_total_q) + (QUEUED_W + 1)'(req_held_i) -
      (QUEUED_W + 1)'(req_done_i);
  assign total_full = int'(total_next) >= QUEUED_LIMIT;
  assign total_near = int'(total_next) >= QUEUED_LIMIT - 1;
  assign port_full = int'(total_next) >= QUEUED_REQUEST_CAP;
  assign port_near = int'(total_next) >= QUEUED_REQUEST_CAP - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crowded_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [FUNC_W-1:0] next_func;
        next_func = (alloc_i && alloc_slot_i == SlotW'(slot)) ? alloc_func_i : func_q[slot];
        crowded_q[slot] <= ((waiting_next[next_func] ||
                             (req_take_i && req_desc_o.func == next_func)) &&
                            (req_take_i ? total_near : total_full)) ||
            (req_take_i ? port_near : port_full);
      end
    end
  end

  // Request pick: the lowest pending slot not yet offered that is neither stalled nor crowded
  logic [SLOTS-1:0] to_send;
  logic [SlotW-1:0] send_slot;

  always_comb begin
    send_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      to_send[slot] = (state_q[slot] == SLOT_PENDING) && !loaded_q[slot] && !stalled_q[slot] &&
          !crowded_q[slot];
    end
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (to_send[slot]) send_slot = SLOT_W'(slot);
    end
  end

  tlp_hdr_t  req_hdr;
  info_mem_t req_info;

  always_comb begin
    req_info = '0;
    req_info.at = AT_UNTRANSLATED;
    req_info.addr_dw = {page_q[send_slot], 10'd0};
    req_hdr = '0;
    req_hdr.tlp_type = TLP_TRANS_REQ;
    req_hdr.len_dw = LEN_W'(2);
    req_hdr.first_be = 4'hF;
    req_hdr.last_be = 4'hF;
    req_hdr.tag = ATS_TAG_BASE | TAG_W'(send_slot);
    req_hdr.gen = gen_q[send_slot];
    req_hdr.req_id = 16'(func_q[send_slot]);
    req_hdr.info = 64'(req_info);
  end

  assign req_valid_o = to_send != '0;
  assign req_slot_o  = send_slot;

  always_comb begin
    sent_now = '0;
    sent_now[req_sent_slot_i] = req_sent_i;
  end
  always_comb begin
    req_desc_o = '0;
    req_desc_o.func = func_q[send_slot];
    req_desc_o.hdr = req_hdr;
  end

  // Answer pick: the lowest answered slot not yet in the pipeline
  logic [SLOTS-1:0] to_answer;

  always_comb begin
    answer_slot_o = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      to_answer[slot] = (state_q[slot] == SLOT_ANSWERED) && !issued_q[slot];
    end
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (to_answer[slot]) answer_slot_o = SLOT_W'(slot);
    end
  end

  assign answer_valid_o = to_answer != '0;
  assign answer_outcome_o = crossed_q[answer_slot_o] ? OUTCOME_DISCARD : outcome_q[answer_slot_o];
  assign answer_size_o = size_q[answer_slot_o];

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        state_q[slot] <= SLOT_FREE;
        outcome_q[slot] <= OUTCOME_OK;
        gen_q[slot] <= '0;
        timer_q[slot] <= '0;
      end
      loaded_q <= '0;
      sent_q <= '0;
      queued_q <= '0;
      crossed_q <= '0;
      issued_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic in_reset;
        in_reset = func_in_reset_i[func_q[slot]];

        timer_q[slot] <= (state_q[slot] == SLOT_PENDING || state_q[slot] == SLOT_ORPHAN) ?
            timer_q[slot] + 1'b1 : '0;

        // A slot can time out while its request still waits in the transmit queue register.
        // It is then freed but not taken again until the request has left, because the send
        // marks whichever slot the register names.
        if (link_down_i || sent_now[slot]) begin
          queued_q[slot] <= 1'b0;
        end else if (req_take_i && send_slot == SlotW'(slot)) begin
          queued_q[slot] <= 1'b1;
        end

        if (link_down_i) begin
          state_q[slot]  <= SLOT_FREE;
          sent_q[slot]   <= 1'b0;
          issued_q[slot] <= 1'b0;
        end else begin
          unique case (state_q[slot])
            SLOT_FREE: begin
              if (alloc_i && alloc_slot_i == SlotW'(slot)) begin
                state_q[slot] <= SLOT_PENDING;
                gen_q[slot] <= gen_q[slot] + 1'b1;
                loaded_q[slot] <= 1'b0;
                sent_q[slot] <= 1'b0;
                crossed_q[slot] <= 1'b0;
                issued_q[slot] <= 1'b0;
                outcome_q[slot] <= OUTCOME_OK;
              end
            end
            SLOT_PENDING: begin
              if (req_take_i && send_slot == SlotW'(slot)) begin
                loaded_q[slot] <= 1'b1;
              end
              if (sent_now[slot]) begin
                sent_q[slot] <= 1'b1;
              end
              if (cpl_hit[slot]) begin
                state_q[slot]   <= SLOT_ANSWERED;
                outcome_q[slot] <= cpl_failed ? OUTCOME_FAIL : OUTCOME_OK;
              end else if (in_reset) begin
                // A request still to be offered is dropped, one already offered waits
                // for its answer
                state_q[slot] <= loaded_q[slot] ? SLOT_ORPHAN : SLOT_FREE;
              end else if (expired[slot]) begin
                state_q[slot]   <= SLOT_ANSWERED;
                outcome_q[slot] <= OUTCOME_TIMEOUT;
              end
            end
            SLOT_ANSWERED: begin
              if (answer_take_i && answer_slot_o == SlotW'(slot)) begin
                issued_q[slot] <= 1'b1;
              end
              if (release_i && release_slot_i == SlotW'(slot)) begin
                state_q[slot]  <= SLOT_FREE;
                sent_q[slot]   <= 1'b0;
                issued_q[slot] <= 1'b0;
              end
            end
            SLOT_ORPHAN: begin
              // A request orphaned while it waited in the transmit queue register still
              // leaves, and only then can its answer match
              if (sent_now[slot]) begin
                sent_q[slot] <= 1'b1;
              end
              if (cpl_hit[slot] || expired[slot]) begin
                state_q[slot] <= SLOT_FREE;
                sent_q[slot]  <= 1'b0;
              end
            end
            default: state_q[slot] <= SLOT_FREE;
          endcase

          // An answer not yet installed is dropped when an invalidation of its function
          // arrives or the function is reset
          if ((state_q[slot] == SLOT_PENDING || state_q[slot] == SLOT_ANSWERED) &&
              (((sent_q[slot] || sent_now[slot]) && cross_i && cross_func_i == func_q[slot]) ||
               in_reset)) begin
            crossed_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (alloc_i && alloc_slot_i == SlotW'(slot) && state_q[slot] == SLOT_FREE) begin
        func_q[slot] <= alloc_func_i;
        page_q[slot] <= alloc_page_i;
        code_q[slot] <= cto_code_i[alloc_func_i];
      end
      if (cpl_hit[slot] && state_q[slot] == SLOT_PENDING) begin
        size_q[slot] <= SIZE_W'(cpl_result_q.size_log2 - 6'(MIN_PAGE_LOG2));
        data_q[slot].page <= cpl_result_q.page;
        data_q[slot].read_ok <= cpl_result_q.read_ok;
        data_q[slot].write_ok <= cpl_result_q.write_ok;
      end
    end
  end

  // Slots held per function
  //
  // A freed slot stays counted against its function until its count is given back, one
  // slot a cycle, and only then can it be taken again. A function reset can free many
  // slots in one cycle, and this keeps each counter to one increment and one decrement.
  logic [SLOTS-1:0] counted_q;
  logic [HeldW-1:0] held_q[NUM_FUNCTIONS];
  logic [SLOTS-1:0] to_uncount;
  logic [SlotW-1:0] uncount_slot;
  logic uncount;

  always_comb begin
    uncount_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      to_uncount[slot] = counted_q[slot] && (state_q[slot] == SLOT_FREE);
    end
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (to_uncount[slot]) uncount_slot = SlotW'(slot);
    end
  end

  assign uncount = (to_uncount != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
      for (int func = 0; func < NUM_FUNCTIONS; func++) begin
        held_q[func] <= '0;
      end
    end else if (link_down_i) begin
      counted_q <= '0;
      for (int func = 0; func < NUM_FUNCTIONS; func++) begin
        held_q[func] <= '0;
      end
    end else begin
      if (uncount) counted_q[uncount_slot] <= 1'b0;
      if (alloc_i) counted_q[alloc_slot_i] <= 1'b1;
      for (int func = 0; func < NUM_FUNCTIONS; func++) begin
        held_q[func] <= held_q[func] + HeldW'(alloc_i && alloc_func_i == FUNC_W'(func)) -
            HeldW'(uncount && func_q[uncount_slot] == FUNC_W'(func));
      end
    end
  end

  always_comb begin
    capped_o = '0;
    for (int func = 0; func < NUM_FUNCTIONS; func++) begin
      capped_o[func] = (int'(held_q[func]) >= SLOTS_PER_FUNCTION);
    end
  end

  // Outputs for the pipeline
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_o[slot] = (state_q[slot] == SLOT_FREE) && !counted_q[slot] && !queued_q[slot];
      mergeable_o[slot] = (state_q[slot] == SLOT_PENDING || state_q[slot] == SLOT_ANSWERED) &&
          !crossed_q[slot];
      slot_func_o[slot] = func_q[slot];
      slot_page_o[slot] = page_q[slot];
      slot_data_o[slot] = data_q[slot];
    end
  end

  assign crossed_o = crossed_q;

  // Unexpected, malformed and failed completions are logged here, timeouts by the pipeline.
  // A malformed completion still fails the request it answers, so its waiters need not
  // wait for the timeout, and it is logged once, as malformed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid <= cpl_valid_q && (cpl_malformed || !cpl_match ||
          (cpl_failed && state_q[cpl_slot] == SLOT_PENDING && !crossed_q[cpl_slot]));
      err_o.func_known <= 1'b1;
      err_o.func <= req_function(cpl_hdr_q.req_id);
      err_o.code <= cpl_malformed ? ERR_MALFORMED :
          cpl_match ? ERR_TRANS_FAULT : ERR_UNEXPECTED_CPL;
      err_o.hdr <= cpl_hdr_q;
    end
  end

  // Checks
  `FDL_ASSERT(AllocFree, alloc_i |-> state_q[alloc_slot_i] == SLOT_FREE && !counted_q[alloc_slot_i])
  `FDL_ASSERT(AllocUnderCap, alloc_i |-> !capped_o[alloc_func_i])
  `FDL_ASSERT(ReleaseAnswered, release_i |-> state_q[release_slot_i] == SLOT_ANSWERED)
  `FDL_ASSERT(TakeAnswered, answer_take_i |-> answer_valid_o)
  `FDL_ASSERT(TakeRequest, req_take_i |-> req_valid_o)
  `FDL_ASSERT(SentOnlyWhenHeld, sent_q[0] |-> state_q[0] != SLOT_FREE)
  `FDL_ASSERT(SentAfterLoad, req_sent_i |-> loaded_q[req_sent_slot_i] || link_down_i)
  `FDL_ASSERT(SentFromRegister, req_sent_i |-> queued_q[req_sent_slot_i] || link_down_i)
  `FDL_ASSERT(SentHeld, req_sent_i |-> req_held_i)
  `FDL_ASSERT(SentUnderLimit,
              req_sent_i |-> !waiting_some[req_held_func_i] || int'(waiting_total_q) < QUEUED_LIMIT)
  `FDL_ASSERT(DoneCounted, req_done_i |-> waiting_some[req_done_func_i] && waiting_total_q != '0)
  `FDL_ASSERT(LimitBelowCap, QUEUED_LIMIT < QUEUED_REQUEST_CAP)
  `FDL_ASSERT(WaitingWithinCap, int'(waiting_total_q) + int'(req_held_i) <= QUEUED_REQUEST_CAP)
  `FDL_ASSERT(HeldHasRoom, req_held_i |-> int'(waiting_total_q) < QUEUED_REQUEST_CAP)
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_check
    `FDL_ASSERT(TimerStopsAtLimit, timer_q[slot] != '1)
  end
  `FDL_ASSERT_KNOWN(CompletionKnown, cpl_valid_q)

`ifndef SYNTHESIS
  // A request is never taken while its function's stall bit of the cycle before is set
  fdl_pkg::func_vec_t stall_seen_q;
  logic [SLOTS-1:0] stalled_unsent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_seen_q <= '0;
    end else begin
      stall_seen_q <= stall_i;
    end
  end

  `FDL_ASSERT(StalledNotTaken, req_take_i |-> !stall_seen_q[func_q[send_slot]])

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      stalled_unsent[slot] = (state_q[slot] == SLOT_PENDING) && !loaded_q[slot] &&
          stalled_q[slot];
    end
  end

  `FDL_COVER(StalledSlotPassed, stalled_unsent != '0 && req_take_i)
  `FDL_COVER(StalledSlotExpired, (stalled_unsent & expired) != '0)
  `FDL_COVER(QueuedSlotExpired, (queued_q & expired) != '0)

  // The crowded bits equal the rule on the counts of their own cycle, except in the cycle
  // after a link down withdrew the request in the register, when they keep counting it
  logic [SLOTS-1:0] unsent;
  logic [SLOTS-1:0] crowded_now;
  int waiting_sum;

  always_comb begin
    waiting_sum = 0;
    for (int func = 0; func < NUM_FUNCTIONS; func++) begin
      waiting_sum += int'(waiting_q[func]);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      unsent[slot] = (state_q[slot] == SLOT_PENDING) && !loaded_q[slot];
      crowded_now[slot] = ((waiting_some[func_q[slot]] ||
                            (req_held_i && req_held_func_i == func_q[slot])) &&
                           int'(waiting_total_q) + int'(req_held_i) >= QUEUED_LIMIT) ||
          int'(waiting_total_q) + int'(req_held_i) >= QUEUED_REQUEST_CAP;
    end
  end

  `FDL_ASSERT(WaitingTotal, waiting_sum == int'(waiting_total_q))
  `FDL_ASSERT(CrowdedExact, !link_down_i |-> (crowded_q & unsent) == (crowded_now & unsent))
  `FDL_COVER(CrowdedSlotPassed, (crowded_q & unsent & ~stalled_q) != '0 && req_take_i)
  `FDL_COVER(
      PortFullPassed,
      (unsent & ~stalled_q) != '0 && int'(waiting_total_q) + int'(req_held_i) >= QUEUED_REQUEST_CAP)

  // Each counter equals the slots counted against its function
  logic [HeldW-1:0] counted_slots[NUM_FUNCTIONS];

  always_comb begin
    for (int func = 0; func < NUM_FUNCTIONS; func++) begin
      counted_slots[func] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (counted_q[slot] && func_q[slot] == FUNC_W'(func)) counted_slots[func] += 1'b1;
      end
    end
  end

  for (genvar func = 0; func < NUM_FUNCTIONS; func++) begin : gen_held_check
    `FDL_ASSERT(HeldCount, held_q[func] == counted_slots[func])
    `FDL_ASSERT(HeldWithinCap, int'(held_q[func]) <= SLOTS_PER_FUNCTION)
  end
`endif

endmodule
