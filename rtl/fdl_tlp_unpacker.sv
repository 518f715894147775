// TLP unpacker
//
// Flits are decoded at every DW position and their TLP starts listed in link
// order before they enter a window of two flits. Two beat engines then move
// one line a cycle each: an engine with an open multi-line TLP sends its next
// line, and a free engine takes the next TLP from the list, so two TLPs can
// be open at once and two new ones can start in one cycle. An extract stage,
// one cycle behind, cuts headers and address-aligned lines out of the data
// window. Request beats leave in lane pairs through a small queue,
// completions go straight to registers, and malformed TLPs are dropped and
// logged. A completion without data to a DMA tag takes a second completion
// lane when the first is busy, so two completions can start in one cycle.
// A flit with more than eight starts loses the TLPs past the eighth, which
// leaks their credits, so it asks for a retrain once its own eight TLPs have
// left. At a link down the pipeline stops taking flits and drains what it
// holds into the log, one cut-off TLP a cycle.

`include "fdl_assert.svh"

module fdl_tlp_unpacker
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flit_valid_i,
    input  flit_body_t                     flit_i,
    output logic                           flit_ready_o,
    input  logic                           link_down_i,
    output logic                           req0_valid_o,
    output rx_beat_t                       req0_o,
    input  logic                           req0_ready_i,
    output logic                           req1_valid_o,
    output rx_beat_t                       req1_o,
    input  logic                           req1_ready_i,
    output logic                           cpl_valid_o,
    output rx_cpl_beat_t                   cpl_o,
    output logic                           cpl_bare_valid_o,
    output tlp_hdr_t                       cpl_bare_o,
    output logic                           ats_cpl_valid_o,
    output rx_beat_t                       ats_cpl_o,
    output logic                           msg_cpl_valid_o,
    output rx_beat_t                       msg_cpl_o,
    output credit_free_t                   credit_free_o,
    output err_event_t                     err_o,
    output stat_vec_t                      stat_o,
    output logic         [TLP_COUNT_W-1:0] tlp_count_o,
    output logic                           retrain_req_o
);

  localparam int unsigned NumEngines = NUM_ENGINES;

  // ---------------------------------------------------------------------
  // Decode and start finder

  logic dec_valid, dec_take, find_ready, dec_busy, find_busy;
  logic cutting_q, cut, overfull_wait_q;
  flit_meta_t dec_meta;
  straddle_meta_t dec_prev_meta;
  flit_dws_t dec_dws;
  logic list_valid, list_pop;
  flit_starts_t list_in;

  assign cut = link_down_i || cutting_q;

  fdl_tlp_flit_decode u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hold_i      (cut || overfull_wait_q),
      .flit_valid_i(flit_valid_i),
      .flit_i      (flit_i),
      .flit_ready_o(flit_ready_o),
      .valid_o     (dec_valid),
      .meta_o      (dec_meta),
      .prev_meta_o (dec_prev_meta),
      .dws_o       (dec_dws),
      .take_i      (dec_take),
      .busy_o      (dec_busy)
  );

  assign dec_take = dec_valid && find_ready;

  fdl_tlp_start_find u_start_find (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dec_valid),
      .in_ready_o (find_ready),
      .meta_i     (dec_meta),
      .prev_meta_i(dec_prev_meta),
      .dws_i      (dec_dws),
      .out_valid_o(list_valid),
      .out_ready_i(list_pop),
      .out_o      (list_in),
      .busy_o     (find_busy)
  );

  // ---------------------------------------------------------------------
  // Start window and extract stage

  logic shift, load_cur, load_nxt;
  slot_plan_t [NumEngines-1:0] plan_q;
  tlp_hdr_t [NumEngines-1:0] slot_hdr;
  logic [PAIR_COUNT_W-1:0] pair_count;
  logic [NUM_VCS-1:0][TICKET_W-1:0] forwarded;
  logic req0_take, req1_take;
  logic cut_hold, cut_pop, plan_idle;
  logic [UNPACK_PORTS-1:0] cut_beat;

  fdl_tlp_plan u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_down_i     (link_down_i),
      .list_valid_i    (list_valid),
      .list_i          (list_in),
      .list_pop_o      (list_pop),
      .pair_count_i    (pair_count),
      .forwarded_i     (forwarded),
      .cutting_i       (cutting_q),
      .cut_hold_i      (cut_hold),
      .upstream_empty_i(!dec_busy && !find_busy),
      .load_hold_i     (overfull_wait_q),
      .idle_o          (plan_idle),
      .shift_o         (shift),
      .load_cur_o      (load_cur),
      .load_nxt_o      (load_nxt),
      .plan_o          (plan_q)
  );

  fdl_tlp_extract u_extract (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cut_i           (cut),
      .cut_pop_i       (cut_pop),
      .cut_beat_o      (cut_beat),
      .shift_i         (shift),
      .load_cur_i      (load_cur),
      .load_nxt_i      (load_nxt),
      .list_dws_i      (list_in.dws),
      .plan_i          (plan_q),
      .slot_hdr_o      (slot_hdr),
      .pair_count_o    (pair_count),
      .forwarded_o     (forwarded),
      .req0_valid_o    (req0_valid_o),
      .req0_o          (req0_o),
      .req0_ready_i    (req0_ready_i),
      .req1_valid_o    (req1_valid_o),
      .req1_o          (req1_o),
      .req1_ready_i    (req1_ready_i),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_o           (cpl_o),
      .cpl_bare_valid_o(cpl_bare_valid_o),
      .cpl_bare_o      (cpl_bare_o),
      .ats_cpl_valid_o (ats_cpl_valid_o),
      .ats_cpl_o       (ats_cpl_o),
      .msg_cpl_valid_o (msg_cpl_valid_o),
      .msg_cpl_o       (msg_cpl_o)
  );

  assign req0_take = req0_valid_o && req0_ready_i;
  assign req1_take = req1_valid_o && req1_ready_i;

  // ---------------------------------------------------------------------
  // Errors and statistics

  // TLPs whose first beat has left a port and whose last has not, counting a
  // beat that leaves in this very cycle
  localparam int unsigned NumPorts = UNPACK_PORTS;
  logic [NumPorts-1:0] port_beat, port_open_now, port_sop, port_eop;
  logic [NumPorts-1:0] port_open_q;
  tlp_hdr_t [NumPorts-1:0] port_hdr, port_hdr_q, port_hdr_now;

  assign port_beat = {
    cpl_bare_valid_o, msg_cpl_valid_o, ats_cpl_valid_o, cpl_valid_o, req1_take, req0_take
  };
  assign port_hdr = {
    cpl_bare_o, msg_cpl_o.hdr, ats_cpl_o.hdr, cpl_o.beat.hdr, req1_o.hdr, req0_o.hdr
  };
  assign port_sop = {1'b1, msg_cpl_o.sop, ats_cpl_o.sop, cpl_o.beat.sop, req1_o.sop, req0_o.sop};
  assign port_eop = {1'b1, msg_cpl_o.eop, ats_cpl_o.eop, cpl_o.beat.eop, req1_o.eop, req0_o.eop};

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_open
    assign port_open_now[p] = port_beat[p] ? !port_eop[p] : port_open_q[p];
    assign port_hdr_now[p]  = port_beat[p] ? port_hdr[p] : port_hdr_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_open_q[p] <= 1'b0;
      end else if (link_down_i) begin
        port_open_q[p] <= 1'b0;
      end else if (port_beat[p]) begin
        port_open_q[p] <= !port_eop[p];
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_beat[p]) begin
        port_hdr_q[p] <= port_hdr[p];
      end
    end
  end

  // Event sources
  // A planned drop cannot wait, so it goes first. Cut-off TLPs wait in
  // registers of their own, and an overfull flit waits for both.
  logic drop_slot, drop_event, drop_cut, drop_partial, cut_event, overfull_event;
  logic [NumPorts-1:0] cut_mask, cut_pending_q, cut_pending_d, cut_pick;
  tlp_hdr_t [NumPorts-1:0] cut_hdr_q;
  tlp_hdr_t cut_hdr;

  assign drop_slot = plan_q[1].drop;
  assign drop_event = plan_q[0].drop || plan_q[1].drop;
  assign drop_cut = plan_q[drop_slot].cut || link_down_i;
  assign drop_partial = plan_q[drop_slot].partial;

  // Cut-off TLPs at the ports
  // Every port with a TLP open at link down gets one event, and so does every
  // first beat that the drain discards. A port takes no new cut-off while it
  // still holds one, so the pair queue drains only when both request lanes
  // are free.
  logic [NumPorts-1:0] cut_start;

  assign cut_start = cut_beat & port_sop;
  assign cut_mask = (link_down_i ? port_open_now : '0) | cut_start;
  assign cut_event = !drop_event && (cut_pending_q != '0);
  assign cut_pick = cut_pending_q & ~(cut_pending_q - 1'b1);
  assign cut_pending_d = (cut_pending_q & ~(cut_event ? cut_pick : '0)) | cut_mask;
  assign cut_pop = cutting_q && !cut_pending_q[0] && !cut_pending_q[1];

  always_comb begin
    cut_hdr = cut_hdr_q[0];
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (cut_pending_q[p]) begin
        cut_hdr = cut_hdr_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_pending_q <= '0;
    end else begin
      cut_pending_q <= cut_pending_d;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_cut_hdr
    always_ff @(posedge clk_i) begin
      if (cut_mask[p]) begin
        cut_hdr_q[p] <= cut_start[p] ? port_hdr[p] : port_hdr_now[p];
      end
    end
  end

  // Overfull flits
  // The count survives a link down, because the retrain that such a flit
  // asks for brings one soon after and the flit must still be logged.
  localparam int unsigned OverfullCountW = 2;
  logic [OverfullCountW-1:0] overfull_count_q, overfull_count_d;
  logic overfull_arrives;

  assign overfull_arrives = list_pop && list_in.overfull;
  assign overfull_event   = (overfull_count_q != '0) && !drop_event && (cut_pending_q == '0);

  always_comb begin
    overfull_count_d = overfull_count_q - OverfullCountW'(overfull_event);
    if (overfull_arrives && overfull_count_d != '1) begin
      overfull_count_d = overfull_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overfull_count_q <= '0;
    end else begin
      overfull_count_q <= overfull_count_d;
    end
  end

  // Cut-off drain
  // From the first cycle of a link down no flit is taken and nothing is
  // handed on. The window waits for the ports and the pair queue to empty
  // into the cut-off registers, and then drops its starts one a cycle. The
  // drain ends once the link is out of Down and the pipeline is empty, so a
  // quick link up only delays the first flit of the next session.
  logic drained;

  assign cut_hold = !cutting_q || (pair_count != '0) || (cut_beat[NumPorts-1:2] != '0) ||
      (cut_pending_q != '0) || (overfull_count_q != '0);
  assign drained = !dec_busy && !find_busy && plan_idle && (pair_count == '0) &&
      (cut_beat[NumPorts-1:2] == '0) && (cut_pending_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cutting_q <= 1'b0;
    end else begin
      cutting_q <= link_down_i || (cutting_q && !drained);
    end
  end

  // Retrain request
  // An overfull flit holds the window shut behind it and stops the input, and
  // the retrain goes out once the window and the pair queue are empty. Its
  // own eight TLPs end inside it, so by then each has reached its port. A
  // link down clears the wait and the request, so none reaches the next
  // session. Flits flow again after the request, as the link down may be late.
  logic retrain_q, overfull_passed;

  assign overfull_passed = overfull_wait_q && plan_idle && (pair_count == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overfull_wait_q <= 1'b0;
      retrain_q <= 1'b0;
    end else if (link_down_i) begin
      overfull_wait_q <= 1'b0;
      retrain_q <= 1'b0;
    end else if (overfull_passed) begin
      overfull_wait_q <= 1'b0;
      retrain_q <= 1'b1;
    end else if (overfull_arrives && !cut) begin
      overfull_wait_q <= 1'b1;
    end
  end

  assign retrain_req_o = retrain_q;

  // Error event
  err_event_t err_d, err_q;

  always_comb begin
    tlp_hdr_t hdr;
    hdr   = drop_event ? slot_hdr[drop_slot] : cut_hdr;
    err_d = '0;
    if (drop_event && drop_partial) begin
      // The requester ID may not have arrived
      err_d.valid = 1'b1;
      err_d.code  = ERR_MALFORMED;
    end else if (drop_event || cut_event) begin
      err_d.valid = 1'b1;
      err_d.func_known = 1'b1;
      err_d.func = req_function(hdr.req_id);
      err_d.code = ERR_MALFORMED;
      err_d.hdr = hdr;
    end else if (overfull_event) begin
      err_d.valid = 1'b1;
      err_d.code  = ERR_MALFORMED;
    end
  end

  // The peer paid credits for a dropped posted or non-posted TLP, so they go
  // back as if the receive buffer had freed it. A cut drop returns nothing,
  // because the link down initializes the counters again.
  credit_free_t credit_free_d, credit_free_q;

  always_comb begin
    tlp_class_e drop_class;
    tlp_hdr_t   drop_hdr;
    drop_hdr = slot_hdr[drop_slot];
    drop_class = tlp_class(drop_hdr.tlp_type);
    credit_free_d = '0;
    if (drop_event && !drop_cut && (drop_class == CLASS_P || drop_class == CLASS_NP)) begin
      credit_free_d.valid = 1'b1;
      credit_free_d.is_np = (drop_class == CLASS_NP);
      credit_free_d.vc = drop_hdr.vc;
      credit_free_d.shared = drop_hdr.sh;
      credit_free_d.lines = tlp_num_lines(drop_hdr);
    end
  end

  // Statistics
  // A TLP is counted as received when its first beat leaves a port, which
  // happens for up to six TLPs in a cycle.
  logic [NUM_START_PORTS-1:0] port_start;
  logic [TLP_COUNT_W-1:0] tlp_count_d, tlp_count_q;
  stat_vec_t stat_d, stat_q;

  assign port_start = {
    cpl_bare_valid_o,
    msg_cpl_valid_o && msg_cpl_o.sop,
    ats_cpl_valid_o && ats_cpl_o.sop,
    cpl_valid_o && cpl_o.beat.sop,
    req1_take && req1_o.sop,
    req0_take && req0_o.sop
  };

  always_comb begin
    tlp_count_d = TLP_COUNT_W'($countones(port_start));
    stat_d = '0;
    stat_d[STAT_MALFORMED] = (drop_event && !drop_cut) || overfull_event;
    stat_d[STAT_DROP_LINKDOWN] = (drop_event && drop_cut) || cut_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q         <= '0;
      credit_free_q <= '0;
      stat_q        <= '0;
      tlp_count_q   <= '0;
    end else begin
      err_q         <= err_d;
      credit_free_q <= credit_free_d;
      stat_q        <= stat_d;
      tlp_count_q   <= tlp_count_d;
    end
  end

  assign err_o = err_q;
  assign credit_free_o = credit_free_q;
  assign stat_o = stat_q;
  assign tlp_count_o = tlp_count_q;

  // ---------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(CutOffNotPending, (cut_mask & cut_pending_q) == '0)
  `FDL_ASSERT(OneEventSource, $onehot0({drop_event, cut_event, overfull_event}))
  `FDL_ASSERT(NothingHandedOnInCut, cut |-> port_beat == '0 || (link_down_i && !cutting_q))
  `FDL_ASSERT(NoFlitTakenInCut, cut |-> !flit_ready_o)
  `FDL_ASSERT(RetrainAfterDrain, $rose(retrain_q) |-> $past(overfull_passed))
  `FDL_COVER(CutDrainFromWindow, drop_event && drop_cut && !link_down_i)
  `FDL_COVER(CutPartialHeader, drop_event && drop_partial)
  `FDL_COVER(OverfullWaits, overfull_count_q != '0 && !overfull_event)
  `FDL_COVER(SeveralCutOffs, !$onehot0(cut_mask))
  `FDL_COVER(OverfullAcrossLinkDown, link_down_i && overfull_count_q != '0)

endmodule
