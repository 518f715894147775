// Monitor of the flits one side hands to its PHY

// Where one TLP lies, by the count of new flits sent since time 0
class fdl_tb_tlp_span;
  tlp_hdr_t hdr;
  bit header_seen;
  int unsigned first_flit;
  int unsigned last_flit;
  int start_dw;
endclass

class fdl_tb_link_mon;
  int side;
  fdl_tb_ref ref_model;

  // Session state
  int next_seq;
  logic [TLP_SPACE_W+5:0] sent_body[int];
  int sent_dw[int];
  logic [31:0] partial_hdr[$];
  int cont_dw;
  int prev_ack_type;
  bit prev_nak_id;

  // Peer limits as delivered to this side, and what this side has sent
  int limit[NUM_CU_SEL];
  bit limit_known[NUM_CU_SEL];
  int consumed[NUM_CU_SEL];
  int shared_limit_max;
  bit shared_used;
  bit dedicated_exhausted;

  // Totals
  int unsigned slots;
  int unsigned flits;
  int unsigned nop_flits;
  int unsigned new_flits;
  int unsigned replay_flits;
  int unsigned tlps;
  int unsigned snak_count;
  int unsigned gbn_count;
  int unsigned filler_violations;
  int unsigned filler_short;
  int unsigned filler_flits;
  int filler_start_dw;

  // Naks as first seen, replays per sequence number, starts of the last two new flits
  int nak_types[$];
  int nak_seqs[$];
  longint unsigned nak_cycles[$];
  int replays_of[int];
  int most_replays;
  int first_start_now;
  int first_start_before;
  int unsigned rewinds;
  int last_payload_seq;
  bit last_payload_replayed;

  // Last ack or nak sequence this side sent in the session, TLP starts per new
  // flit, and the spans of TLPs while a test keeps them
  bit ack_sent;
  int last_ack_seq;
  int unsigned flits_by_starts[9];
  bit keep_spans;
  fdl_tb_tlp_span spans[$];
  fdl_tb_tlp_span open_span;

  // Start of the TLP being parsed, and TLPs by the number of flits they touch
  // (index 4 counts four or more)
  int unsigned tlp_first_flit;
  int tlp_start_dw;
  int tlp_start_seq;
  int unsigned tlps_by_flits[5];
  int unsigned straddle_violations;

  // Flit headers as this side sent them, with their cycles, while a test keeps them
  bit keep_headers;
  flit_hdr_t sent_headers[$];
  longint unsigned sent_header_cycles[$];

  // MWr headers and the cycles they were sent in, while keep_writes is set
  bit keep_writes;
  tlp_hdr_t write_headers[$];
  longint unsigned write_cycles[$];

  // Read requests by tag, and the cycle of the last configuration write
  int tag_uses[int];
  int tag_of_addr[longint unsigned];
  longint unsigned last_cfg_write;

  // Measurement window
  bit measuring;
  longint unsigned window_start;
  longint unsigned window_slots;
  longint unsigned window_flits;
  longint unsigned window_nop;
  longint unsigned window_tlp_dw;

  bit filler_check;
  int filler_margin = 24;
  // TLPs picked but not yet on the wire hold credits this monitor cannot see,
  // so a write counts as eligible only with this much to spare
  localparam int PIPELINE_LINES = 24;
  localparam int PIPELINE_HEADERS = 18;
  localparam int MSG_TAG_BASE_INT = int'(MSG_TAG_BASE);

  function new(int side, fdl_tb_ref ref_model);
    this.side = side;
    this.ref_model = ref_model;
    new_session();
  endfunction

  function void new_session();
    next_seq = 0;
    sent_body.delete();
    sent_dw.delete();
    partial_hdr.delete();
    cont_dw = 0;
    prev_ack_type = int'(ACK_ACK);
    prev_nak_id = 0;
    ack_sent = 0;
    open_span = null;
    replays_of.delete();
    first_start_now = int'(FIRST_START_NONE);
    first_start_before = int'(FIRST_START_NONE);
    for (int i = 0; i < NUM_CU_SEL; i++) begin
      limit_known[i] = 0;
      consumed[i] = 0;
    end
  endfunction

  function bit limits_complete();
    for (int i = 0; i < NUM_CU_SEL; i++) if (!limit_known[i]) return 0;
    return 1;
  endfunction

  function void on_limit(flit_hdr_t hdr);
    int sel;
    if (!hdr.cu_valid || int'(hdr.cu_sel) >= NUM_CU_SEL) return;
    sel = int'(hdr.cu_sel);
    limit[sel] = int'(hdr.cu_value);
    limit_known[sel] = 1;
    if (sel == int'(CU_SH_DATA) && available(sel) > shared_limit_max)
      shared_limit_max = available(sel);
  endfunction

  function int available(int sel);
    int left;
    if (!limit_known[sel]) return 0;
    left = (limit[sel] - consumed[sel]) & 32'hFFF;
    return (left >= 2048) ? 0 : left;
  endfunction

  function bit dedicated_fits(int vc, int lines);
    return available(vc * 4) >= 1 && available(vc * 4 + 1) >= lines;
  endfunction

  function void on_slot();
    slots++;
    if (measuring) window_slots++;
  endfunction

  function void start_window();
    measuring = 1;
    window_start = cycle;
    window_slots = 0;
    window_flits = 0;
    window_nop = 0;
    window_tlp_dw = 0;
  endfunction

  function real efficiency();
    if (window_slots == 0) return 0.0;
    return real'(window_tlp_dw) / (real'(window_slots) * real'(TLP_SPACE_DW));
  endfunction

  function void on_tx(logic [FLIT_W-1:0] wire_flit, bit link_up);
    logic [FLIT_W-1:0] logical;
    flit_hdr_t hdr;
    int used;
    bit has_filler;
    logical = deinterleave(wire_flit);
    hdr = flit_header(logical);
    flits++;
    if (keep_headers) begin
      sent_headers.push_back(hdr);
      sent_header_cycles.push_back(cycle);
    end
    tb_check(parity_bytes_zero(wire_flit), $sformatf(
             "%s sent nonzero FEC parity bytes", side_name(side)));
    tb_check(logical[8*FEC_DATA_BYTES+:48] == '0 && wire_flit == interleave(logical), $sformatf(
             "%s flit bytes outside the FEC groups", side_name(side)));
    tb_check(flit_crc_ok(logical), $sformatf(
             "%s sent a flit with a bad CRC (seq %0d)", side_name(side), hdr.seq));
    track_naks(hdr);
    used = 0;
    has_filler = 0;
    if (hdr.flit_type == FLIT_NOP) begin
      nop_flits++;
      has_filler = 1;
      filler_start_dw = 0;
      // During a replay the next flit to go may be an old one, so a NOP flit
      // may carry any sequence number of the replay window
      tb_check(int'(hdr.seq) == next_seq || in_window(int'(hdr.seq)), $sformatf(
               "%s NOP flit carries seq %0d, next is %0d", side_name(side), hdr.seq, next_seq));
      tb_check(hdr.first_start == FIRST_START_NONE && flit_dw(logical, 0) [7:0] == 8'h00, $sformatf(
               "%s NOP flit with a TLP start", side_name(side)));
      if (measuring) window_nop++;
    end else if (hdr.flit_type == FLIT_PAYLOAD) begin
      if (int'(hdr.seq) == next_seq) begin
        new_flits++;
        last_payload_replayed = 0;
        first_start_before = first_start_now;
        first_start_now = int'(hdr.first_start);
        used = parse(logical, hdr, has_filler);
        sent_body[next_seq] = {hdr.first_start, logical[8*TLP_SPACE_OFFSET+:TLP_SPACE_W]};
        sent_dw[next_seq] = used;
        next_seq = (next_seq + 1) % SEQ_MOD;
      end else begin
        int distance;
        replay_flits++;
        if (!last_payload_replayed || int'(hdr.seq) != (last_payload_seq + 1) % SEQ_MOD) rewinds++;
        last_payload_replayed = 1;
        replays_of[int'(hdr.seq)] = replays_of.exists(int'(hdr.seq)) ? replays_of[int'(hdr.seq)] + 1 : 1;
        if (replays_of[int'(hdr.seq)] > most_replays) most_replays = replays_of[int'(hdr.seq)];
        distance = (next_seq - int'(hdr.seq) + SEQ_MOD) % SEQ_MOD;
        tb_check(
            distance >= 1 && distance <= REPLAY_DEPTH && sent_body.exists(int'(hdr.seq)), $sformatf(
            "%s replayed seq %0d that was never sent (next %0d)", side_name(side), hdr.seq, next_seq
            ));
        if (sent_body.exists(int'(hdr.seq))) begin
          tb_check(
              sent_body[int'(hdr.seq)] ==
                   {hdr.first_start, logical[8*TLP_SPACE_OFFSET+:TLP_SPACE_W]},
              $sformatf("%s replayed seq %0d with other contents", side_name(side), hdr.seq));
          used = sent_dw[int'(hdr.seq)];
        end
      end
      last_payload_seq = int'(hdr.seq);
    end else begin
      tb_error($sformatf("%s sent flit type %0d", side_name(side), hdr.flit_type));
    end
    if (measuring) begin
      window_flits++;
      window_tlp_dw += longint'(used);
    end
    if (has_filler && link_up) check_filler(hdr);
  endfunction

  // The new flit just parsed lies inside a TLP that started in the flit before and
  // ends in the flit after
  function bit middle_of_three();
    return first_start_now == int'(FIRST_START_NONE) &&
        first_start_before != int'(FIRST_START_NONE) && partial_hdr.size() == 0 &&
        cont_dw >= 1 && cont_dw <= TLP_SPACE_DW;
  endfunction

  function bit in_window(int seq);
    int distance;
    distance = (next_seq - seq + SEQ_MOD) % SEQ_MOD;
    return distance >= 1 && distance <= REPLAY_DEPTH && sent_body.exists(seq);
  endfunction

  function void track_naks(flit_hdr_t hdr);
    if (hdr.ack_type != ACK_ACK &&
        (prev_ack_type == int'(ACK_ACK) || hdr.nak_id != prev_nak_id)) begin
      nak_types.push_back(int'(hdr.ack_type));
      nak_seqs.push_back(int'(hdr.ack_seq));
      nak_cycles.push_back(cycle);
      if (hdr.ack_type == ACK_SNAK) snak_count++;
      else if (hdr.ack_type == ACK_GBN) gbn_count++;
      else tb_error($sformatf("%s sent ack type %0d", side_name(side), hdr.ack_type));
    end
    prev_ack_type = int'(hdr.ack_type);
    prev_nak_id   = hdr.nak_id;

    ack_sent = 1;
    last_ack_seq = int'(hdr.ack_seq);
  endfunction

  // Filler is only legal while no TLP is eligible
  function void check_filler(flit_hdr_t hdr);
    fdl_tb_txn write;
    int vc;
    int lines;
    if (!filler_check || !limits_complete()) return;
    filler_flits++;
    if (!dedicated_fits(
            0, MAX_TLP_LINES
        ) && !dedicated_fits(
            1, MAX_TLP_LINES
        ) && available(
            int'(CU_SH_DATA)
        ) < MAX_TLP_LINES)
      filler_short++;
    write = ref_model.waiting_write(side, longint'(cycle), filler_margin, vc, lines);
    if (write == null || !dedicated_fits(
            vc, lines + PIPELINE_LINES
        ) || available(
            vc * 4
        ) < 1 + PIPELINE_HEADERS)
      return;

    // A write that would straddle a fourth flit may not start in the filler's place
    if (filler_start_dw + TLP_HDR_DW + write.block_dw(write.tlps_on_wire) > 3 * TLP_SPACE_DW)
      return;
    filler_violations++;
    if (filler_violations <= 5) begin
      tb_error($sformatf(
               "%s placed NOP filler (seq %0d) while a queued TLP had credits: %s",
               side_name(
                   side
               ),
               hdr.seq,
               write.describe()
               ));
    end
  endfunction

  function int parse(logic [FLIT_W-1:0] logical, flit_hdr_t hdr, output bit has_filler);
    int pos;
    int used;
    int starts;
    int first_found;
    pos = 0;
    used = 0;
    starts = 0;
    first_found = int'(FIRST_START_NONE);
    has_filler = 0;
    while (partial_hdr.size() > 0 && partial_hdr.size() < TLP_HDR_DW && pos < TLP_SPACE_DW) begin
      partial_hdr.push_back(flit_dw(logical, pos));
      pos++;
      used++;
    end
    if (partial_hdr.size() == TLP_HDR_DW) header_done();
    while (pos < TLP_SPACE_DW) begin
      int take;
      if (cont_dw > 0) begin
        take = (cont_dw < TLP_SPACE_DW - pos) ? cont_dw : TLP_SPACE_DW - pos;
        pos += take;
        used += take;
        cont_dw -= take;
        continue;
      end
      if (partial_hdr.size() > 0) break;
      if (flit_dw(logical, pos) [7:0] == 8'h00) begin
        has_filler = 1;
        filler_start_dw = pos;
        break;
      end
      if (starts == 0) first_found = pos;
      starts++;
      tlp_first_flit = new_flits;
      tlp_start_dw = pos;
      tlp_start_seq = int'(hdr.seq);
      if (keep_spans) begin
        open_span = new();
        open_span.first_flit = new_flits;
        open_span.last_flit = '1;
        open_span.start_dw = pos;
        spans.push_back(open_span);
      end
      while (partial_hdr.size() < TLP_HDR_DW && pos < TLP_SPACE_DW) begin
        partial_hdr.push_back(flit_dw(logical, pos));
        pos++;
        used++;
      end
      if (partial_hdr.size() == TLP_HDR_DW) header_done();
    end
    tb_check(int'(hdr.first_start) == first_found, $sformatf(
             "%s seq %0d first_start %0d, first TLP starts at %0d",
             side_name(
                 side
             ),
             hdr.seq,
             hdr.first_start,
             first_found
             ));
    tb_check(starts <= 8, $sformatf("%s seq %0d starts %0d TLPs", side_name(side), hdr.seq, starts
             ));
    if (starts <= 8) flits_by_starts[starts]++;
    return used;
  endfunction

  function void header_done();
    tlp_hdr_t tlp;
    tlp = tlp_hdr_t'({partial_hdr[3], partial_hdr[2], partial_hdr[1], partial_hdr[0]});
    partial_hdr.delete();
    cont_dw = tlp_has_data(tlp.tlp_type) ? int'(tlp.len_dw) : 0;
    tlps++;
    check_straddle(tlp);
    if (open_span != null) begin
      open_span.hdr = tlp;
      open_span.header_seen = 1;
      open_span.last_flit = open_span.first_flit +
          int'((open_span.start_dw + TLP_HDR_DW + cont_dw - 1) / TLP_SPACE_DW);
      open_span = null;
    end
    if (tlp.tlp_type == TLP_CFGWR) last_cfg_write = cycle;
    if (keep_writes && tlp.tlp_type == TLP_MWR) begin
      write_headers.push_back(tlp);
      write_cycles.push_back(cycle);
    end
    if (tlp.tlp_type == TLP_MRD) begin
      info_mem_t mem;
      mem = info_mem_t'(tlp.info);
      tag_uses[int'(tlp.tag)] = tag_uses.exists(int'(tlp.tag)) ? tag_uses[int'(tlp.tag)] + 1 : 1;
      tag_of_addr[{mem.addr_dw, 2'b00}] = int'(tlp.tag);
    end
    check_tlp(tlp);
    take_credits(tlp);
    ref_model.on_wire_tlp(side, tlp);
  endfunction

  // The TLP's DWs run on from its start through the TLP space of the next new
  // flits, so its start and length give the flits it touches
  function void check_straddle(tlp_hdr_t tlp);
    int touched;
    touched = (tlp_start_dw + TLP_HDR_DW + cont_dw - 1) / TLP_SPACE_DW + 1;
    tlps_by_flits[(touched < 4) ? touched : 4]++;
    check_count++;
    if (touched <= 3) return;
    straddle_violations++;
    if (straddle_violations <= 3) begin
      tb_error($sformatf(
               "%s TLP type %02h len %0d starts at DW %0d of seq %0d and ends %0d flits after it, but a TLP may straddle at most three flits",
               side_name(
                   side
               ),
               tlp.tlp_type,
               tlp.len_dw,
               tlp_start_dw,
               tlp_start_seq,
               touched - 1
               ));
    end
  endfunction

  function string straddle_summary();
    return $sformatf(
        "%s: TLPs over one flit %0d, two %0d, three %0d, four or more %0d",
        side_name(
            side
        ),
        tlps_by_flits[1],
        tlps_by_flits[2],
        tlps_by_flits[3],
        tlps_by_flits[4]
    );
  endfunction

  function void check_tlp(tlp_hdr_t tlp);
    info_mem_t mem;
    longint unsigned offset;
    string name;
    name = $sformatf("%s TLP type %02h len %0d tag %0d", side_name(side), tlp.tlp_type, tlp.len_dw,
                     tlp.tag);
    tb_check(tlp.rsvd0 == 0 && tlp.rsvd1 == 0 && tlp.req_id[15:6] == 0, {
             name, ": reserved header bits set"});
    mem = info_mem_t'(tlp.info);
    offset = {mem.addr_dw, 2'b00};
    unique case (tlp.tlp_type)
      TLP_MWR: begin
        tb_check(
            tlp.len_dw >= 1 && int'(tlp.len_dw) <= MAX_PAYLOAD_DW &&
                 (offset & 511) + longint'(tlp.len_dw) * 4 <= 512,
            {name, ": memory write too long or across 512 bytes"});
        tb_check(tlp.len_dw != 1 || tlp.last_be == 0, {name, ": last_be set on a one-DW write"});
        tb_check(tlp.first_be != 0, {name, ": first_be empty"});
      end
      TLP_MRD: begin
        tb_check(
            tlp.len_dw >= 1 && int'(tlp.len_dw) * 4 <= MAX_READ_BYTES &&
                 (offset & 255) + longint'(tlp.len_dw) * 4 <= 256,
            {name, ": read too long or across 256 bytes"});
        tb_check(
            int'(tlp.tag) < MSG_TAG_BASE_INT + NUM_MSG_TAGS &&
                 !(tlp.tag >= ATS_TAG_BASE && tlp.tag < MSG_TAG_BASE),
            {name, ": read tag out of range"});
      end
      TLP_CFGWR: tb_check(tlp.len_dw == 1, {name, ": configuration write not one DW"});
      TLP_CPL, TLP_CPLD:
      tb_check(int'(tlp.tag) < MSG_TAG_BASE_INT + NUM_MSG_TAGS, {name, ": completion tag"});
      TLP_MSGD: tb_check(tlp.len_dw >= 1 && tlp.len_dw <= 16, {name, ": message too long"});
      TLP_CFGRD, TLP_TRANS_REQ, TLP_MSG, TLP_INV_REQ, TLP_INV_CPL: ;
      default: tb_error({name, ": unknown type"});
    endcase
  endfunction

  function void take_credits(tlp_hdr_t tlp);
    tlp_class_e cls;
    int hdr_sel;
    int lines;
    info_mem_t mem;
    longint unsigned addr;
    cls = tlp_class(tlp.tlp_type);
    if (cls != CLASS_P && cls != CLASS_NP) return;
    lines = 0;
    if (tlp.tlp_type == TLP_MWR) begin
      mem   = info_mem_t'(tlp.info);
      addr  = {mem.addr_dw, 2'b00};
      lines = lines_touched(addr, addr + longint'(tlp.len_dw) * 4 - 1);
    end else if (tlp_has_data(tlp.tlp_type)) begin
      lines = 1;
    end
    hdr_sel = tlp.sh ? int'(CU_SH_HDR) : int'(tlp.vc) * 4 + ((cls == CLASS_NP) ? 2 : 0);
    if (tlp.sh) shared_used = 1;
    consume(hdr_sel, 1, tlp);
    if (lines > 0) consume(hdr_sel + 1, lines, tlp);
    if (!tlp.sh && cls == CLASS_P && !dedicated_fits(int'(tlp.vc), MAX_TLP_LINES))
      dedicated_exhausted = 1;
  endfunction

  function void consume(int sel, int count, tlp_hdr_t tlp);
    consumed[sel] = (consumed[sel] + count) & 32'hFFF;
    if (!limit_known[sel]) begin
      tb_error(
          $sformatf(
          "%s sent TLP type %02h before it had credit limit %0d", side_name(side), tlp.tlp_type, sel
          ));
      return;
    end
    check_count++;
    if (((limit[sel] - consumed[sel]) & 32'hFFF) >= 2048) begin
      tb_error($sformatf(
               "%s overran credit counter %0d (limit %0d, consumed %0d) with TLP type %02h",
               side_name(
                   side
               ),
               sel,
               limit[sel],
               consumed[sel],
               tlp.tlp_type
               ));
    end
  endfunction

  function string filler_summary();
    return $sformatf(
        "%s: %0d flits with filler, %0d of them while no posted credits were left for a 512-byte write",
        side_name(
            side
        ),
        filler_flits,
        filler_short
    );
  endfunction

  function string summary();
    return $sformatf(
        "%s: %0d flits (%0d new, %0d replayed, %0d NOP), %0d TLPs, %0d selective naks, %0d go-back-N naks",
        side_name(
            side
        ),
        flits,
        new_flits,
        replay_flits,
        nop_flits,
        tlps,
        snak_count,
        gbn_count
    );
  endfunction
endclass
