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

`include "fdl_assert.svh"

module fdl_tlp_unpacker
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flit_valid_i,
    input  flit_body_t   flit_i,
    output logic         flit_ready_o,
    input  logic         link_down_i,
    output logic         req0_valid_o,
    output rx_beat_t     req0_o,
    input  logic         req0_ready_i,
    output logic         req1_valid_o,
    output rx_beat_t     req1_o,
    input  logic         req1_ready_i,
    output logic         cpl_valid_o,
    output rx_cpl_beat_t cpl_o,
    output logic         cpl_bare_valid_o,
    output tlp_hdr_t     cpl_bare_o,
    output logic         ats_cpl_valid_o,
    output rx_beat_t     ats_cpl_o,
    output logic         msg_cpl_valid_o,
    output rx_beat_t     msg_cpl_o,
    output credit_free_t credit_free_o,
    output err_event_t   err_o,
    output stat_vec_t    stat_o
);

  localparam int unsigned NumEngines = NUM_ENGINES;
  localparam int unsigned TlpCountW = 4;

  // ---------------------------------------------------------------------
  // Decode and start finder

  logic dec_valid, dec_take, find_ready;
  flit_meta_t dec_meta;
  straddle_meta_t dec_prev_meta;
  flit_dws_t dec_dws;
  logic list_valid, list_pop;
  flit_starts_t list_in;

  fdl_tlp_flit_decode u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_down_i (link_down_i),
      .flit_valid_i(flit_valid_i),
      .flit_i      (flit_i),
      .flit_ready_o(flit_ready_o),
      .valid_o     (dec_valid),
      .meta_o      (dec_meta),
      .prev_meta_o (dec_prev_meta),
      .dws_o       (dec_dws),
      .take_i      (dec_take)
  );

  assign dec_take = dec_valid && find_ready;

  fdl_tlp_start_find u_start_find (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_down_i(link_down_i),
      .in_valid_i (dec_valid),
      .in_ready_o (find_ready),
      .meta_i     (dec_meta),
      .prev_meta_i(dec_prev_meta),
      .dws_i      (dec_dws),
      .out_valid_o(list_valid),
      .out_ready_i(list_pop),
      .out_o      (list_in)
  );

  // ---------------------------------------------------------------------
  // Start window and extract stage

  logic shift, load_cur, load_nxt;
  slot_plan_t [NumEngines-1:0] plan_q;
  tlp_hdr_t [NumEngines-1:0] slot_hdr;
  logic [PAIR_COUNT_W-1:0] pair_count;
  logic [NUM_VCS-1:0][TICKET_W-1:0] forwarded;
  logic req0_take, req1_take;

  fdl_tlp_plan u_plan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_down_i (link_down_i),
      .list_valid_i(list_valid),
      .list_i      (list_in),
      .list_pop_o  (list_pop),
      .pair_count_i(pair_count),
      .forwarded_i (forwarded),
      .shift_o     (shift),
      .load_cur_o  (load_cur),
      .load_nxt_o  (load_nxt),
      .plan_o      (plan_q)
  );

  fdl_tlp_extract u_extract (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_down_i     (link_down_i),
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
  localparam int unsigned NumPorts = 5;
  logic [NumPorts-1:0] port_beat, port_open_now;
  logic [NumPorts-1:0] port_open_q;
  rx_beat_t [NumPorts-1:0] port_out;
  tlp_hdr_t [NumPorts-1:0] port_hdr_q, port_hdr_now;

  assign port_beat = {msg_cpl_valid_o, ats_cpl_valid_o, cpl_valid_o, req1_take, req0_take};
  assign port_out  = {msg_cpl_o, ats_cpl_o, cpl_o.beat, req1_o, req0_o};

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_open
    assign port_open_now[p] = port_beat[p] ? !port_out[p].eop : port_open_q[p];
    assign port_hdr_now[p]  = port_beat[p] ? port_out[p].hdr : port_hdr_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_open_q[p] <= 1'b0;
      end else if (link_down_i) begin
        port_open_q[p] <= 1'b0;
      end else if (port_beat[p]) begin
        port_open_q[p] <= !port_out[p].eop;
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_beat[p]) begin
        port_hdr_q[p] <= port_out[p].hdr;
      end
    end
  end

  logic drop_slot, cut_off, overfull_event;
  err_event_t err_d, err_q;
  credit_free_t credit_free_d, credit_free_q;
  logic [NumEngines-1:0] slot_forwarded;
  logic [TlpCountW-1:0] tlp_backlog_d, tlp_backlog_q;
  stat_vec_t stat_d, stat_q;

  // A TLP cut off by link down is malformed. One event per link down names
  // the first open port's TLP, and it returns no credits because link down
  // initializes them again
  assign drop_slot = plan_q[1].drop;
  assign cut_off   = link_down_i && (|port_open_now);

  // Overfull flits are counted as they enter the window and logged in a
  // cycle with no other event, without a function, because their extra
  // starts are never decoded
  localparam int unsigned OverfullCountW = 2;
  logic [OverfullCountW-1:0] overfull_count_q, overfull_count_d;
  logic overfull_arrives;

  assign overfull_arrives = list_pop && list_in.overfull;
  assign overfull_event = !link_down_i && (overfull_count_q != '0) &&
      !(plan_q[0].drop || plan_q[1].drop);

  always_comb begin
    overfull_count_d = overfull_count_q - OverfullCountW'(overfull_event);
    if (overfull_arrives && overfull_count_d != '1) begin
      overfull_count_d = overfull_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overfull_count_q <= '0;
    end else if (link_down_i) begin
      overfull_count_q <= '0;
    end else begin
      overfull_count_q <= overfull_count_d;
    end
  end

  always_comb begin
    tlp_hdr_t hdr;
    err_d = '0;
    hdr   = slot_hdr[drop_slot];
    if (cut_off) begin
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (port_open_now[p]) begin
          hdr = port_hdr_now[p];
        end
      end
    end
    if (cut_off || (!link_down_i && (plan_q[0].drop || plan_q[1].drop))) begin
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
  // back as if the receive buffer had freed it
  // Only a planned drop frees credits, so the header is taken from its slot
  // and not through the link-down choice of the error log.
  always_comb begin
    tlp_class_e drop_class;
    tlp_hdr_t drop_hdr;
    drop_hdr = slot_hdr[drop_slot];
    drop_class = tlp_class(drop_hdr.tlp_type);
    credit_free_d = '0;
    if (!link_down_i && (plan_q[0].drop || plan_q[1].drop) &&
        (drop_class == CLASS_P || drop_class == CLASS_NP)) begin
      credit_free_d.valid = 1'b1;
      credit_free_d.is_np = (drop_class == CLASS_NP);
      credit_free_d.vc = drop_hdr.vc;
      credit_free_d.shared = drop_hdr.sh;
      credit_free_d.lines = tlp_num_lines(drop_hdr);
    end
  end

  for (genvar s = 0; s < NumEngines; s++) begin : gen_forwarded
    assign slot_forwarded[s] = plan_q[s].valid && plan_q[s].sop && !link_down_i;
  end

  always_comb begin
    int unsigned total;
    total = int'(tlp_backlog_q) + $countones(slot_forwarded) - int'(tlp_backlog_q != '0);
    tlp_backlog_d = (total > int'({TlpCountW{1'b1}})) ? '1 : TlpCountW'(total);
    stat_d = '0;
    stat_d[STAT_TLP_RX] = (tlp_backlog_q != '0);
    stat_d[STAT_MALFORMED] = err_d.valid && !cut_off;
    stat_d[STAT_DROP_LINKDOWN] = cut_off;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q         <= '0;
      credit_free_q <= '0;
      stat_q        <= '0;
      tlp_backlog_q <= '0;
    end else begin
      err_q         <= err_d;
      credit_free_q <= credit_free_d;
      stat_q        <= stat_d;
      tlp_backlog_q <= tlp_backlog_d;
    end
  end

  assign err_o = err_q;
  assign credit_free_o = credit_free_q;
  assign stat_o = stat_q;

  // ---------------------------------------------------------------------
  // Checks

  `FDL_COVER(OverfullWaits, overfull_count_q != '0 && !overfull_event)

endmodule
