// Receive dispatch: hands the beats of the posted and non-posted engines to
// their consumers. It assigns retirement slots to posted TLPs, drops
// non-posted requests that were held across a link down, shares the message
// port between both sides, and reports credits, function counts and errors as
// each TLP leaves. A non-posted request that the engine held for its
// completion share goes to the held lists with the staleness found here, and
// leaves nothing.
//
// A TLP queued before a reset of its function began is handled as the reset
// requires whenever it reaches the head, even after the reset has ended: a
// memory write is dropped, a memory read or configuration request is
// answered UR, unless it is already offered to its consumer. Such a TLP does
// not keep its function busy, so a reset never waits for the queue ahead of
// it. It is logged only while the reset lasts.

`include "fdl_assert.svh"

module fdl_rx_dispatch #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    // Engine beats, posted side first
    input  logic                 [1:0] item_valid_i,
    input  fdl_rx_pkg::rx_item_t [1:0] item_i,
    output logic                 [1:0] item_pop_o,

    // Pops known before the reset and link-down checks, never more than
    // item_pop_o, for the engines' room
    output logic [1:0] item_early_pop_o,

    // Whether each head TLP was queued before a reset of its function began
    input logic [1:0] item_stale_i,

    // Arrivals, one per lane
    input logic [1:0]                      np_arrive_i,
    input logic [1:0]                      np_arrive_vc_i,
    input logic [1:0]                      inv_arrive_i,
    input logic [1:0]                      arrive_known_i,
    input logic [1:0][fdl_pkg::FUNC_W-1:0] arrive_func_i,

    // Records written into the header store, one per lane
    input logic [1:0]                      queued_known_i,
    input logic [1:0][fdl_pkg::FUNC_W-1:0] queued_func_i,

    // Held request back in its VC's non-posted queue, as an arrival
    input logic back_i,
    input logic back_vc_i,

    // Held request to the held lists, with the units that it needs to come back
    output logic                             append_o,
    output logic                             append_down_o,
    output logic                             append_reset_o,
    output logic [fdl_rx_pkg::RX_SLOT_W-1:0] append_slot_o,
    output logic [      fdl_pkg::FUNC_W-1:0] append_func_o,
    output logic                             append_vc_o,
    output logic [                      1:0] append_units_o,

    // Share units of a request dropped here
    output logic                       drop_back_o,
    output logic [fdl_pkg::FUNC_W-1:0] drop_back_func_o,
    output logic [                1:0] drop_back_units_o,

    input logic [NUM_FUNCTIONS-1:0] func_in_reset_i,
    input logic                     link_down_i,

    output fdl_pkg::credit_free_t credit_free_o[2],

    output logic              cfg_valid_o,
    output fdl_pkg::rx_beat_t cfg_o,
    input  logic              cfg_ready_i,

    output logic              msg_valid_o,
    output fdl_pkg::rx_beat_t msg_o,
    input  logic              msg_ready_i,

    output logic                                     misc_valid_o,
    output fdl_pkg::txq_desc_t                       misc_desc_o,
    output logic               [fdl_pkg::LINE_W-1:0] misc_line_o,
    input  logic                                     misc_ready_i,

    output logic                     mgr_wr_valid_o,
    output fdl_rx_pkg::mgr_wr_beat_t mgr_wr_o,
    input  logic                     mgr_wr_ready_i,
    output logic                     mgr_rd_valid_o,
    output fdl_rx_pkg::mgr_rd_req_t  mgr_rd_o,
    input  logic                     mgr_rd_ready_i,
    input  fdl_rx_pkg::mgr_retire_t  mgr_retire_i,

    output logic [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_o,

    output fdl_pkg::err_event_t                     err_o,
    output logic                [NUM_FUNCTIONS-1:0] func_busy_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  // Headers in the store plus the four that the input pipeline can hold
  localparam int unsigned BusyCountW = $clog2(RX_HDR_CREDITS + 5);
  localparam int unsigned LiveCountW = $clog2(RX_HDR_CREDITS + 8);
  // TLPs between the input and their header write: the lane FIFOs, the
  // allocation and the write
  localparam int unsigned QueuingCountW = 4;
  localparam int unsigned SidePosted = 0;
  localparam int unsigned SideNonPosted = 1;

  // UR completion of a configuration request, as the function manager makes
  // it for a function in reset. The request header is read in part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_hdr_t cfg_ur_header(tlp_hdr_t req);
    tlp_hdr_t  cpl;
    info_cpl_t info;
    info_cfg_t cfg;
    cfg             = info_cfg_t'(req.info);
    info            = '0;
    info.status     = CPL_UR;
    info.completer  = cfg.target;
    info.byte_count = 13'd4;
    cpl             = '0;
    cpl.tlp_type    = TLP_CPL;
    cpl.vc          = req.vc;
    cpl.gen         = req.gen;
    cpl.req_id      = req.req_id;
    cpl.tag         = req.tag;
    cpl.info        = 64'(info);
    return cpl;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] item_valid;
  rx_item_t [1:0] item;
  logic [1:0] item_pop;

  assign item_valid = item_valid_i;
  assign item = item_i;
  assign item_pop_o = item_pop;

  // ---------------------------------------------------------------------------
  // Posted side: AXI writes, messages, invalidations and drops

  rx_item_t p_item;
  logic p_valid;
  logic p_vc;
  logic [NUM_VCS-1:0] retire_full;
  logic [NUM_VCS-1:0][RETIRE_W-1:0] retire_tail;
  logic p_msg_req;
  logic p_consumed;
  logic p_stale;
  logic p_in_reset;
  logic p_presented_q;
  logic p_drop_q;
  logic p_cut;
  logic p_inv_stale;
  logic p_msg_held_q;
  logic [NUM_VCS-1:0][LiveCountW-1:0] inv_live_q, inv_live_d;
  logic [NUM_VCS-1:0][LiveCountW-1:0] inv_stale_q, inv_stale_d;
  logic [NUM_VCS-1:0] inv_stale_any_q;
  logic p_dropped;
  logic p_log;
  rx_route_e p_route;

  assign p_item = item[SidePosted];

  // A posted TLP is never held or counted in a share
  logic unused_posted_fields;
  assign unused_posted_fields = ^{p_item.slot, p_item.marks, p_item.counted};
  assign p_vc = p_item.rec.hdr.vc;
  assign p_valid = item_valid[SidePosted] && (!p_item.sop || !retire_full[p_vc]);

  // A write of a reset is dropped here unless the AXI manager already has its
  // first beat on offer, in which case the manager drops it. The rest of a
  // write dropped here follows it.
  assign p_stale = item_stale_i[SidePosted];
  assign p_in_reset = p_item.rec.func_known && func_in_reset_i[p_item.rec.func];
  assign p_cut = p_item.sop && ((p_stale && p_item.route == ROUTE_AXI_WR && !p_presented_q)
      || p_inv_stale);
  assign p_dropped = p_item.sop ? p_cut : p_drop_q;
  assign p_route = p_dropped ? ROUTE_DROP : p_item.route;
  assign p_log = (p_item.log_err || p_dropped) && (!p_stale || p_in_reset) && !p_inv_stale;

  // An invalidation request or completion that was in the buffer at link down
  // belongs to the old session, so it is dropped without a log. A message
  // already offered to the message port stays offered.
  assign p_inv_stale = p_item.sop && is_inv_msg(
      p_item.rec.hdr.tlp_type
  ) && !p_msg_held_q && (link_down_i || inv_stale_any_q[p_vc]);

  always_comb begin
    inv_live_d  = inv_live_q;
    inv_stale_d = inv_stale_q;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (inv_arrive_i[lane]) begin
        inv_live_d[np_arrive_vc_i[lane]] = inv_live_d[np_arrive_vc_i[lane]] + 1'b1;
      end
    end
    if (item_pop[SidePosted] && p_item.sop && is_inv_msg(p_item.rec.hdr.tlp_type)) begin
      inv_live_d[p_vc] = inv_live_d[p_vc] - 1'b1;
      if (inv_stale_any_q[p_vc]) begin
        inv_stale_d[p_vc] = inv_stale_q[p_vc] - 1'b1;
      end
    end
    if (link_down_i) begin
      inv_stale_d = inv_live_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_live_q      <= '0;
      inv_stale_q     <= '0;
      inv_stale_any_q <= '0;
      p_msg_held_q    <= 1'b0;
    end else begin
      inv_live_q   <= inv_live_d;
      inv_stale_q  <= inv_stale_d;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        inv_stale_any_q[v] <= inv_stale_d[v] != '0;
      end
      p_msg_held_q <= p_msg_req && !item_pop[SidePosted];
    end
  end

  // The same as p_route == ROUTE_AXI_WR, with the reset lookup last
  assign mgr_wr_valid_o = p_valid && p_item.route == ROUTE_AXI_WR
      && (p_item.sop ? !p_inv_stale : !p_drop_q)
      && !(p_item.sop && !p_presented_q && p_stale);
  assign mgr_wr_o.hdr = p_item.rec.hdr;
  assign mgr_wr_o.func = p_item.rec.func;
  assign mgr_wr_o.retire_slot = retire_tail[p_vc];
  assign mgr_wr_o.data = p_item.data;
  assign mgr_wr_o.sop = p_item.sop;
  assign mgr_wr_o.eop = p_item.eop;

  // Only an invalidation message is dropped on the posted side's message path,
  // so the reset lookup of a write stays off the message grant
  assign p_msg_req = p_valid && p_item.sop && p_item.route == ROUTE_MSG && !p_inv_stale;

  logic msg_from_np;
  logic np_msg_req;

  always_comb begin
    p_consumed = 1'b0;
    unique case (p_route)
      ROUTE_AXI_WR: p_consumed = mgr_wr_ready_i;
      ROUTE_MSG: p_consumed = !p_item.sop || (msg_ready_i && !msg_from_np);
      default: p_consumed = 1'b1;
    endcase
  end

  assign item_pop[SidePosted] = p_valid && p_consumed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_presented_q <= 1'b0;
      p_drop_q      <= 1'b0;
    end else begin
      p_presented_q <= mgr_wr_valid_o && p_item.sop && !mgr_wr_ready_i;
      if (item_pop[SidePosted]) begin
        p_drop_q <= p_dropped && !p_item.eop;
      end
    end
  end

  fdl_rx_retire u_retire (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .append_i     (item_pop[SidePosted] && p_item.sop),
      .append_vc_i  (p_vc),
      .append_done_i(p_route != ROUTE_AXI_WR),
      .tail_slot_o  (retire_tail),
      .full_o       (retire_full),
      .finish_i     (mgr_retire_i),
      .p_retired_o  (p_retired_o)
  );

  // ---------------------------------------------------------------------------
  // Non-posted side: AXI reads, configuration, messages, UR and stale drops

  rx_item_t np_item;
  logic np_vc;
  logic np_hold;
  logic np_held_down;
  logic np_stale;
  logic np_presented_q;
  rx_route_e np_route;
  logic np_valid;
  logic np_consumed;
  logic np_err_room;
  logic np_reset_stale;
  logic np_in_reset;
  logic np_cut;
  logic np_cut_q;
  logic np_log;
  logic np_log_q;
  logic [NUM_VCS-1:0][LiveCountW-1:0] np_live_q, np_live_d;
  logic [NUM_VCS-1:0][LiveCountW-1:0] np_stale_q, np_stale_d;
  logic [NUM_VCS-1:0] np_stale_any_q;
  logic np_drop;
  logic [3:0] np_cut_by;
  logic [3:0] np_log_by;
  logic [3:0] np_valid_by;

  assign np_item = item[SideNonPosted];
  assign np_vc = np_item.rec.hdr.vc;

  // A request that was in the buffer at link down is never answered. Once an
  // item is offered to a consumer it stays offered, so the check is skipped.
  // A request that came back from the held lists carries its own mark of a
  // link down that met it there, and is counted in its VC again from then on.
  assign np_hold = np_item.route == ROUTE_HOLD;
  assign np_held_down = np_item.marks.held && np_item.marks.down;
  assign np_stale = !np_presented_q && (link_down_i || np_stale_any_q[np_vc] || np_held_down);
  assign np_drop = np_stale && np_item.sop && !np_hold;

  // A read of a reset, or a configuration request of a reset that has ended,
  // is answered UR here. During the reset the function manager answers
  // configuration requests itself. Both decisions are kept while offered.
  // The record number of a request that came back was given anew, so a reset
  // that began while it was held is in its mark instead.
  assign np_reset_stale = item_stale_i[SideNonPosted]
      || (np_item.marks.held && np_item.marks.reset);
  assign np_in_reset = np_item.rec.func_known && func_in_reset_i[np_item.rec.func];

  // The two reset lookups are the latest inputs, so each decision is worked
  // out for all four of their values and the lookups only select
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      logic reset_stale;
      logic in_reset;
      reset_stale = 1'(k >> 1);
      in_reset = 1'(k);
      np_cut_by[k] = np_presented_q ? np_cut_q : np_item.sop && reset_stale
          && (np_item.route == ROUTE_AXI_RD || (np_item.route == ROUTE_CFG && !in_reset));
      np_log_by[k] = np_presented_q ? np_log_q
          : (np_item.log_err || np_cut_by[k]) && (!reset_stale || in_reset);
      np_valid_by[k] = item_valid[SideNonPosted] && (!np_log_by[k] || np_err_room);
    end
  end

  assign np_cut = np_cut_by[{np_reset_stale, np_in_reset}];
  assign np_log = np_log_by[{np_reset_stale, np_in_reset}];
  assign np_valid = item_valid[SideNonPosted] && np_valid_by[{np_reset_stale, np_in_reset}];
  assign np_route = np_drop ? ROUTE_DROP : (np_cut ? ROUTE_UR : np_item.route);

  // Consumer valids, each selected by the lookups from its own four values.
  // The item's valid gates them in front as well, because the lookups of an
  // empty head can be unknown in simulation and a select by them stays so.
  logic [3:0] rd_valid_by;
  logic [3:0] cfg_valid_by;
  logic [3:0] ur_valid_by;

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      rd_valid_by[k] = np_valid_by[k] && np_item.sop && !np_cut_by[k]
          && np_item.route == ROUTE_AXI_RD;
      cfg_valid_by[k] = np_valid_by[k] && np_item.sop && !np_cut_by[k]
          && np_item.route == ROUTE_CFG;
      ur_valid_by[k] = np_valid_by[k] && np_item.sop
          && (np_cut_by[k] || np_item.route == ROUTE_UR);
    end
  end

  assign mgr_rd_valid_o = item_valid[SideNonPosted] && rd_valid_by[{np_reset_stale, np_in_reset}]
      && !np_drop;
  assign mgr_rd_o.hdr = np_item.rec.hdr;
  assign mgr_rd_o.func = np_item.rec.func;
  assign mgr_rd_o.ticket = np_item.rec.ticket;
  assign mgr_rd_o.unit_count = np_item.rec.unit_count;

  assign cfg_valid_o = item_valid[SideNonPosted] && cfg_valid_by[{np_reset_stale, np_in_reset}]
      && !np_drop;
  assign cfg_o.hdr = np_item.rec.hdr;
  assign cfg_o.data = np_item.data;
  assign cfg_o.data_valid = np_item.data_valid;
  assign cfg_o.sop = 1'b1;
  assign cfg_o.eop = 1'b1;

  assign misc_valid_o = item_valid[SideNonPosted] && ur_valid_by[{np_reset_stale, np_in_reset}]
      && !np_drop;
  assign misc_desc_o.xlat = '0;
  assign misc_desc_o.func = np_item.rec.func_known ? np_item.rec.func : '0;
  assign misc_desc_o.hdr = (np_item.route == ROUTE_CFG) ? cfg_ur_header(
      np_item.rec.hdr
  ) : cpl_header(
      np_item.rec.hdr, np_item.rec.func_known ? np_item.rec.func : '0, CPL_UR, 1'b0
  );
  assign misc_line_o = '0;

  // A non-posted message is never logged or answered UR, so its request is
  // written without the log and reset decisions, which keeps the reset
  // lookups off the posted side's message grant
  assign np_msg_req = item_valid[SideNonPosted] && np_item.sop && np_item.route == ROUTE_MSG
      && !np_stale;

  always_comb begin
    np_consumed = 1'b1;
    if (np_item.sop) begin
      unique case (np_route)
        ROUTE_AXI_RD: np_consumed = mgr_rd_ready_i;
        ROUTE_CFG: np_consumed = cfg_ready_i;
        ROUTE_UR: np_consumed = misc_ready_i;
        ROUTE_MSG: np_consumed = msg_ready_i && msg_from_np;
        default: np_consumed = 1'b1;
      endcase
    end
  end

  assign item_pop[SideNonPosted] = np_valid && np_consumed;

  // Early pops. A beat of the engines' output queues that leaves in this
  // cycle frees its place for the engine at once, but the whole pop decision,
  // with its reset and link-down lookups, is too late for that. These take
  // the consumer's ready for every route that the checks may still choose, so
  // they never claim a pop that does not happen, and only miss one when a
  // ready of another route is low.
  logic p_early;
  logic np_early;

  always_comb begin
    unique case (p_item.route)
      ROUTE_AXI_WR: p_early = mgr_wr_ready_i;
      ROUTE_MSG: p_early = !p_item.sop || (msg_ready_i && !msg_from_np);
      default: p_early = 1'b1;
    endcase
    np_early = 1'b1;
    if (np_item.sop) begin
      unique case (np_item.route)
        ROUTE_AXI_RD: np_early = mgr_rd_ready_i && misc_ready_i;
        ROUTE_CFG: np_early = cfg_ready_i && misc_ready_i;
        ROUTE_UR: np_early = misc_ready_i;
        ROUTE_MSG: np_early = msg_ready_i && msg_from_np;
        default: np_early = 1'b1;
      endcase
    end
  end

  assign item_early_pop_o[SidePosted] = p_valid && p_early;
  assign item_early_pop_o[SideNonPosted] = item_valid[SideNonPosted] && np_err_room && np_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_presented_q <= 1'b0;
      np_cut_q       <= 1'b0;
      np_log_q       <= 1'b0;
    end else begin
      np_presented_q <= np_valid && np_item.sop && np_route != ROUTE_DROP
          && !item_pop[SideNonPosted];
      np_cut_q <= np_cut;
      np_log_q <= np_log;
    end
  end

  // Held requests go to their lists, and one that a link down met there or
  // on its way comes straight back to be dropped. It frees nothing.
  assign append_o = item_pop[SideNonPosted] && np_hold;
  assign append_down_o = np_stale;
  assign append_reset_o = np_reset_stale;
  assign append_slot_o = np_item.slot;
  assign append_func_o = share_func(np_item.rec);
  assign append_vc_o = np_vc;
  assign append_units_o = np_item.rec.unit_count;

  // A counted request dropped here never gets its completion
  assign drop_back_o = item_pop[SideNonPosted] && np_item.sop && np_item.counted
      && np_route == ROUTE_DROP;
  assign drop_back_func_o = share_func(np_item.rec);
  assign drop_back_units_o = np_item.rec.unit_count;

  // Non-posted requests queued in the unit, and the oldest of them that are
  // stale. A held request leaves its VC's count and joins it again when it
  // comes back.
  always_comb begin
    np_live_d  = np_live_q;
    np_stale_d = np_stale_q;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (np_arrive_i[lane]) begin
        np_live_d[np_arrive_vc_i[lane]] = np_live_d[np_arrive_vc_i[lane]] + 1'b1;
      end
    end
    if (back_i) begin
      np_live_d[back_vc_i] = np_live_d[back_vc_i] + 1'b1;
    end
    if (item_pop[SideNonPosted] && np_item.sop) begin
      np_live_d[np_vc] = np_live_d[np_vc] - 1'b1;
      if (np_stale_any_q[np_vc]) begin
        np_stale_d[np_vc] = np_stale_q[np_vc] - 1'b1;
      end
    end
    if (link_down_i) begin
      np_stale_d = np_live_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_live_q      <= '0;
      np_stale_q     <= '0;
      np_stale_any_q <= '0;
    end else begin
      np_live_q  <= np_live_d;
      np_stale_q <= np_stale_d;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        np_stale_any_q[v] <= np_stale_d[v] != '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Message port, shared by both sides

  logic msg_hold_q;
  logic msg_hold_np_q;
  logic msg_rr_q;

  always_comb begin
    if (msg_hold_q) begin
      msg_from_np = msg_hold_np_q;
    end else if (p_msg_req && np_msg_req) begin
      msg_from_np = msg_rr_q;
    end else begin
      msg_from_np = np_msg_req;
    end
  end

  assign msg_valid_o = msg_from_np ? np_msg_req : p_msg_req;
  assign msg_o.hdr = msg_from_np ? np_item.rec.hdr : p_item.rec.hdr;
  assign msg_o.data = msg_from_np ? np_item.data : p_item.data;
  assign msg_o.data_valid = msg_from_np ? np_item.data_valid : p_item.data_valid;
  assign msg_o.sop = 1'b1;
  assign msg_o.eop = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_hold_q    <= 1'b0;
      msg_hold_np_q <= 1'b0;
      msg_rr_q      <= 1'b0;
    end else begin
      msg_hold_q    <= msg_valid_o && !msg_ready_i;
      msg_hold_np_q <= msg_from_np;
      if (msg_valid_o && msg_ready_i) begin
        msg_rr_q <= !msg_from_np;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Departures: credits, function counts and errors

  logic [1:0] leave;
  logic [1:0] leave_known;
  logic [1:0][FUNC_W-1:0] leave_func;
  logic [1:0] leave_known_q;
  logic [1:0][FUNC_W-1:0] leave_func_q;
  err_event_t p_err, np_err, np_err_head;
  logic np_err_valid;
  logic np_err_push;
  logic np_err_pop;
  logic [1:0] np_err_count;
  logic np_err_push_q;
  err_event_t np_err_q;
  logic np_err_in_ready;
  logic p_logs;

  assign leave[SidePosted] = item_pop[SidePosted] && p_item.eop;
  assign leave[SideNonPosted] = item_pop[SideNonPosted] && np_item.eop && !np_hold;
  assign leave_known[SidePosted] = p_item.rec.func_known;
  assign leave_known[SideNonPosted] = np_item.rec.func_known;
  assign leave_func[SidePosted] = p_item.rec.func;
  assign leave_func[SideNonPosted] = np_item.rec.func;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_free_o[0] <= '0;
      credit_free_o[1] <= '0;
      leave_known_q <= '0;
      leave_func_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        credit_free_o[s].valid  <= leave[s];
        credit_free_o[s].is_np  <= (s == SideNonPosted);
        credit_free_o[s].vc     <= item[s].rec.hdr.vc;
        credit_free_o[s].shared <= item[s].rec.hdr.sh;
        credit_free_o[s].lines  <= tlp_num_lines(item[s].rec.hdr);
        leave_known_q[s]        <= leave[s] && leave_known[s];
        leave_func_q[s]         <= leave_func[s];
      end
    end
  end

  // TLPs held per function, counted from their arrival at the unit's input.
  // Arrivals are registered to keep the BAR decode of the input off the
  // counters, and a registered arrival shows its function busy until counted.
  // Departures are counted a cycle late, which only holds a function busy longer.
  logic [1:0] arrive_known_q;
  logic [1:0][FUNC_W-1:0] arrive_func_q;
  logic [FUNC_W-1:0] busy_inc_func[2];
  logic [FUNC_W-1:0] busy_dec_func[2];
  logic [NUM_FUNCTIONS-1:0] counted_busy;
  logic [NUM_FUNCTIONS-1:0] arriving_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_known_q <= '0;
      arrive_func_q  <= '0;
    end else begin
      arrive_known_q <= arrive_known_i;
      arrive_func_q  <= arrive_func_i;
    end
  end

  always_comb begin
    arriving_busy = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (arrive_known_q[lane]) begin
        arriving_busy[arrive_func_q[lane]] = 1'b1;
      end
    end
  end

  // A function in reset is busy only while one of its TLPs is between the
  // input and its header write, where it is not yet marked as queued before
  // the reset, or while one of its configuration requests is on offer. Its
  // other TLPs are dropped or answered UR whenever they reach the head.
  logic [NUM_FUNCTIONS-1:0] queuing_busy;
  logic [NUM_FUNCTIONS-1:0] cfg_busy;
  logic [FUNC_W-1:0] queued_func[2];

  assign queued_func[0] = queued_func_i[0];
  assign queued_func[1] = queued_func_i[1];

  fdl_busy_count #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .NUM_INC      (2),
      .NUM_DEC      (2),
      .COUNT_W      (QueuingCountW)
  ) u_queuing (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(arrive_known_q),
      .inc_func_i (busy_inc_func),
      .dec_valid_i(queued_known_i),
      .dec_func_i (queued_func),
      .busy_o     (queuing_busy)
  );

  always_comb begin
    cfg_busy = '0;
    if (cfg_valid_o && np_item.rec.func_known) begin
      cfg_busy[np_item.rec.func] = 1'b1;
    end
  end

  assign func_busy_o = (counted_busy & ~func_in_reset_i) | arriving_busy | queuing_busy | cfg_busy;
  assign busy_inc_func[0] = arrive_func_q[0];
  assign busy_inc_func[1] = arrive_func_q[1];
  assign busy_dec_func[0] = leave_func_q[0];
  assign busy_dec_func[1] = leave_func_q[1];

  fdl_busy_count #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .NUM_INC      (2),
      .NUM_DEC      (2),
      .COUNT_W      (BusyCountW)
  ) u_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(arrive_known_q),
      .inc_func_i (busy_inc_func),
      .dec_valid_i(leave_known_q),
      .dec_func_i (busy_dec_func),
      .busy_o     (counted_busy)
  );

  // Unsupported requests are logged; the posted side has the port first and the
  // non-posted side queues its events.
  always_comb begin
    p_err = '0;
    p_err.valid = 1'b1;
    p_err.func_known = p_item.rec.func_known;
    p_err.func = p_item.rec.func;
    p_err.code = ERR_UNSUPPORTED;
    p_err.hdr = p_item.rec.hdr;
    np_err = p_err;
    np_err.func_known = np_item.rec.func_known;
    np_err.func = np_item.rec.func;
    np_err.hdr = np_item.rec.hdr;
  end

  assign p_logs = leave[SidePosted] && p_log;
  assign np_err_push = leave[SideNonPosted] && np_log && np_route != ROUTE_DROP;
  assign np_err_pop = np_err_valid && !p_logs;

  // A non-posted event is registered before its FIFO, which keeps the reset
  // checks behind the push off the FIFO's write enables. The room counts the
  // registered event, and a third entry keeps one event a cycle moving.
  localparam int unsigned NpErrDepth = 3;

  assign np_err_room = 32'(np_err_count) + 32'(np_err_push_q) < NpErrDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_err_push_q <= 1'b0;
    end else begin
      np_err_push_q <= np_err_push;
    end
  end

  always_ff @(posedge clk_i) begin
    np_err_q <= np_err;
  end

  fdl_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(NpErrDepth)
  ) u_np_err_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (np_err_push_q),
      .in_ready_o (np_err_in_ready),
      .in_data_i  (np_err_q),
      .out_valid_o(np_err_valid),
      .out_ready_i(np_err_pop),
      .out_data_o (np_err_head),
      .count_o    (np_err_count)
  );

  `FDL_ASSERT(NpErrHasRoom, np_err_push_q |-> np_err_in_ready)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else if (p_logs) begin
      err_o <= p_err;
    end else if (np_err_valid) begin
      err_o <= np_err_head;
    end else begin
      err_o.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(WriteHeld, mgr_wr_valid_o && !mgr_wr_ready_i |=> mgr_wr_valid_o && $stable(mgr_wr_o))
  `FDL_ASSERT(ReadHeld, mgr_rd_valid_o && !mgr_rd_ready_i |=> mgr_rd_valid_o && $stable(mgr_rd_o))
  `FDL_ASSERT(CfgHeld, cfg_valid_o && !cfg_ready_i |=> cfg_valid_o && $stable(cfg_o))
  `FDL_ASSERT(MsgHeld, msg_valid_o && !msg_ready_i |=> msg_valid_o && $stable(msg_o))
  `FDL_ASSERT(UrHeld, misc_valid_o && !misc_ready_i |=> misc_valid_o && $stable(misc_desc_o))
  `FDL_ASSERT_KNOWN(FreeKnown, {credit_free_o[0].valid, credit_free_o[1].valid})
  `FDL_ASSERT(CutOnlyFirstBeat, item_valid[SideNonPosted] && np_cut |-> np_item.sop)
  `FDL_ASSERT(NoWriteOfResetOffered,
              mgr_wr_valid_o && mgr_wr_o.sop && !p_presented_q |-> !(p_stale && p_item.sop))
  `FDL_ASSERT(NoReadOfResetOffered, mgr_rd_valid_o && !np_presented_q |-> !np_reset_stale)
  `FDL_ASSERT(QueuedNotBusyInReset,
              (func_busy_o & func_in_reset_i & ~(arriving_busy | queuing_busy | cfg_busy)) == '0)
  `FDL_ASSERT(MessageNotLogged,
              item_valid[SideNonPosted] && np_item.route == ROUTE_MSG |-> !np_item.log_err)
  `FDL_ASSERT(MessageRequestSame, np_msg_req == (np_valid && np_item.sop && np_route == ROUTE_MSG))
  `FDL_ASSERT(PostedMessageRequestSame,
              p_msg_req == (p_valid && p_item.sop && p_route == ROUTE_MSG))
  `FDL_ASSERT(EarlyPopPops, (item_early_pop_o & ~item_pop) == '0)
  `FDL_ASSERT(HoldIsOneBeat, item_valid[SideNonPosted] && np_hold |-> np_item.sop && np_item.eop)
  `FDL_ASSERT(HoldNotCounted, item_valid[SideNonPosted] && np_hold |-> !np_item.counted)
  `FDL_ASSERT(
      CountedAnswered,
      item_pop[SideNonPosted] && np_item.counted |-> np_route inside {ROUTE_AXI_RD, ROUTE_CFG, ROUTE_UR, ROUTE_DROP})
  `FDL_COVER(StaleDrop, item_pop[SideNonPosted] && np_stale && np_item.sop)
  `FDL_COVER(HeldRequestAppended, append_o && !append_down_o)
  `FDL_COVER(HeldRequestBounced, append_o && append_down_o)
  `FDL_COVER(CountedDropBack, drop_back_o)
  `FDL_COVER(StaleInvDrop, item_pop[SidePosted] && p_inv_stale)
  `FDL_ASSERT(StaleFlagsSame, np_stale_any_q[0] == (np_stale_q[0] != '0)
              && np_stale_any_q[1] == (np_stale_q[1] != '0)
              && inv_stale_any_q[0] == (inv_stale_q[0] != '0)
              && inv_stale_any_q[1] == (inv_stale_q[1] != '0))
  `FDL_ASSERT(ValidsByRoute,
              mgr_rd_valid_o == (np_valid && np_item.sop && np_route == ROUTE_AXI_RD)
              && cfg_valid_o == (np_valid && np_item.sop && np_route == ROUTE_CFG)
              && misc_valid_o == (np_valid && np_item.sop && np_route == ROUTE_UR)
              && mgr_wr_valid_o == (p_valid && p_route == ROUTE_AXI_WR))
  `FDL_ASSERT(InvStaleWithinLive,
              inv_stale_q[0] <= inv_live_q[0] && inv_stale_q[1] <= inv_live_q[1])
  `FDL_COVER(WriteOfResetDropped, item_pop[SidePosted] && p_cut)
  `FDL_COVER(WriteDroppedAfterReset, item_pop[SidePosted] && p_cut && !p_in_reset)
  `FDL_COVER(ReadOfResetAnswered,
             item_pop[SideNonPosted] && np_cut && np_item.route == ROUTE_AXI_RD)
  `FDL_COVER(ConfigAfterResetAnswered,
             item_pop[SideNonPosted] && np_cut && np_item.route == ROUTE_CFG)
  `FDL_COVER(MessageContention, p_msg_req && np_msg_req)

endmodule
