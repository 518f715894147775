// Last stage of the translation cache pipeline: results, misses and answered slots
//
// A lookup that hits gives its result to its port, checked against the page's
// permissions and the function state. A miss joins a slot that already waits for
// its page, takes a free slot while its function is below its cap, or waits for a
// slot, and its waiter is updated to match. An answered slot wakes or fails its
// waiters, and faults, disabled lookups and timeouts are logged.

`include "fdl_assert.svh"

module fdl_atc_result
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
#(
    parameter  int unsigned SLOTS   = NUM_SLOTS,
    parameter  int unsigned IDS     = 1 << ATC_ID_W,
    localparam int unsigned SlotW   = $clog2(SLOTS),
    localparam int unsigned IdW     = $clog2(IDS),
    localparam int unsigned WaiterW = $clog2(NUM_PORTS * IDS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation in stage 4
    input logic                   s4_valid_i,
    input atc_item_t              s4_i,
    input logic                   hit_i,
    input logic      [SIZE_W-1:0] size_i,
    input logic      [ SLOTS-1:0] match_i,
    input logic                   same_as_ahead_i,
    input atc_data_t              data_i,

    // Function state and link down, registered on the way into the cache
    input func_vec_t ats_enable_i,
    input func_vec_t func_in_reset_i,
    input logic      link_down_i,

    // Request slots
    input  logic      [SLOTS-1:0] slot_free_i,
    input  logic      [SLOTS-1:0] slot_mergeable_i,
    input  func_vec_t             slot_capped_i,
    output logic                  alloc_o,
    output logic      [SlotW-1:0] alloc_slot_o,

    // Waiter update
    output logic                            waiter_update_o,
    output logic              [WaiterW-1:0] waiter_index_o,
    output atc_waiter_state_e               waiter_state_o,
    output logic              [  SlotW-1:0] waiter_slot_o,
    output logic                            waiter_create_o,
    output logic                            resolve_o,
    output logic                            resolve_fail_o,

    output logic lookup_done_o,
    output logic ok_o,

    output logic     result_valid_o[NUM_PORTS],
    output atc_rsp_t result_o      [NUM_PORTS],

    output err_event_t err_o
);

  logic blocked;
  logic lookup;
  logic allowed;
  logic ok;
  logic fault;
  logic disabled;
  logic disabled_fail;
  logic capped;
  logic miss;
  logic [SLOTS-1:0] merge_with;
  logic [SlotW-1:0] merge_slot;
  logic [SlotW-1:0] free_slot;
  logic alloc;
  logic alloc_q;
  logic [SlotW-1:0] alloc_slot_q;
  logic [PAGE_W-1:0] keep;
  logic result;
  logic resolve;

  function automatic logic is_slot_item(atc_item_e kind);
    return kind == ITEM_FILL || kind == ITEM_RESOLVE;
  endfunction

  assign blocked = link_down_i || func_in_reset_i[s4_i.func] || !ats_enable_i[s4_i.func];
  assign lookup = s4_valid_i && (s4_i.kind == ITEM_LOOKUP);
  assign allowed = s4_i.write ? data_i.write_ok : data_i.read_ok;
  assign ok = lookup && !blocked && hit_i && allowed;
  assign fault = lookup && !blocked && hit_i && !allowed;
  assign disabled = lookup && !link_down_i && !func_in_reset_i[s4_i.func] &&
      !ats_enable_i[s4_i.func];
  assign miss = lookup && !blocked && !hit_i;
  assign capped = slot_capped_i[s4_i.func];
  assign result = (lookup && !miss) || (s4_valid_i && s4_i.kind == ITEM_FAIL);
  assign keep = atc_keep_mask(size_i);

  logic unused_item;
  assign unused_item = ^{s4_i.set, s4_i.size};

  always_comb begin
    merge_with = match_i;
    if (same_as_ahead_i && alloc_q) merge_with[alloc_slot_q] = 1'b1;
    merge_with = merge_with & slot_mergeable_i;
    merge_slot = '0;
    free_slot  = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (merge_with[slot]) merge_slot = SLOT_W'(slot);
      if (slot_free_i[slot]) free_slot = SLOT_W'(slot);
    end
  end

  assign alloc = miss && (merge_with == '0) && (slot_free_i != '0) && !capped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_slot_q <= '0;
    end else begin
      alloc_q <= alloc;
      alloc_slot_q <= free_slot;
    end
  end

  assign alloc_o = alloc;
  assign alloc_slot_o = free_slot;
  assign lookup_done_o = result;
  assign ok_o = ok;

  // Waiter updates
  assign waiter_index_o = {s4_i.port, s4_i.id[IdW-1:0]};
  assign waiter_create_o = miss && !s4_i.from_waiter;
  assign waiter_update_o = miss || (result && s4_i.from_waiter);
  assign waiter_state_o = !miss ? WAITER_IDLE :
      ((merge_with != '0) || ((slot_free_i != '0) && !capped)) ? WAITER_WAIT : WAITER_NOSLOT;
  assign waiter_slot_o = (merge_with != '0) ? merge_slot : free_slot;

  // Answered slots wake or fail their waiters and free the slot
  assign resolve = s4_valid_i && is_slot_item(s4_i.kind);
  assign resolve_o = resolve;
  assign resolve_fail_o = (s4_i.kind == ITEM_RESOLVE) &&
      (s4_i.outcome == OUTCOME_FAIL || s4_i.outcome == OUTCOME_TIMEOUT);

  // Results
  logic result_valid_q[NUM_PORTS];
  atc_rsp_t result_q[NUM_PORTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        result_valid_q[port] <= 1'b0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        result_valid_q[port] <= result && (s4_i.port == 1'(port));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (result && (s4_i.port == 1'(port))) begin
        result_q[port].id <= s4_i.id;
        result_q[port].ok <= ok;
        result_q[port].page <= (data_i.page & keep) | (s4_i.page & ~keep);
        result_q[port].epoch <= s4_i.epoch;
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // Permission faults, lookups ended by a cleared enable bit and timeouts, with the
  // translation request as the logged header. A waiter failed by the enable bit is logged
  // when it leaves stage 4, unless a reset or link down has begun since.
  tlp_hdr_t   fault_hdr;
  info_mem_t  fault_info;
  err_event_t error_event;

  always_comb begin
    fault_info = '0;
    fault_info.addr_dw = {s4_i.page, 10'd0};
    fault_hdr = '0;
    fault_hdr.tlp_type = TLP_TRANS_REQ;
    fault_hdr.len_dw = LEN_W'(2);
    fault_hdr.req_id = 16'(s4_i.func);
    fault_hdr.tag = resolve ? (ATS_TAG_BASE | TAG_W'(s4_i.slot)) : '0;
    fault_hdr.info = 64'(fault_info);
  end

  assign disabled_fail = s4_valid_i && (s4_i.kind == ITEM_FAIL) && s4_i.disabled &&
      !link_down_i && !func_in_reset_i[s4_i.func];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_event <= '0;
    end else begin
      error_event.valid <= fault || disabled || disabled_fail ||
          (resolve && s4_i.kind == ITEM_RESOLVE && s4_i.outcome == OUTCOME_TIMEOUT);
      error_event.func_known <= 1'b1;
      error_event.func <= s4_i.func;
      error_event.code <= (fault || disabled || disabled_fail) ? ERR_TRANS_FAULT : ERR_CPL_TIMEOUT;
      error_event.hdr <= fault_hdr;
    end
  end

  assign err_o = error_event;

  `FDL_ASSERT(OneResultPerCycle, !(result_valid_o[0] && result_valid_o[1]))
  `FDL_ASSERT(DisabledNotOk, disabled |-> result && !ok)

  // A lookup that arrives late, after its function's waiting lookups were failed, finds the
  // function in reset or, once the reset has ended, with its enable cleared
  `FDL_ASSERT(SlotOnlyForLiveFunction,
              alloc |-> !link_down_i && !func_in_reset_i[s4_i.func] && ats_enable_i[s4_i.func])

endmodule
