// TLP delivery from the flit packer through the unpacker, over a lossless flit channel
//
// The harness plays the transmit queues and the receive units. Each TLP carries its
// number within its stream in the tag, and each payload DW carries that number and its
// own index in the TLP, so the harness can tell loss, duplication, reordering and
// misplaced data apart. The channel hands every flit of the packer to the unpacker
// exactly once and in order, which is what the link proof shows for the flit hand-over.

module fdl_tlp_path_fv
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Posted lane: offer choice and the next two TLPs, should they start
    input logic [1:0] p_offer_i,
    input logic [1:0] p_kind_i [2],
    input logic [6:0] p_len_i  [2],
    input logic [6:0] p_addr_i [2],
    input logic       p_vc_i   [2],

    // Non-posted lane
    input logic       np_offer_i,
    input logic       np_kind_i,
    input logic [6:0] np_len_i,
    input logic [6:0] np_addr_i,
    input logic       np_vc_i,

    // Framer slots, channel delivery and receive backpressure
    input logic slot_i,
    input logic deliver_i,
    input logic req0_ready_i,
    input logic req1_ready_i
);

  localparam int unsigned NumW = 5;
  localparam int unsigned MaxNumber = (1 << NumW) - 1;
  localparam int unsigned ChannelFlits = 2;

  typedef logic [NumW-1:0] number_t;

  // Posted lane kinds
  localparam logic [1:0] KindMwr = 2'd0;
  localparam logic [1:0] KindMsg = 2'd1;
  localparam logic [1:0] KindCpld = 2'd2;
  localparam logic [1:0] KindCpl = 2'd3;

  // Streams: posted requests and completions share the posted lane
  localparam int unsigned StreamP = 0;
  localparam int unsigned StreamCpl = 1;
  localparam int unsigned StreamNp = 2;
  localparam int unsigned NumStreams = 3;

  typedef struct packed {
    logic [1:0] kind;
    logic [6:0] len;
    logic [6:0] addr;
    logic       vc;
    number_t    prior;
  } tlp_desc_t;

  // Reset for the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // -------------------------------------------------------------------------
  // Header and payload as the specification lays them out

  function automatic tlp_type_e type_of(logic np, logic [1:0] kind);
    if (np) begin
      return kind[0] ? TLP_CFGWR : TLP_MRD;
    end
    case (kind)
      KindMwr: return TLP_MWR;
      KindMsg: return TLP_MSG;
      KindCpld: return TLP_CPLD;
      default: return TLP_CPL;
    endcase
  endfunction

  function automatic logic has_payload(logic np, logic [1:0] kind);
    return np ? kind[0] : (kind == KindMwr || kind == KindCpld);
  endfunction

  // Payload length in DWs, zero for a TLP without payload
  function automatic logic [7:0] payload_dw(logic np, tlp_desc_t desc);
    if (!has_payload(np, desc.kind)) return 8'd0;
    if (np) return 8'd1;
    return 8'(desc.len) + 8'd1;
  endfunction

  function automatic logic [4:0] first_dw(logic np, tlp_desc_t desc);
    if (np || desc.kind == KindMsg || desc.kind == KindCpl) return '0;
    return desc.addr[4:0];
  endfunction

  function automatic logic [2:0] line_count(logic np, tlp_desc_t desc);
    logic [8:0] last;
    if (!has_payload(np, desc.kind)) return 3'd1;
    last = 9'(first_dw(np, desc)) + 9'(payload_dw(np, desc)) - 9'd1;
    return 3'(last[8:5]) + 3'd1;
  endfunction

  function automatic tlp_hdr_t build_hdr(logic np, tlp_desc_t desc, number_t number);
    tlp_hdr_t hdr;
    info_cpl_t cpl;
    hdr = '0;
    hdr.tlp_type = type_of(np, desc.kind);
    hdr.vc = desc.vc;
    hdr.tag = TAG_W'(number);
    if (np && !desc.kind[0]) begin
      hdr.len_dw = LEN_W'(desc.len[5:0]) + LEN_W'(1);
      hdr.info = 64'({desc.addr[5:0], 2'b00});
    end else if (np) begin
      hdr.len_dw = LEN_W'(1);
    end else if (desc.kind == KindMwr) begin
      hdr.len_dw = LEN_W'(payload_dw(np, desc));
      hdr.info = 64'({desc.addr, 2'b00});
    end else if (desc.kind == KindCpld) begin
      hdr.len_dw = LEN_W'(payload_dw(np, desc));
      cpl = '0;
      cpl.lower_addr = {desc.addr[4:0], 2'b00};
      hdr.info = cpl;
    end
    return hdr;
  endfunction

  function automatic logic [31:0] payload_word(number_t number, logic [7:0] index);
    return {16'd0, 1'b1, index[6:0], 3'd0, number};
  endfunction

  // One line of payload as the queues hold it: DW j of line k is payload DW
  // 32k + j - first_dw
  function automatic logic [LINE_W-1:0] payload_line(logic np, tlp_desc_t desc, number_t number,
                                                      logic [2:0] line);
    logic [LINE_W-1:0] data;
    logic [9:0] index;
    data = '0;
    for (int j = 0; j < int'(LINE_DW); j++) begin
      index = {2'(line), 5'(j)} - 10'(first_dw(np, desc));
      if ({2'(line), 5'(j)} >= 10'(first_dw(np, desc)) &&
          index < 10'(payload_dw(np, desc))) begin
        data[32*j+:32] = payload_word(number, 8'(index));
      end
    end
    return data;
  endfunction

  // Legal descriptors within the malformed rules
  function automatic logic desc_legal(logic np, tlp_desc_t desc);
    if (np) begin
      return desc.kind[1] == 1'b0 &&
          (desc.kind[0] || 8'(desc.addr[5:0]) + 8'(desc.len[5:0]) + 8'd1 <= 8'd64);
    end
    case (desc.kind)
      KindMwr: return 8'(desc.addr) + 8'(desc.len) + 8'd1 <= 8'd128;
      KindCpld: return desc.len <= 7'd63;
      default: return 1'b1;
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Posted lane: a stream of chunks, the header and then one chunk per line

  logic stream_open_q;
  tlp_desc_t stream_desc_q;
  number_t stream_number_q;
  logic [2:0] stream_line_q;
  number_t [NumStreams-1:0] offered_q;
  number_t [1:0] posted_vc_q;

  logic [1:0] p_valid;
  tx_chunk_t p_chunk[2];
  logic p_ready;

  // An offer not taken is made again from the same inputs, and the stream state
  // has not moved, so it is the same offer
  logic p_held_q;
  logic [1:0] p_held_offer_q, p_offer;
  logic [1:0] p_held_kind_q[2];
  logic [1:0] p_kind[2];
  logic [6:0] p_held_len_q[2];
  logic [6:0] p_len[2];
  logic [6:0] p_held_addr_q[2];
  logic [6:0] p_addr[2];
  logic p_held_vc_q[2];
  logic p_vc[2];

  assign p_offer = p_held_q ? p_held_offer_q : p_offer_i;
  assign p_kind = p_held_q ? p_held_kind_q : p_kind_i;
  assign p_len = p_held_q ? p_held_len_q : p_len_i;
  assign p_addr = p_held_q ? p_held_addr_q : p_addr_i;
  assign p_vc = p_held_q ? p_held_vc_q : p_vc_i;

  // Chunks the stream would offer now
  logic [1:0] chunk_valid;
  tx_chunk_t chunk[2];
  logic [1:0] chunk_new;
  tlp_desc_t chunk_desc[2];
  number_t chunk_number[2];
  logic [1:0] chunk_is_cpl;
  logic next_open;
  tlp_desc_t next_desc;
  number_t next_number;
  logic [2:0] next_line;
  number_t [NumStreams-1:0] next_offered;
  number_t [1:0] next_posted_vc;

  always_comb begin
    logic open;
    tlp_desc_t desc;
    number_t number;
    logic [2:0] line;
    number_t [NumStreams-1:0] offered;
    number_t [1:0] posted_vc;
    logic [7:0] remaining;

    open = stream_open_q;
    desc = stream_desc_q;
    number = stream_number_q;
    line = stream_line_q;
    offered = offered_q;
    posted_vc = posted_vc_q;
    chunk_valid = '0;
    chunk_new = '0;
    chunk_is_cpl = '0;

    for (int c = 0; c < 2; c++) begin
      chunk[c] = '0;
      chunk_desc[c] = '0;
      chunk_number[c] = '0;
      if (!open) begin
        // A new TLP: its header chunk
        desc = '0;
        desc.kind = p_kind[c];
        desc.len = p_len[c];
        desc.addr = p_addr[c];
        desc.vc = p_vc[c];
        chunk_is_cpl[c] = desc.kind[1];
        desc.prior = posted_vc[desc.vc];
        number = chunk_is_cpl[c] ? offered[StreamCpl] : offered[StreamP];
        chunk_valid[c] = desc_legal(1'b0, desc) && number != number_t'(MaxNumber);
        chunk_new[c] = 1'b1;
        chunk[c].data = LINE_W'(build_hdr(1'b0, desc, number));
        chunk[c].dw_count = (DW_IDX_W + 1)'(TLP_HDR_DW);
        chunk[c].sop = 1'b1;
        chunk[c].eop = !has_payload(1'b0, desc.kind);
        open = !chunk[c].eop;
        line = '0;
        if (chunk_is_cpl[c]) begin
          offered[StreamCpl] = offered[StreamCpl] + 1'b1;
        end else begin
          offered[StreamP] = offered[StreamP] + 1'b1;
          posted_vc[desc.vc] = posted_vc[desc.vc] + 1'b1;
        end
      end else begin
        // The next payload line of the open TLP
        chunk_valid[c] = 1'b1;
        remaining = payload_dw(1'b0, desc) + 8'(first_dw(1'b0, desc)) - {line, 5'd0};
        chunk[c].data = payload_line(1'b0, desc, number, line);
        chunk[c].start_dw = (line == '0) ? first_dw(1'b0, desc) : '0;
        chunk[c].dw_count = (remaining >= 8'(LINE_DW)) ?
            (DW_IDX_W + 1)'(LINE_DW) - (DW_IDX_W + 1)'(chunk[c].start_dw) :
            (DW_IDX_W + 1)'(remaining) - (DW_IDX_W + 1)'(chunk[c].start_dw);
        chunk[c].eop = (line + 3'd1 == line_count(1'b0, desc));
        open = !chunk[c].eop;
        line = line + 3'd1;
      end
      chunk_desc[c] = desc;
      chunk_number[c] = number;
      if (c == 0) begin
        next_open = open;
        next_desc = desc;
        next_number = number;
        next_line = line;
        next_offered = offered;
        next_posted_vc = posted_vc;
      end
    end

    // The stream state after one or two chunks are taken
    if (p_valid[1]) begin
      next_open = open;
      next_desc = desc;
      next_number = number;
      next_line = line;
      next_offered = offered;
      next_posted_vc = posted_vc;
    end
  end

  // Descriptor tables, by stream and number, written as header chunks are taken
  tlp_desc_t p_table_q[1<<NumW];
  tlp_desc_t cpl_table_q[1<<NumW];

  logic p_take;
  assign p_valid[0] = p_offer[0] && chunk_valid[0];
  assign p_valid[1] = p_valid[0] && p_offer[1] && chunk_valid[1];
  assign p_chunk = chunk;
  assign p_take = p_valid[0] && p_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
      stream_line_q <= '0;
      offered_q[StreamP] <= '0;
      offered_q[StreamCpl] <= '0;
      posted_vc_q <= '0;
      p_held_q <= 1'b0;
    end else begin
      p_held_q <= p_valid[0] && !p_ready;
      if (p_take) begin
        stream_open_q <= next_open;
        stream_line_q <= next_line;
        offered_q[StreamP] <= next_offered[StreamP];
        offered_q[StreamCpl] <= next_offered[StreamCpl];
        posted_vc_q <= next_posted_vc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    p_held_offer_q <= p_offer;
    p_held_kind_q <= p_kind;
    p_held_len_q <= p_len;
    p_held_addr_q <= p_addr;
    p_held_vc_q <= p_vc;
    if (p_take) begin
      stream_desc_q <= next_desc;
      stream_number_q <= next_number;
    end
    for (int c = 0; c < 2; c++) begin
      if (p_take && p_valid[c] && chunk_new[c]) begin
        if (chunk_is_cpl[c]) begin
          cpl_table_q[chunk_number[c]] <= chunk_desc[c];
        end else begin
          p_table_q[chunk_number[c]] <= chunk_desc[c];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Non-posted lane: one whole TLP at a time. Each notes how many posted requests
  // of its VC the posted lane had handed over in the cycles before, which it must
  // not pass. Every TLP is of function 0.

  logic np_valid, np_ready, np_held_q;
  tx_np_tlp_t np_tlp, np_held_tlp_q;
  tlp_desc_t np_desc, np_held_desc_q, np_take_desc;
  tlp_desc_t np_table_q[1<<NumW];

  always_comb begin
    np_desc = '0;
    np_desc.kind = {1'b0, np_kind_i};
    np_desc.len = np_len_i;
    np_desc.addr = np_addr_i;
    np_desc.vc = np_vc_i;
    np_desc.prior = posted_vc_q[np_vc_i];
  end

  always_comb begin
    if (np_held_q) begin
      np_valid = 1'b1;
      np_tlp = np_held_tlp_q;
      np_take_desc = np_held_desc_q;
    end else begin
      np_valid = np_offer_i && desc_legal(1'b1, np_desc) &&
          offered_q[StreamNp] != number_t'(MaxNumber);
      np_tlp = '0;
      np_tlp.hdr = build_hdr(1'b1, np_desc, offered_q[StreamNp]);
      np_tlp.data = np_kind_i ? payload_word(offered_q[StreamNp], 8'd0) : '0;
      np_take_desc = np_desc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_held_q <= 1'b0;
      offered_q[StreamNp] <= '0;
    end else begin
      np_held_q <= np_valid && !np_ready;
      if (np_valid && np_ready) begin
        offered_q[StreamNp] <= offered_q[StreamNp] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    np_held_tlp_q  <= np_tlp;
    np_held_desc_q <= np_take_desc;
    if (np_valid && np_ready) begin
      np_table_q[offered_q[StreamNp]] <= np_take_desc;
    end
  end

  // -------------------------------------------------------------------------
  // Packer

  logic flit_full, flit_partial, flit_take;
  flit_body_t packer_body;
  xlat_tag_t unused_xlat[3];
  logic [1:0] unused_tx_count;

  fdl_flit_packer u_packer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_state_i  (LINK_UP),
      .p_valid_i     (p_valid),
      .p_chunk_i     (p_chunk),
      .p_ready_o     (p_ready),
      .np_valid_i    (np_valid),
      .np_tlp_i      (np_tlp),
      .np_ready_o    (np_ready),
      .flit_full_o   (flit_full),
      .flit_partial_o(flit_partial),
      .flit_take_i   (flit_take),
      .flit_body_o   (packer_body),
      .xlat_release_o(unused_xlat),
      .tlp_count_o   (unused_tx_count)
  );

  // -------------------------------------------------------------------------
  // Channel: the body follows the take by a cycle, and a take waits for room

  logic body_valid_q;
  logic chan_valid, chan_ready, chan_in_ready;
  logic [$clog2(ChannelFlits+1)-1:0] chan_count;
  flit_body_t chan_body;

  assign flit_take = slot_i && (flit_full || flit_partial) &&
      (int'(chan_count) + int'(body_valid_q) < ChannelFlits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_valid_q <= 1'b0;
    end else begin
      body_valid_q <= flit_take;
    end
  end

  fdl_fifo #(
      .WIDTH($bits(flit_body_t)),
      .DEPTH(ChannelFlits)
  ) u_channel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (body_valid_q),
      .in_ready_o (chan_in_ready),
      .in_data_i  (packer_body),
      .out_valid_o(chan_valid),
      .out_ready_i(chan_ready && deliver_i),
      .out_data_o (chan_body),
      .count_o    (chan_count)
  );

  // -------------------------------------------------------------------------
  // Unpacker

  logic req_valid[2], req_ready[2];
  rx_beat_t req_beat[2];
  logic cpl_valid, cpl_bare_valid, ats_valid, msg_valid;
  rx_cpl_beat_t cpl_beat;
  tlp_hdr_t cpl_bare_hdr;
  rx_beat_t ats_beat, msg_beat;
  credit_free_t credit_free;
  err_event_t err;
  stat_vec_t rx_stat;
  logic [TLP_COUNT_W-1:0] unused_rx_count;
  logic retrain_req;

  assign req_ready[0] = req0_ready_i;
  assign req_ready[1] = req1_ready_i;

  fdl_tlp_unpacker u_unpacker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flit_valid_i    (chan_valid && deliver_i),
      .flit_i          (chan_body),
      .flit_ready_o    (chan_ready),
      .link_down_i     (1'b0),
      .req0_valid_o    (req_valid[0]),
      .req0_o          (req_beat[0]),
      .req0_ready_i    (req_ready[0]),
      .req1_valid_o    (req_valid[1]),
      .req1_o          (req_beat[1]),
      .req1_ready_i    (req_ready[1]),
      .cpl_valid_o     (cpl_valid),
      .cpl_o           (cpl_beat),
      .cpl_bare_valid_o(cpl_bare_valid),
      .cpl_bare_o      (cpl_bare_hdr),
      .ats_cpl_valid_o (ats_valid),
      .ats_cpl_o       (ats_beat),
      .msg_cpl_valid_o (msg_valid),
      .msg_cpl_o       (msg_beat),
      .credit_free_o   (credit_free),
      .err_o           (err),
      .stat_o          (rx_stat),
      .tlp_count_o     (unused_rx_count),
      .retrain_req_o   (retrain_req)
  );

  // -------------------------------------------------------------------------
  // Receive check. A beat counts in the first cycle it is shown, and the request
  // lanes are taken in order of that cycle with lane 0 first, because a pair of
  // lanes shows together and lane 0 holds the earlier start. Completions go in
  // the same way, the first lane before the second.

  localparam int unsigned NumLanes = 4;
  localparam int unsigned LaneCplBare = 3;

  logic [NumLanes-1:0] lane_shown;
  rx_beat_t lane_beat[NumLanes];
  logic [1:0] req_waiting_q;

  for (genvar r = 0; r < 2; r++) begin : gen_req_shown
    assign lane_shown[r] = req_valid[r] && !req_waiting_q[r];
    assign lane_beat[r]  = req_beat[r];
  end
  assign lane_shown[2] = cpl_valid;
  assign lane_beat[2] = cpl_beat.beat;
  assign lane_shown[LaneCplBare] = cpl_bare_valid;
  always_comb begin
    lane_beat[LaneCplBare] = '0;
    lane_beat[LaneCplBare].hdr = cpl_bare_hdr;
    lane_beat[LaneCplBare].sop = 1'b1;
    lane_beat[LaneCplBare].eop = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_waiting_q <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        req_waiting_q[r] <= req_valid[r] && !req_ready[r];
      end
    end
  end

  // Open TLP of each lane
  logic [NumLanes-1:0] lane_open_q, lane_open_d;
  logic [1:0] lane_stream_q[NumLanes];
  logic [1:0] lane_stream_d[NumLanes];
  number_t lane_number_q[NumLanes];
  number_t lane_number_d[NumLanes];
  logic [2:0] lane_line_q[NumLanes];
  logic [2:0] lane_line_d[NumLanes];
  number_t [NumStreams-1:0] seen_q, seen_d;
  number_t [1:0] seen_vc_q, seen_vc_d;

  // Results of the beat checks, per lane
  logic [NumLanes-1:0] ok_stream, ok_order, ok_open, ok_hdr, ok_data, ok_end, ok_ticket;
  logic [NumLanes-1:0] ok_not_passed;

  always_comb begin
    logic [1:0] stream;
    logic np;
    number_t number;
    tlp_desc_t desc;
    logic [2:0] line;
    tlp_hdr_t hdr;
    logic [LINE_W-1:0] expected_line;

    seen_d = seen_q;
    seen_vc_d = seen_vc_q;
    lane_open_d = lane_open_q;
    lane_stream_d = lane_stream_q;
    lane_number_d = lane_number_q;
    lane_line_d = lane_line_q;
    ok_stream = '1;
    ok_order = '1;
    ok_open = '1;
    ok_hdr = '1;
    ok_data = '1;
    ok_end = '1;
    ok_ticket = '1;
    ok_not_passed = '1;

    for (int l = 0; l < int'(NumLanes); l++) begin
      hdr = lane_beat[l].hdr;
      number = number_t'(hdr.tag);
      case (hdr.tlp_type)
        TLP_MWR, TLP_MSG: stream = 2'(StreamP);
        TLP_CPLD, TLP_CPL: stream = 2'(StreamCpl);
        default: stream = 2'(StreamNp);
      endcase
      np = (stream == 2'(StreamNp));
      case (stream)
        2'(StreamP): desc = p_table_q[number];
        2'(StreamCpl): desc = cpl_table_q[number];
        default: desc = np_table_q[number];
      endcase
      if (lane_shown[l] && lane_beat[l].sop) begin
        line = '0;
        ok_open[l] = !lane_open_d[l];
        ok_order[l] = (number == seen_d[stream]);
        seen_d[stream] = seen_d[stream] + 1'b1;
        ok_stream[l] = (l < 2) ? (stream != 2'(StreamCpl)) : (stream == 2'(StreamCpl));
        if (np) begin
          ok_not_passed[l] = (seen_vc_d[hdr.vc] >= desc.prior);
        end
        if (stream == 2'(StreamP)) begin
          seen_vc_d[hdr.vc] = seen_vc_d[hdr.vc] + 1'b1;
        end
      end else begin
        line = lane_line_q[l] + 3'd1;
        ok_open[l] = !lane_shown[l] || (lane_open_q[l] && lane_stream_q[l] == stream &&
                                        lane_number_q[l] == number);
      end
      if (lane_shown[l]) begin
        ok_hdr[l] = (hdr == build_hdr(np, desc, number));
        ok_end[l] = (lane_beat[l].eop == (line + 3'd1 == line_count(np, desc))) &&
            (lane_beat[l].data_valid == has_payload(np, desc.kind));
        expected_line = payload_line(np, desc, number, line);
        for (int j = 0; j < int'(LINE_DW); j++) begin
          if (expected_line[32*j+:32] != '0 && lane_beat[l].data[32*j+:32] != expected_line[32*j+:32]) begin
            ok_data[l] = 1'b0;
          end
        end
        lane_open_d[l] = !lane_beat[l].eop;
        lane_stream_d[l] = stream;
        lane_number_d[l] = number;
        lane_line_d[l] = line;
      end
    end

    // A completion carries the count of posted requests of its VC before it
    ok_ticket[2] = !(lane_shown[2] && lane_beat[2].sop) ||
        cpl_beat.p_ticket == TICKET_W'(cpl_table_q[number_t'(cpl_beat.beat.hdr.tag)].prior);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      seen_vc_q <= '0;
      lane_open_q <= '0;
      for (int l = 0; l < int'(NumLanes); l++) begin
        lane_stream_q[l] <= '0;
        lane_number_q[l] <= '0;
        lane_line_q[l] <= '0;
      end
    end else begin
      seen_q <= seen_d;
      seen_vc_q <= seen_vc_d;
      lane_open_q <= lane_open_d;
      lane_stream_q <= lane_stream_d;
      lane_number_q <= lane_number_d;
      lane_line_q <= lane_line_d;
    end
  end

  // -------------------------------------------------------------------------
  // Properties

  always_comb begin
    if (!init_q) begin
      for (int l = 0; l < int'(NumLanes); l++) begin
        if (lane_shown[l]) begin
          // Each TLP once, whole and in its stream's order, on a lane of its kind
          assert (ok_stream[l]);
          assert (ok_order[l]);
          assert (ok_open[l]);
          assert (ok_hdr[l]);
          assert (ok_data[l]);
          assert (ok_end[l]);
          // No non-posted TLP passes a posted request of its VC taken before it
          assert (ok_not_passed[l]);
        end
      end
      assert (ok_ticket[2]);

      // Only TLPs that were sent
      for (int s = 0; s < int'(NumStreams); s++) begin
        assert (seen_q[s] <= offered_q[s]);
      end

      // Nothing the packer made is rejected
      assert (!ats_valid && !msg_valid);
      assert (!err.valid);
      assert (!credit_free.valid);
      assert (!retrain_req);
      assert (!rx_stat[STAT_MALFORMED]);
    end
  end

  // -------------------------------------------------------------------------
  // Covers. The long ones need more depth than the short ones, so they are a task
  // of their own.

  logic [7:0] flits_in_q;
  logic eight_starts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flits_in_q <= '0;
      eight_starts_q <= 1'b0;
    end else begin
      if (chan_valid && deliver_i && chan_ready) begin
        flits_in_q <= flits_in_q + 1'b1;
      end
      if (u_unpacker.list_valid && u_unpacker.list_in.count == START_COUNT_W'(MAX_STARTS)) begin
        eight_starts_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
`ifdef COVER_LONG
      cover (lane_shown[0] && lane_beat[0].eop && lane_beat[0].hdr.len_dw >= LEN_W'(116));
      cover (eight_starts_q && seen_q[StreamP] + seen_q[StreamNp] >= number_t'(8));
`else
      cover (eight_starts_q);
      cover (lane_shown[2] && lane_beat[2].sop && cpl_beat.p_ticket >= TICKET_W'(2));
      cover (lane_shown[0] && lane_beat[0].sop && lane_beat[0].hdr.tlp_type == TLP_MRD &&
             seen_q[StreamP] != '0);
`endif
    end
  end

  logic unused;
  assign unused = ^{chan_in_ready, ats_beat, msg_beat, flits_in_q};

endmodule
