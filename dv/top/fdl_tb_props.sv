// Link, credit and TLP properties of the formal proofs, bound once per direction of the link
module fdl_tb_props
  import fdl_pkg::*;
  import fdl_credit_pkg::*;
#(
    localparam int unsigned CreditSlots = 2 ** CREDIT_IDX_W
) (
    input logic clk_i,
    input logic tx_rst_ni,
    input logic rx_rst_ni,

    // Sender
    input link_state_e             tx_link_i,
    input logic                    tx_new_take_i,
    input logic        [SEQ_W-1:0] tx_new_seq_i,
    input flit_body_t              tx_body_i,
    input logic                    tx_replay_take_i,
    input logic        [SEQ_W-1:0] tx_replay_seq_i,

    // Receiver, after its hold buffer
    input link_state_e rx_link_i,
    input logic        rx_valid_i,
    input logic        rx_ready_i,
    input flit_body_t  rx_body_i,

    // Credits the sender may still use and what the receiver's buffer holds
    input logic [CREDIT_W-1:0] tx_avail_i[NUM_CREDIT_TYPES][CreditSlots],
    input logic [9:0]          rx_held_i [NUM_CREDIT_TYPES][CreditSlots],

    // Sender's packer lanes
    input logic       [1:0] tx_p_valid_i,
    input tx_chunk_t        tx_p_chunk_i [2],
    input logic             tx_p_ready_i,
    input logic             tx_np_valid_i,
    input tx_np_tlp_t       tx_np_tlp_i,
    input logic             tx_np_ready_i,

    // Receiver's unpacker ports, and its posted count when a session starts
    input logic                               rx_req_valid_i   [2],
    input rx_beat_t                           rx_req_i         [2],
    input logic                               rx_req_ready_i   [2],
    input logic                               rx_cpl_valid_i,
    input rx_cpl_beat_t                       rx_cpl_i,
    input logic                               rx_cpl_bare_valid_i,
    input tlp_hdr_t                           rx_cpl_bare_i,
    input logic                               rx_ats_valid_i,
    input rx_beat_t                           rx_ats_i,
    input logic                               rx_msg_valid_i,
    input rx_beat_t                           rx_msg_i,
    input logic         [NUM_VCS-1:0][TICKET_W-1:0] rx_posted_count_i
);

  localparam int unsigned SeqSpace = SEQ_MOD;
  localparam logic [SEQ_W-1:0] HalfSpace = SEQ_W'(SEQ_MOD / 2);
  localparam int unsigned BufferSize[NUM_CREDIT_TYPES] = '{RX_HDR_CREDITS, RX_DATA_CREDITS};

  logic session;
  logic deliver;

  assign session = tx_rst_ni && rx_rst_ni && tx_link_i != LINK_DOWN && rx_link_i != LINK_DOWN;
  assign deliver = rx_valid_i && rx_ready_i;

  // A test that forges a flit on this direction sets this bit. The flit was never sent
  // and takes credits that the sender never had, so the properties of the link skip the
  // rest of that session.
  bit forged = 1'b0;

  always @(posedge clk_i) begin
    if (!session) forged <= 1'b0;
  end

  // Flits of this session by sequence number. The body follows its take by a cycle. An
  // entry is cleared half the sequence space ahead of the newest, so a number taken again
  // after the wrap is not mistaken for the earlier flit.
  flit_body_t sent_body[SeqSpace];
  logic [SeqSpace-1:0] sent_valid;
  logic store_q;
  logic [SEQ_W-1:0] store_seq_q;
  logic [SEQ_W-1:0] sent_count_q;
  logic [SEQ_W-1:0] delivered_q;

  always_ff @(posedge clk_i) begin
    if (!session) begin
      sent_valid <= '0;
      store_q <= 1'b0;
      store_seq_q <= '0;
      sent_count_q <= '0;
    end else begin
      store_q <= tx_new_take_i;
      store_seq_q <= tx_new_seq_i;
      if (tx_new_take_i) begin
        sent_count_q <= sent_count_q + 1'b1;
        sent_valid[tx_new_seq_i+HalfSpace] <= 1'b0;
      end
      if (store_q) begin
        sent_body[store_seq_q] <= tx_body_i;
        sent_valid[store_seq_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!session) begin
      delivered_q <= '0;
    end else if (deliver) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  // New flits are numbered in order, and a replay sends only a flit already sent
  NewSeqInOrder :
  assert property (@(posedge clk_i) disable iff (!session)
      tx_new_take_i |-> tx_new_seq_i == sent_count_q)
  else $error("new flit out of sequence order: %m");

  ReplayOfSentFlit :
  assert property (@(posedge clk_i) disable iff (!session)
      tx_replay_take_i |-> sent_count_q - tx_replay_seq_i - 1'b1 < HalfSpace)
  else $error("replay of a flit never sent: %m");

  // Flits leave the receiver in sequence order, each once, with the bytes they were sent
  // with
  DeliveredWasSent :
  assert property (@(posedge clk_i) disable iff (!session || forged)
      deliver |-> sent_valid[delivered_q] && sent_count_q - delivered_q - 1'b1 < HalfSpace)
  else $error("flit delivered before it was sent: %m");

  DeliveredIntact :
  assert property (@(posedge clk_i) disable iff (!session || forged)
      deliver && sent_valid[delivered_q] |-> rx_body_i == sent_body[delivered_q])
  else $error("flit delivered out of order, twice or changed: %m");

  DeliveredAcrossWrap :
  cover property (@(posedge clk_i) disable iff (!session)
      deliver && delivered_q == '0 && sent_count_q != '0);

  // Credits the sender may still use plus those the receiver holds never exceed the
  // buffer, for each credit type with the shared pool included
  logic both_up;
  int unsigned committed[NUM_CREDIT_TYPES];

  assign both_up = tx_rst_ni && rx_rst_ni && tx_link_i == LINK_UP && rx_link_i == LINK_UP;

  always_comb begin
    for (int ctype = 0; ctype < NUM_CREDIT_TYPES; ctype++) begin
      committed[ctype] = 0;
      for (int idx = 0; idx < NUM_CREDIT_IDX; idx++) begin
        committed[ctype] += int'(tx_avail_i[ctype][idx]) + int'(rx_held_i[ctype][idx]);
      end
    end
  end

  HeaderCreditsWithinBuffer :
  assert property (@(posedge clk_i) disable iff (!both_up || forged)
      committed[CREDIT_TYPE_HDR] <= BufferSize[CREDIT_TYPE_HDR])
  else $error("header credits over the buffer: %m");

  DataCreditsWithinBuffer :
  assert property (@(posedge clk_i) disable iff (!both_up || forged)
      committed[CREDIT_TYPE_DATA] <= BufferSize[CREDIT_TYPE_DATA])
  else $error("data credits over the buffer: %m");

  // -------------------------------------------------------------------------
  // TLPs from the sender's packer to the receiver's unpacker. Every TLP is recorded in
  // the order the packer takes it, in its stream (posted, non-posted, or completions to
  // DMA, translation or message tags), with a checksum of its payload. The first beat of
  // each TLP must show the next header of its stream, and its last beat the same
  // checksum. Request lanes count in the first cycle a beat is shown, lane 0 first.

  localparam int unsigned TlpRecords = 4096;
  localparam int unsigned NumStreams = 5;
  localparam int unsigned StreamP = 0;
  localparam int unsigned StreamCpl = 1;
  localparam int unsigned StreamNp = 2;
  localparam int unsigned NumRxLanes = 6;
  localparam int unsigned NumFv = NUM_FUNCTIONS * NUM_VCS;

  typedef logic [$clog2(TlpRecords)-1:0] record_t;

  function automatic int unsigned stream_of(tlp_hdr_t hdr);
    case (tlp_class(hdr.tlp_type))
      CLASS_P: return StreamP;
      CLASS_CPL: return (hdr.tag < ATS_TAG_BASE) ? StreamCpl : ((hdr.tag < MSG_TAG_BASE) ? 3 : 4);
      default: return StreamNp;
    endcase
  endfunction

  // Ordering applies within one function and VC
  function automatic int unsigned fv_of(tlp_hdr_t hdr);
    return int'(req_function(hdr.req_id)) * NUM_VCS + int'(hdr.vc);
  endfunction

  // Payload checksum: each DW rotated by its index in the TLP and added up
  function automatic logic [31:0] mix(logic [31:0] sum, logic [31:0] data, int unsigned index);
    logic [31:0] rotated;
    rotated = (data << (index % 32)) | (data >> ((32 - index % 32) % 32));
    return sum + (rotated ^ 32'(index));
  endfunction

  tlp_hdr_t tlp_hdr_rec[NumStreams][TlpRecords];
  logic [31:0] tlp_sum_rec[NumStreams][TlpRecords];
  int unsigned tlp_prior_rec[NumStreams][TlpRecords];
  record_t tlp_sent[NumStreams];
  record_t tlp_seen[NumStreams];
  logic [TICKET_W-1:0] posted_sent[NUM_VCS];
  int unsigned posted_fv_sent[NumFv];
  int unsigned posted_fv_seen[NumFv];
  logic [TICKET_W-1:0] ticket_base[NUM_VCS];
  logic session_q;

  // Sender: the open posted TLP's checksum, and the NP offer waiting
  tlp_hdr_t p_open_hdr;
  record_t p_open_record;
  int unsigned p_open_stream;
  int unsigned p_open_index;
  logic [31:0] p_open_sum;
  logic np_waiting_q;
  int unsigned np_prior_q;

  always_ff @(posedge clk_i) begin
    session_q <= session;
    if (!session) begin
      for (int s = 0; s < NumStreams; s++) begin
        tlp_sent[s] <= '0;
      end
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        posted_sent[vc] <= '0;
      end
      for (int fv = 0; fv < NumFv; fv++) begin
        posted_fv_sent[fv] <= 0;
      end
      np_waiting_q <= 1'b0;
    end else begin
      automatic record_t sent[NumStreams] = tlp_sent;
      automatic logic [TICKET_W-1:0] posted[NUM_VCS] = posted_sent;
      automatic int unsigned posted_fv[NumFv] = posted_fv_sent;
      automatic int unsigned np_fv = fv_of(tx_np_tlp_i.hdr);
      automatic int unsigned posted_before = posted_fv_sent[np_fv];

      if (!session_q) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          ticket_base[vc] <= rx_posted_count_i[vc];
        end
      end

      if (tx_p_valid_i[0] && tx_p_ready_i) begin
        for (int c = 0; c < 2; c++) begin
          if (tx_p_valid_i[c]) begin
            if (tx_p_chunk_i[c].sop) begin
              p_open_hdr = tlp_hdr_t'(tx_p_chunk_i[c].data[TLP_HDR_W-1:0]);
              p_open_stream = stream_of(p_open_hdr);
              p_open_record = sent[p_open_stream];
              p_open_index = 0;
              p_open_sum = '0;
              sent[p_open_stream] = sent[p_open_stream] + 1'b1;
              tlp_hdr_rec[p_open_stream][p_open_record] <= p_open_hdr;
              tlp_prior_rec[p_open_stream][p_open_record] <= int'(posted[p_open_hdr.vc]);
              if (p_open_stream == StreamP) begin
                posted[p_open_hdr.vc] = posted[p_open_hdr.vc] + 1'b1;
                posted_fv[fv_of(p_open_hdr)]++;
              end
            end else begin
              for (int d = 0; d < int'(LINE_DW); d++) begin
                if (d >= int'(tx_p_chunk_i[c].start_dw) &&
                    d < int'(tx_p_chunk_i[c].start_dw) + int'(tx_p_chunk_i[c].dw_count)) begin
                  p_open_sum = mix(p_open_sum, tx_p_chunk_i[c].data[32*d+:32], p_open_index);
                  p_open_index++;
                end
              end
            end
            if (tx_p_chunk_i[c].eop) begin
              tlp_sum_rec[p_open_stream][p_open_record] <= p_open_sum;
            end
          end
        end
      end

      // An NP TLP may not pass a posted TLP of its function and VC taken before it was
  // first offered
      if (tx_np_valid_i && !np_waiting_q) begin
        np_prior_q <= posted_before;
      end
      np_waiting_q <= tx_np_valid_i && !tx_np_ready_i;
      if (tx_np_valid_i && tx_np_ready_i) begin
        tlp_hdr_rec[StreamNp][sent[StreamNp]] <= tx_np_tlp_i.hdr;
        tlp_sum_rec[StreamNp][sent[StreamNp]] <= tlp_has_data(tx_np_tlp_i.hdr.tlp_type) ?
            mix('0, tx_np_tlp_i.data, 0) : '0;
        tlp_prior_rec[StreamNp][sent[StreamNp]] <= np_waiting_q ? np_prior_q : posted_before;
        sent[StreamNp] = sent[StreamNp] + 1'b1;
      end

      tlp_sent <= sent;
      posted_sent <= posted;
      posted_fv_sent <= posted_fv;
    end
  end

  // Receiver: beats in lane order, request lanes first in the cycle they are shown
  logic [NumRxLanes-1:0] lane_shown;
  rx_beat_t lane_beat[NumRxLanes];
  logic [1:0] req_waiting_q;
  logic [NumRxLanes-1:0] bad_order, bad_hdr, bad_ticket, bad_passed;
  record_t seen_d[NumStreams];
  record_t lane_record[NumRxLanes];
  int unsigned posted_fv_seen_d[NumFv];

  // Checksum of each lane's open TLP
  logic [31:0] lane_sum_q[NumRxLanes];
  int unsigned lane_index_q[NumRxLanes];
  int unsigned lane_record_q[NumRxLanes];
  int unsigned lane_stream_q[NumRxLanes];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      lane_shown[r] = rx_req_valid_i[r] && !req_waiting_q[r];
      lane_beat[r]  = rx_req_i[r];
    end
    lane_shown[2] = rx_cpl_valid_i;
    lane_beat[2] = rx_cpl_i.beat;
    lane_shown[3] = rx_cpl_bare_valid_i;
    lane_beat[3] = '0;
    lane_beat[3].hdr = rx_cpl_bare_i;
    lane_beat[3].sop = 1'b1;
    lane_beat[3].eop = 1'b1;
    lane_shown[4] = rx_ats_valid_i;
    lane_beat[4] = rx_ats_i;
    lane_shown[5] = rx_msg_valid_i;
    lane_beat[5] = rx_msg_i;
  end

  always_comb begin
    seen_d = tlp_seen;
    posted_fv_seen_d = posted_fv_seen;
    bad_order = '0;
    bad_hdr = '0;
    bad_ticket = '0;
    bad_passed = '0;
    for (int l = 0; l < NumRxLanes; l++) begin
      lane_record[l] = '0;
      if (lane_shown[l] && lane_beat[l].sop) begin
        automatic int unsigned stream = stream_of(lane_beat[l].hdr);
        automatic record_t record = seen_d[stream];
        lane_record[l] = record;
        bad_order[l] = (record == tlp_sent[stream]);
        bad_hdr[l] = lane_beat[l].hdr != tlp_hdr_rec[stream][record];
        if (l == 2) begin
          bad_ticket[l] = rx_cpl_i.p_ticket != ticket_base[lane_beat[l].hdr.vc] +
              TICKET_W'(tlp_prior_rec[stream][record]);
        end
        if (stream == StreamNp) begin
          bad_passed[l] = posted_fv_seen_d[fv_of(lane_beat[l].hdr)] < tlp_prior_rec[stream][record];
        end
        if (stream == StreamP) begin
          posted_fv_seen_d[fv_of(lane_beat[l].hdr)]++;
        end
        seen_d[stream] = seen_d[stream] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!session) begin
      req_waiting_q <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        tlp_seen[s] <= '0;
      end
      for (int fv = 0; fv < NumFv; fv++) begin
        posted_fv_seen[fv] <= 0;
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        req_waiting_q[r] <= rx_req_valid_i[r] && !rx_req_ready_i[r];
      end
      tlp_seen <= seen_d;
      posted_fv_seen <= posted_fv_seen_d;
    end
  end

  // Payload checksum of each lane, from the DWs that the header places in each line
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumRxLanes; l++) begin
      automatic logic [31:0] sum = lane_beat[l].sop ? '0 : lane_sum_q[l];
      automatic int unsigned index = lane_beat[l].sop ? 0 : lane_index_q[l];
      automatic tlp_hdr_t hdr = lane_beat[l].hdr;
      automatic int unsigned first = lane_beat[l].sop ? int'(tlp_start_dw(hdr)) : 0;
      if (lane_shown[l] && lane_beat[l].data_valid) begin
        for (int d = first; d < int'(LINE_DW); d++) begin
          if (index < int'(hdr.len_dw)) begin
            sum = mix(sum, lane_beat[l].data[32*d+:32], index);
            index++;
          end
        end
      end
      if (lane_shown[l]) begin
        if (lane_beat[l].sop) begin
          lane_stream_q[l] <= stream_of(hdr);
          lane_record_q[l] <= int'(lane_record[l]);
        end
        lane_sum_q[l] <= sum;
        lane_index_q[l] <= index;
      end
    end
  end

  // The checksum is compared a cycle after the last beat, against its record
  logic [NumRxLanes-1:0] lane_end_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumRxLanes; l++) begin
      lane_end_q[l] <= session && lane_shown[l] && lane_beat[l].eop &&
          tlp_has_data(lane_beat[l].hdr.tlp_type) && l != 3;
    end
  end

  for (genvar l = 0; l < NumRxLanes; l++) begin : gen_tlp_lane
    TlpInStreamOrder :
    assert property (@(posedge clk_i) disable iff (!session || forged)
        lane_shown[l] && lane_beat[l].sop |-> !bad_order[l] && !bad_hdr[l])
    else $error("TLP header lost, repeated, reordered or changed on lane %0d: %m", l);

    TlpPayloadWhole :
    assert property (@(posedge clk_i) disable iff (!session || forged)
        lane_end_q[l] |-> lane_sum_q[l] ==
        tlp_sum_rec[lane_stream_q[l]][record_t'(lane_record_q[l])])
    else $error("TLP payload changed on lane %0d: %m", l);

    NonPostedNotPassing :
    assert property (@(posedge clk_i) disable iff (!session || forged)
        lane_shown[l] && lane_beat[l].sop |-> !bad_passed[l])
    else $error("non-posted TLP passed an earlier posted TLP on lane %0d: %m", l);
  end

  CompletionTicket :
  assert property (@(posedge clk_i) disable iff (!session || forged)
      lane_shown[2] && lane_beat[2].sop |-> !bad_ticket[2])
  else $error("completion ticket does not count the posted TLPs before it: %m");

endmodule

bind tb_fdl_top fdl_tb_props u_props_dev_to_host (
    .clk_i           (clk),
    .tx_rst_ni       (rst_n[DEV]),
    .rx_rst_ni       (rst_n[HOST]),
    .tx_link_i       (dev.u_top.link_state),
    .tx_new_take_i   (dev.u_top.new_take),
    .tx_new_seq_i    (dev.u_top.new_seq),
    .tx_body_i       (dev.u_top.flit_body),
    .tx_replay_take_i(dev.u_top.replay_take),
    .tx_replay_seq_i (dev.u_top.replay_seq),
    .rx_link_i       (host.u_top.link_state),
    .rx_valid_i      (host.u_top.rx_flit_valid),
    .rx_ready_i      (host.u_top.rx_flit_ready),
    .rx_body_i       (host.u_top.rx_flit),
    .tx_avail_i      (dev.u_top.u_credit_manager.u_tx.avail),
    .rx_held_i       (host.u_top.u_credit_manager.u_rx.held_q),
    .tx_p_valid_i       (dev.u_top.p_valid),
    .tx_p_chunk_i       (dev.u_top.p_chunk),
    .tx_p_ready_i       (dev.u_top.p_ready),
    .tx_np_valid_i      (dev.u_top.np_valid),
    .tx_np_tlp_i        (dev.u_top.np_tlp),
    .tx_np_ready_i      (dev.u_top.np_ready),
    .rx_req_valid_i     ('{host.u_top.req0_valid, host.u_top.req1_valid}),
    .rx_req_i           ('{host.u_top.req0, host.u_top.req1}),
    .rx_req_ready_i     ('{host.u_top.req0_ready, host.u_top.req1_ready}),
    .rx_cpl_valid_i     (host.u_top.cpl_valid),
    .rx_cpl_i           (host.u_top.cpl),
    .rx_cpl_bare_valid_i(host.u_top.cpl_bare_valid),
    .rx_cpl_bare_i      (host.u_top.cpl_bare),
    .rx_ats_valid_i     (host.u_top.ats_cpl_valid),
    .rx_ats_i           (host.u_top.ats_cpl),
    .rx_msg_valid_i     (host.u_top.msg_cpl_valid),
    .rx_msg_i           (host.u_top.msg_cpl),
    .rx_posted_count_i  (host.u_top.u_tlp_unpacker.u_plan.posted_count_q)
);

bind tb_fdl_top fdl_tb_props u_props_host_to_dev (
    .clk_i           (clk),
    .tx_rst_ni       (rst_n[HOST]),
    .rx_rst_ni       (rst_n[DEV]),
    .tx_link_i       (host.u_top.link_state),
    .tx_new_take_i   (host.u_top.new_take),
    .tx_new_seq_i    (host.u_top.new_seq),
    .tx_body_i       (host.u_top.flit_body),
    .tx_replay_take_i(host.u_top.replay_take),
    .tx_replay_seq_i (host.u_top.replay_seq),
    .rx_link_i       (dev.u_top.link_state),
    .rx_valid_i      (dev.u_top.rx_flit_valid),
    .rx_ready_i      (dev.u_top.rx_flit_ready),
    .rx_body_i       (dev.u_top.rx_flit),
    .tx_avail_i      (host.u_top.u_credit_manager.u_tx.avail),
    .rx_held_i       (dev.u_top.u_credit_manager.u_rx.held_q),
    .tx_p_valid_i       (host.u_top.p_valid),
    .tx_p_chunk_i       (host.u_top.p_chunk),
    .tx_p_ready_i       (host.u_top.p_ready),
    .tx_np_valid_i      (host.u_top.np_valid),
    .tx_np_tlp_i        (host.u_top.np_tlp),
    .tx_np_ready_i      (host.u_top.np_ready),
    .rx_req_valid_i     ('{dev.u_top.req0_valid, dev.u_top.req1_valid}),
    .rx_req_i           ('{dev.u_top.req0, dev.u_top.req1}),
    .rx_req_ready_i     ('{dev.u_top.req0_ready, dev.u_top.req1_ready}),
    .rx_cpl_valid_i     (dev.u_top.cpl_valid),
    .rx_cpl_i           (dev.u_top.cpl),
    .rx_cpl_bare_valid_i(dev.u_top.cpl_bare_valid),
    .rx_cpl_bare_i      (dev.u_top.cpl_bare),
    .rx_ats_valid_i     (dev.u_top.ats_cpl_valid),
    .rx_ats_i           (dev.u_top.ats_cpl),
    .rx_msg_valid_i     (dev.u_top.msg_cpl_valid),
    .rx_msg_i           (dev.u_top.msg_cpl),
    .rx_posted_count_i  (dev.u_top.u_tlp_unpacker.u_plan.posted_count_q)
);

// Busy bounds of the receive buffer and the message port during a function reset, bound
// into each instance
module fdl_tb_busy_props
  import fdl_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input func_vec_t func_in_reset_i,

    // Receive buffer
    input func_vec_t busy_rxb_i,
    input logic      req0_valid_i,
    input logic      req0_ready_i,
    input rx_beat_t  req0_i,
    input logic      req1_valid_i,
    input logic      req1_ready_i,
    input rx_beat_t  req1_i,
    input logic      cfg_valid_i,
    input rx_beat_t  cfg_i,

    // Message port
    input func_vec_t                busy_msg_i,
    input logic                     msg_tx_valid_i,
    input logic                     msg_tx_ready_i,
    input logic [TLP_HDR_W-1:0]     msg_tx_hdr_i,
    input logic                     msg_rx_valid_i,
    input logic                     msg_rx_ready_i,
    input logic                     misc_valid_i,
    input logic                     misc_ready_i,
    input logic                     msg_cpl_valid_i,
    input logic                     msg_cpl_sop_i,

    // DMA bridge
    input func_vec_t                busy_dma_i,
    input logic                     link_up_i,
    input func_vec_t                ats_enable_i,
    input logic                     awvalid_i,
    input logic                     awready_i,
    input logic [7:0]               awlen_i,
    input logic [2:0]               awsize_i,
    input logic [AXI_USER_W-1:0]    awuser_i,
    input logic                     arvalid_i,
    input logic                     arready_i,
    input logic [7:0]               arlen_i,
    input logic [2:0]               arsize_i,
    input logic [AXI_USER_W-1:0]    aruser_i,
    input logic                     tag_valid_i,
    input logic                     wr_line_valid_i,
    input logic                     wr_line_ready_i,
    input logic                     wr_hdr_valid_i,
    input logic                     wr_hdr_ready_i,
    input logic                     rd_valid_i,
    input logic                     rd_ready_i,

    // Reset walk and invalidation queue of the translation cache
    input func_vec_t                atc_walk_busy_i
);

  localparam int unsigned ArrivalBound = 20;
  localparam int unsigned MsgBusyBound = 315;
  localparam int unsigned MiscWait = 2;
  localparam int unsigned RxWait = 2;
  localparam int unsigned DmaBusyBound = 24;
  localparam int unsigned DmaPortWait = 1;
  localparam int unsigned DmaTagWait = 1;
  localparam int unsigned AtcWalkBound = 3 + 2 * (ATC_SETS + 1) + 1;

  function automatic logic names_function(tlp_hdr_t hdr, int func);
    info_cfg_t cfg;
    info_inv_t inv;
    info_msg_t msg;
    cfg = info_cfg_t'(hdr.info);
    inv = info_inv_t'(hdr.info);
    msg = info_msg_t'(hdr.info);
    case (hdr.tlp_type)
      TLP_CFGRD, TLP_CFGWR: return int'(cfg.target) == func;
      TLP_INV_REQ: return int'(inv.target) == func;
      TLP_MSG, TLP_MSGD: return int'(msg.target) == func;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [FUNC_W-1:0] queue_function(tlp_hdr_t hdr);
    info_msg_t msg;
    info_cpl_t cpl;
    msg = info_msg_t'(hdr.info);
    cpl = info_cpl_t'(hdr.info);
    case (hdr.tlp_type)
      TLP_MSG, TLP_MSGD: return msg.target;
      TLP_INV_REQ, TLP_INV_CPL: return hdr.info[FUNC_W-1:0];
      TLP_CPL, TLP_CPLD: return cpl.completer;
      default: return req_function(hdr.req_id);
    endcase
  endfunction

  function automatic logic [FUNC_W-1:0] config_target(tlp_hdr_t hdr);
    info_cfg_t cfg;
    cfg = info_cfg_t'(hdr.info);
    return cfg.target;
  endfunction

  // Stalls past the waits that the message port's bound takes from its consumers
  int unsigned misc_stall_q;
  int unsigned rx_stall_q;
  logic cpl_start_q;
  logic msg_rules_broken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misc_stall_q <= 0;
      rx_stall_q   <= 0;
      cpl_start_q  <= 1'b0;
    end else begin
      misc_stall_q <= (misc_valid_i && !misc_ready_i) ? misc_stall_q + 1 : 0;
      rx_stall_q   <= (msg_rx_valid_i && !msg_rx_ready_i) ? rx_stall_q + 1 : 0;
      cpl_start_q  <= msg_cpl_valid_i && msg_cpl_sop_i;
    end
  end

  assign msg_rules_broken = (misc_valid_i && !misc_ready_i && misc_stall_q >= MiscWait) ||
      (msg_rx_valid_i && !msg_rx_ready_i && rx_stall_q >= RxWait) ||
      (cpl_start_q && msg_cpl_valid_i && msg_cpl_sop_i);

  // The DMA bridge's bound holds under the rules of its proof: translation off, bursts of at
  // most two full lines, the link up, a tag offered and every offer to the transmit queues
  // taken within one cycle of waiting. A break of any of them turns the check off until the
  // next link up, since link down fails everything the bridge has not started.
  int unsigned tag_stall_q;
  int unsigned line_stall_q;
  int unsigned hdr_stall_q;
  int unsigned rd_stall_q;
  logic dma_rules_held_q;
  logic dma_rules_broken;
  logic link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_stall_q <= 0;
      line_stall_q <= 0;
      hdr_stall_q <= 0;
      rd_stall_q <= 0;
      dma_rules_held_q <= 1'b0;
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up_i;
      tag_stall_q <= tag_valid_i ? 0 : tag_stall_q + 1;
      line_stall_q <= (wr_line_valid_i && !wr_line_ready_i) ? line_stall_q + 1 : 0;
      hdr_stall_q <= (wr_hdr_valid_i && !wr_hdr_ready_i) ? hdr_stall_q + 1 : 0;
      rd_stall_q <= (rd_valid_i && !rd_ready_i) ? rd_stall_q + 1 : 0;
      if (dma_rules_broken) begin
        dma_rules_held_q <= 1'b0;
      end else if (link_up_i && !link_up_q) begin
        dma_rules_held_q <= 1'b1;
      end
    end
  end

  assign dma_rules_broken = ats_enable_i != '0 || !link_up_i ||
      (awvalid_i && awready_i && (awlen_i > 8'd1 || awsize_i != 3'd7)) ||
      (arvalid_i && arready_i && (arlen_i > 8'd1 || arsize_i != 3'd7)) ||
      (!tag_valid_i && tag_stall_q >= DmaTagWait) ||
      (wr_line_valid_i && !wr_line_ready_i && line_stall_q >= DmaPortWait) ||
      (wr_hdr_valid_i && !wr_hdr_ready_i && hdr_stall_q >= DmaPortWait) ||
      (rd_valid_i && !rd_ready_i && rd_stall_q >= DmaPortWait);

  for (genvar func = 0; func < NUM_FUNCTIONS; func++) begin : gen_func
    int unsigned arrival_age_q;
    int unsigned reset_age_q;
    int unsigned msg_age_q;
    logic msg_checked_q;
    logic entered;
    logic cfg_offered;
    logic tx_of_func;
    int unsigned dma_age_q;
    logic dma_taken;

    assign entered = (req0_valid_i && req0_ready_i && req0_i.sop &&
                      names_function(req0_i.hdr, func)) ||
                     (req1_valid_i && req1_ready_i && req1_i.sop &&
                      names_function(req1_i.hdr, func));
    assign cfg_offered = cfg_valid_i && int'(config_target(cfg_i.hdr)) == func;
    assign tx_of_func = msg_tx_valid_i && msg_tx_ready_i &&
        int'(queue_function(tlp_hdr_t'(msg_tx_hdr_i))) == func;

    assign dma_taken = (awvalid_i && awready_i && int'(awuser_i[FUNC_W-1:0]) == func) ||
        (arvalid_i && arready_i && int'(aruser_i[FUNC_W-1:0]) == func);

    // Cycles since the later of the reset's start and the function's last AW or AR taken
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dma_age_q <= 0;
      end else if (!func_in_reset_i[func] || dma_taken) begin
        dma_age_q <= 0;
      end else begin
        dma_age_q <= dma_age_q + 1;
      end
    end

    // A reset is checked against the message port's bound only while the consumers kept
    // to their waits. Its age starts again after each TLP of the function taken on msg_tx.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrival_age_q <= 0;
        reset_age_q   <= 0;
        msg_age_q     <= 0;
        msg_checked_q <= 1'b0;
      end else if (!func_in_reset_i[func]) begin
        arrival_age_q <= 0;
        reset_age_q   <= 0;
        msg_age_q     <= 0;
        msg_checked_q <= 1'b1;
      end else begin
        arrival_age_q <= entered ? 0 : arrival_age_q + 1;
        reset_age_q   <= reset_age_q + 1;
        msg_age_q     <= tx_of_func ? 0 : msg_age_q + 1;
        if (msg_rules_broken) begin
          msg_checked_q <= 1'b0;
        end
      end
    end

    RxbBusyOnlyForArrivalsOrConfig :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        func_in_reset_i[func] && arrival_age_q >= ArrivalBound
        |-> !busy_rxb_i[func] || cfg_offered);

    MsgBusyWithinBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        func_in_reset_i[func] && msg_checked_q && msg_age_q >= MsgBusyBound
        |-> !busy_msg_i[func]);

    DmaBusyWithinBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        func_in_reset_i[func] && dma_rules_held_q && !dma_rules_broken &&
        dma_age_q >= DmaBusyBound
        |-> !busy_dma_i[func]);

    AtcWalkWithinBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        func_in_reset_i[func] && reset_age_q >= AtcWalkBound |-> !atc_walk_busy_i[func]);
  end

endmodule

bind fdl_tb_dut fdl_tb_busy_props u_busy_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .func_in_reset_i(u_top.func_in_reset),
    .busy_rxb_i     (u_top.busy_rxb),
    .req0_valid_i   (u_top.u_rx_buffer.req0_valid_i),
    .req0_ready_i   (u_top.u_rx_buffer.req0_ready_o),
    .req0_i         (u_top.u_rx_buffer.req0_i),
    .req1_valid_i   (u_top.u_rx_buffer.req1_valid_i),
    .req1_ready_i   (u_top.u_rx_buffer.req1_ready_o),
    .req1_i         (u_top.u_rx_buffer.req1_i),
    .cfg_valid_i    (u_top.u_rx_buffer.cfg_valid_o),
    .cfg_i          (u_top.u_rx_buffer.cfg_o),
    .busy_msg_i     (u_top.busy_msg),
    .msg_tx_valid_i (u_top.u_msg_port.msg_tx_valid_i),
    .msg_tx_ready_i (u_top.u_msg_port.msg_tx_ready_o),
    .msg_tx_hdr_i   (u_top.u_msg_port.msg_tx_hdr_i),
    .msg_rx_valid_i (u_top.u_msg_port.msg_rx_valid_o),
    .msg_rx_ready_i (u_top.u_msg_port.msg_rx_ready_i),
    .misc_valid_i   (u_top.u_msg_port.misc_valid_o),
    .misc_ready_i   (u_top.u_msg_port.misc_ready_i),
    .msg_cpl_valid_i(u_top.u_msg_port.msg_cpl_valid_i),
    .msg_cpl_sop_i  (u_top.u_msg_port.msg_cpl_i.sop),
    .busy_dma_i     (u_top.busy_dma),
    .link_up_i      (u_top.link_up),
    .ats_enable_i   (u_top.ats_enable),
    .awvalid_i      (u_top.s_axi_awvalid_i),
    .awready_i      (u_top.s_axi_awready_o),
    .awlen_i        (u_top.s_axi_awlen_i),
    .awsize_i       (u_top.s_axi_awsize_i),
    .awuser_i       (u_top.s_axi_awuser_i),
    .arvalid_i      (u_top.s_axi_arvalid_i),
    .arready_i      (u_top.s_axi_arready_o),
    .arlen_i        (u_top.s_axi_arlen_i),
    .arsize_i       (u_top.s_axi_arsize_i),
    .aruser_i       (u_top.s_axi_aruser_i),
    .tag_valid_i    (u_top.tag_valid),
    .wr_line_valid_i(u_top.dma_wr_line_valid),
    .wr_line_ready_i(u_top.dma_wr_line_ready),
    .wr_hdr_valid_i (u_top.dma_wr_hdr_valid),
    .wr_hdr_ready_i (u_top.dma_wr_hdr_ready),
    .rd_valid_i     (u_top.dma_rd_valid),
    .rd_ready_i     (u_top.dma_rd_ready),
    .atc_walk_busy_i(u_top.u_atc.reset_busy | u_top.u_atc.inv_busy)
);
