// Unit testbench of the TLP unpacker against its own packing model

module tb_fdl_tlp_unpacker;
  import fdl_pkg::*;

  localparam int FlitDw = 59;
  localparam int NoStart = 63;
  localparam int MaxStarts = 8;
  localparam int MaxFlitsPerTlp = 3;

  typedef enum int {
    KIND_REQ,
    KIND_CPL,
    KIND_ATS,
    KIND_MSG,
    KIND_BAD,
    KIND_LOST
  } kind_e;

  class tlp_item;
    tlp_hdr_t hdr;
    logic [31:0] payload[];
    kind_e kind;
    bit has_data;
    int wire_dw;
    int ticket;
    int num_beats;
    logic [LINE_W-1:0] lines[];
    // Where its header starts, and whether its last beat left or its drop
    // was logged
    int first_flit;
    int start_dw;
    bit done;
  endclass

  // ------------------------------------------------------------------
  // Reference rules, written from the wire format

  function automatic bit type_known(logic [7:0] t);
    return t inside {8'h01, 8'h04, 8'h0A, 8'h10, 8'h30, 8'h31, 8'h32, 8'h41, 8'h44, 8'h4A, 8'h70};
  endfunction

  function automatic bit type_posted(logic [7:0] t);
    return t inside {8'h41, 8'h30, 8'h70, 8'h31, 8'h32};
  endfunction

  function automatic bit type_cpl(logic [7:0] t);
    return t inside {8'h0A, 8'h4A};
  endfunction

  function automatic int first_dw_in_line(tlp_hdr_t h);
    if (h.tlp_type == TLP_MWR || h.tlp_type == TLP_MRD) return int'(h.info[6:2]);
    if (h.tlp_type == TLP_CPLD) return int'(h.info[15:11]);
    return 0;
  endfunction

  function automatic bit is_malformed(tlp_hdr_t h);
    int len = int'(h.len_dw);
    int low7 = int'(h.info[8:2]);
    int low6 = int'(h.info[7:2]);
    logic [7:0] t = h.tlp_type;
    if (!type_known(t)) return 1;
    if (t[6] && len == 0) return 1;
    if (t == 8'h41 && (len > 128 || low7 + len > 128)) return 1;
    if (t == 8'h01 && (len > 64 || low6 + len > 64)) return 1;
    if (t == 8'h44 && len != 1) return 1;
    if (type_cpl(t) && int'(h.tag) >= 576) return 1;
    if (t == 8'h4A && len > 64) return 1;
    if (t == 8'h70 && len > 16) return 1;
    return 0;
  endfunction

  function automatic kind_e kind_of(tlp_hdr_t h);
    if (is_malformed(h)) return KIND_BAD;
    if (type_cpl(h.tlp_type)) begin
      if (int'(h.tag) < 512) return KIND_CPL;
      if (int'(h.tag) < 544) return KIND_ATS;
      return KIND_MSG;
    end
    return KIND_REQ;
  endfunction

  // Payload placed on address-aligned lines
  function automatic void build_lines(tlp_item item);
    int first, count;
    if (!item.has_data) begin
      item.num_beats = 1;
      item.lines = new[1];
      item.lines[0] = '0;
      return;
    end
    first = first_dw_in_line(item.hdr);
    count = (first + item.payload.size() - 1) / 32 + 1;
    item.num_beats = count;
    item.lines = new[count];
    foreach (item.lines[i]) item.lines[i] = '0;
    foreach (item.payload[j]) begin
      item.lines[(first+j)/32][32*((first+j)%32)+:32] = item.payload[j];
    end
  endfunction

  // ------------------------------------------------------------------
  // Random TLP mix

  int unsigned seed;
  int num_tlps;
  int tiny_bias;
  bit aligned;
  bit bulk;
  int min_rate_pct;
  tlp_item all_tlps[$];

  function automatic logic [31:0] rnd32();
    return $urandom();
  endfunction

  function automatic tlp_item make_tlp(bit burst_tiny);
    tlp_item item = new();
    int pick;
    int len;
    int off;
    bit make_bad;
    logic [7:0] t;

    item.hdr = tlp_hdr_t'({rnd32(), rnd32(), rnd32(), rnd32()});
    item.hdr.req_id[15:6] = '0;
    make_bad = ($urandom_range(99) < 6);
    pick = burst_tiny ? $urandom_range(2) : $urandom_range(99);

    if (bulk && !burst_tiny) begin
      t = (pick < 40) ? 8'h41 : (pick < 70) ? 8'h01 : 8'h4A;
    end else if (burst_tiny) begin
      t = (pick == 0) ? 8'h01 : (pick == 1) ? 8'h04 : 8'h0A;
    end else if (pick < 30) t = 8'h41;
    else if (pick < 48) t = 8'h01;
    else if (pick < 60) t = 8'h4A;
    else if (pick < 64) t = 8'h0A;
    else if (pick < 68) t = 8'h04;
    else if (pick < 72) t = 8'h44;
    else if (pick < 76) t = 8'h10;
    else if (pick < 80) t = 8'h30;
    else if (pick < 86) t = 8'h70;
    else if (pick < 90) t = 8'h31;
    else if (pick < 93) t = 8'h32;
    else t = 8'h4A;
    item.hdr.tlp_type = tlp_type_e'(t);

    unique case (t)
      8'h41: begin
        len = aligned ? 32 * $urandom_range(1, 4) : $urandom_range(1, 128);
        off = aligned ? 0 : $urandom_range(0, 128 - len);
        item.hdr.info[8:2] = 7'(off);
      end
      8'h01: begin
        len = $urandom_range(1, 64);
        off = $urandom_range(0, 64 - len);
        item.hdr.info[7:2] = 6'(off);
      end
      8'h4A: begin
        len = aligned ? 32 * $urandom_range(1, 2) : $urandom_range(1, 64);
        off = aligned ? 0 : $urandom_range(0, 31);
        if (off + len > 64) off = 64 - len;
        item.hdr.info[15:11] = 5'(off);
      end
      8'h44:   len = 1;
      8'h70:   len = $urandom_range(1, 16);
      default: len = $urandom_range(0, 1023);
    endcase
    item.hdr.len_dw = LEN_W'(len);

    if (type_cpl(t)) begin
      item.hdr.tag = TAG_W'($urandom_range(0, 575));
    end

    if (make_bad && !burst_tiny) begin
      unique case ($urandom_range(
          6
      ))
        0: item.hdr.tlp_type = tlp_type_e'(($urandom_range(1) ? 8'h62 : 8'h22));
        1: if (t[6]) item.hdr.len_dw = '0;
 else item.hdr.tlp_type = tlp_type_e'(8'h03);
        2: begin
          item.hdr.tlp_type = TLP_MWR;
          item.hdr.len_dw   = LEN_W'($urandom_range(100, 300));
        end
        3: begin
          item.hdr.tlp_type = TLP_MRD;
          item.hdr.len_dw = LEN_W'($urandom_range(2, 64));
          item.hdr.info[7:2] = 6'(64 - int'(item.hdr.len_dw) + 1 + $urandom_range(0, 5));
        end
        4: begin
          item.hdr.tlp_type = TLP_CFGWR;
          item.hdr.len_dw   = LEN_W'($urandom_range(2, 4));
        end
        default: begin
          item.hdr.tlp_type = ($urandom_range(1) ? TLP_CPL : TLP_CPLD);
          item.hdr.len_dw = LEN_W'($urandom_range(1, 8));
          item.hdr.tag = TAG_W'($urandom_range(576, 1023));
        end
      endcase
    end

    item.has_data = item.hdr.tlp_type[6];
    item.wire_dw  = 4 + (item.has_data ? int'(item.hdr.len_dw) : 0);
    item.payload  = new[item.has_data ? int'(item.hdr.len_dw) : 0];
    foreach (item.payload[j]) item.payload[j] = rnd32();
    item.kind = kind_of(item.hdr);
    build_lines(item);
    return item;
  endfunction

  // ------------------------------------------------------------------
  // Shaped streams for the drain rate: only TLPs that the transmitter sends

  string shape;

  function automatic tlp_item new_item(logic [7:0] t, int len);
    tlp_item item = new();
    item.hdr = tlp_hdr_t'({rnd32(), rnd32(), rnd32(), rnd32()});
    item.hdr.req_id[15:6] = '0;
    item.hdr.tlp_type = tlp_type_e'(t);
    item.hdr.len_dw = LEN_W'(len);
    if (type_cpl(t)) item.hdr.tag = TAG_W'($urandom_range(0, 575));
    return item;
  endfunction

  function automatic tlp_item finish_item(tlp_item item);
    item.has_data = item.hdr.tlp_type[6];
    item.wire_dw  = 4 + (item.has_data ? int'(item.hdr.len_dw) : 0);
    item.payload  = new[item.has_data ? int'(item.hdr.len_dw) : 0];
    foreach (item.payload[j]) item.payload[j] = rnd32();
    item.kind = kind_of(item.hdr);
    build_lines(item);
    return item;
  endfunction

  // A write at any DW offset that keeps it inside its 512-byte block
  function automatic tlp_item make_write(int len);
    tlp_item item = new_item(8'h41, len);
    item.hdr.info[8:2] = 7'($urandom_range(0, 128 - len));
    return finish_item(item);
  endfunction

  // A completion with data for a read inside one 256-byte block
  function automatic tlp_item make_cpl_data(int len);
    tlp_item item = new_item(8'h4A, len);
    int off = $urandom_range(0, 64 - len);
    item.hdr.info[15:11] = 5'(off % 32);
    return finish_item(item);
  endfunction

  function automatic tlp_item make_bare();
    tlp_item item;
    int pick = $urandom_range(6);
    logic [7:0] types[7] = '{8'h01, 8'h04, 8'h10, 8'h30, 8'h31, 8'h32, 8'h0A};
    item = new_item(types[pick], $urandom_range(1, 64));
    if (types[pick] == 8'h01) item.hdr.info[7:2] = 6'($urandom_range(0, 64 - int'(item.hdr.len_dw)));
    return finish_item(item);
  endfunction

  function automatic tlp_item make_one_dw();
    tlp_item item;
    unique case ($urandom_range(3))
      0: item = make_write(1);
      1: item = finish_item(new_item(8'h44, 1));
      2: item = make_cpl_data(1);
      default: item = finish_item(new_item(8'h70, 1));
    endcase
    return item;
  endfunction

  // One group of TLPs of the shape, packed back to back
  function automatic void add_group(string kind);
    tlp_item group[$];
    unique case (kind)
      "dense": group.push_back(make_write($urandom_range(16, 128)));
      "dense_cpl": begin
        if ($urandom_range(1)) group.push_back(make_write($urandom_range(16, 128)));
        else group.push_back(make_cpl_data($urandom_range(16, 64)));
      end
      "long": begin
        // Start the 512-byte write late enough in a flit that it spans three
        while (fill < 30) pack_item(make_one_dw());
        group.push_back(make_write(128));
        repeat ($urandom_range(1, 12)) group.push_back(make_one_dw());
      end
      "headers": begin
        repeat (MaxStarts - starts) group.push_back(make_bare());
      end
      default: ;
    endcase
    foreach (group[i]) pack_item(group[i]);
    if (kind == "headers") close_flit();
  endfunction

  function automatic void make_shaped_stream();
    string kinds[4] = '{"dense", "dense_cpl", "long", "headers"};
    while (all_tlps.size() < num_tlps) begin
      if (shape == "mix") add_group(kinds[$urandom_range(3)]);
      else add_group(shape);
    end
  endfunction

  // ------------------------------------------------------------------
  // Packing model

  typedef struct packed {
    logic [5:0] first_start;
    logic [FlitDw-1:0][31:0] dws;
  } tb_flit_t;

  tb_flit_t flits[$];
  tb_flit_t building;
  int fill;
  int starts;

  int eight_start_flits, three_flit_tlps, straddled_headers;

  // With +overfull=P a flit that has eight starts gets up to six more with
  // probability P percent. Those break the packing rule and are lost, and the
  // flit is logged once as malformed without a function.
  int overfull_pct;
  int extra_starts;
  int overfull_flits;

  // With +retrain one flit near 30% of the first stream is overfull, and the
  // test drains, checks the credits and takes the link down once the
  // unpacker asks for a retrain. +forced_overfull=N makes N such flits, the
  // next one 15% further on. With +retrain_cut=C the link goes down C cycles
  // after the last of them is taken, or with +cut_from=first_out C cycles
  // after the first of its own TLPs has left, which puts the flit in the
  // window. Some of its TLPs must still be inside then. The next stream has
  // no overfull flit, so any retrain request in that session is stale.
  bit retrain_mode;
  int forced_overfull;
  int forced_made;
  int retrain_cut;
  string cut_from;
  bit overfull_flit[int];

  // TLPs by the flit their header starts in, for the credit ledger
  tlp_item flit_starts[int][$];

  // A flit cannot arrive faster than a link slot, and its starts cannot be
  // sent faster than two a cycle
  real required_cycles;

  function automatic void close_flit();
    if (starts == MaxStarts) eight_start_flits++;
    if (starts > MaxStarts) begin
      overfull_flits++;
      overfull_flit[flits.size()] = 1;
    end
    extra_starts = 0;
    required_cycles += (real'(starts) / 2.0 > 48.0 / 25.0) ? real'(starts) / 2.0 : 48.0 / 25.0;
    for (int k = fill; k < FlitDw; k++) building.dws[k] = '0;
    flits.push_back(building);
    building.first_start = 6'(NoStart);
    building.dws = '0;
    fill = 0;
    starts = 0;
  endfunction

  function automatic void put_dw(logic [31:0] dw);
    building.dws[fill] = dw;
    fill++;
    if (fill == FlitDw) close_flit();
  endfunction

  function automatic void pack(tlp_item item);
    logic [3:0][31:0] hdr_dws;
    if (fill > 0 && starts == MaxStarts && extra_starts == 0 && $urandom_range(99) < overfull_pct) begin
      extra_starts = $urandom_range(1, 6);
    end
    if (forced_made < forced_overfull && fill > 0 && starts == MaxStarts && extra_starts == 0 &&
        all_tlps.size() >= num_tlps * (30 + 15 * forced_made) / 100) begin
      extra_starts = $urandom_range(3, 6);
      forced_made++;
    end
    if (fill > 0 && ((starts >= MaxStarts && extra_starts == 0) ||
                     (shape == "" && $urandom_range(99) < 3))) begin
      close_flit();
    end
    if (fill > 0 && item.kind != KIND_BAD && fill + item.wire_dw > MaxFlitsPerTlp * FlitDw) begin
      close_flit();
    end
    if (starts == 0) building.first_start = 6'(fill);
    item.first_flit = flits.size();
    item.start_dw = fill;
    flit_starts[flits.size()].push_back(item);
    if (starts >= MaxStarts) begin
      item.kind = KIND_LOST;
      extra_starts--;
    end
    starts++;
    if (fill > FlitDw - 4) straddled_headers++;
    if (item.kind != KIND_BAD && fill + item.wire_dw > 2 * FlitDw) three_flit_tlps++;
    hdr_dws = item.hdr;
    for (int d = 0; d < 4; d++) put_dw(hdr_dws[d]);
    foreach (item.payload[j]) put_dw(item.payload[j]);
  endfunction

  function automatic void pack_item(tlp_item item);
    all_tlps.push_back(item);
    pack(item);
  endfunction

  // ------------------------------------------------------------------
  // Expected outputs

  tlp_item expect_req[$], expect_cpl[$], expect_ats[$], expect_msg[$], expect_bad[$];

  function automatic void build_expectations(int posted_base[2]);
    int posted_count[2];
    posted_count = posted_base;
    foreach (all_tlps[i]) begin
      tlp_item item = all_tlps[i];
      if (item.kind inside {KIND_REQ, KIND_CPL, KIND_ATS, KIND_MSG}) well_formed_sent++;
      unique case (item.kind)
        KIND_REQ: begin
          expect_req.push_back(item);
          if (type_posted(item.hdr.tlp_type)) posted_count[item.hdr.vc]++;
        end
        KIND_CPL: begin
          item.ticket = posted_count[item.hdr.vc] % 4096;
          expect_cpl.push_back(item);
        end
        KIND_ATS: expect_ats.push_back(item);
        KIND_MSG: expect_msg.push_back(item);
        KIND_LOST: ;
        default:  expect_bad.push_back(item);
      endcase
    end
  endfunction

  int num_tlps_total;
  int well_formed_sent;

  function automatic void make_stream(int posted_base[2]);
    int burst_left = 0;
    all_tlps.delete();
    flits.delete();
    expect_req.delete();
    expect_cpl.delete();
    expect_ats.delete();
    expect_msg.delete();
    expect_bad.delete();
    flit_starts.delete();
    overfull_flit.delete();
    building.first_start = 6'(NoStart);
    building.dws = '0;
    fill = 0;
    starts = 0;
    required_cycles = 0.0;
    if (shape != "") begin
      make_shaped_stream();
    end else begin
      for (int i = 0; i < num_tlps; i++) begin
        tlp_item item;
        if (burst_left == 0 && $urandom_range(99) < tiny_bias) burst_left = $urandom_range(8, 40);
        item = make_tlp(burst_left > 0);
        if (burst_left > 0) burst_left--;
        pack_item(item);
      end
    end
    if (fill > 0) close_flit();
    build_expectations(posted_base);
    num_tlps_total += all_tlps.size();
    $display("unpacker: %0d TLPs in %0d flits, %0d requests, %0d completions, %0d malformed",
             all_tlps.size(), flits.size(), expect_req.size(), expect_cpl.size(),
             expect_bad.size());
  endfunction

  // ------------------------------------------------------------------
  // DUT

  logic clk, rst_n;
  logic flit_valid, flit_ready, link_down;
  flit_body_t flit;
  logic req0_valid, req0_ready, req1_valid, req1_ready;
  rx_beat_t req0, req1, ats_cpl, msg_cpl;
  logic cpl_valid, ats_cpl_valid, msg_cpl_valid, cpl_bare_valid;
  rx_cpl_beat_t cpl;
  tlp_hdr_t cpl_bare;
  err_event_t err;
  credit_free_t credit_free;
  stat_vec_t stat;
  logic [fdl_unpacker_pkg::TLP_COUNT_W-1:0] tlp_count;
  logic retrain_req;

  fdl_tlp_unpacker dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flit_valid_i   (flit_valid),
      .flit_i         (flit),
      .flit_ready_o   (flit_ready),
      .link_down_i    (link_down),
      .req0_valid_o   (req0_valid),
      .req0_o         (req0),
      .req0_ready_i   (req0_ready),
      .req1_valid_o   (req1_valid),
      .req1_o         (req1),
      .req1_ready_i   (req1_ready),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .cpl_bare_valid_o(cpl_bare_valid),
      .cpl_bare_o     (cpl_bare),
      .ats_cpl_valid_o(ats_cpl_valid),
      .ats_cpl_o      (ats_cpl),
      .msg_cpl_valid_o(msg_cpl_valid),
      .msg_cpl_o      (msg_cpl),
      .credit_free_o  (credit_free),
      .err_o          (err),
      .stat_o         (stat),
      .tlp_count_o    (tlp_count),
      .retrain_req_o  (retrain_req)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ------------------------------------------------------------------
  // Flit driver and lane readiness

  int ready_pct;
  int send_pct;
  int flit_index;
  bit req0_ready_raw, req1_ready_raw;
  bit hold_flits;

  // Lane 1 is taken only together with lane 0, or when lane 0 has nothing
  assign req0_ready = req0_ready_raw;
  assign req1_ready = req1_ready_raw && (!req0_valid || req0_ready_raw);

  task automatic drive_cycle();
    begin
      if (flit_valid && flit_ready) begin
        flit_index++;
        flit_valid <= 1'b0;
      end
      if ((!flit_valid || flit_ready) && !hold_flits && flit_index < flits.size() &&
          flit_index < send_limit && $urandom_range(
              99
          ) < send_pct) begin
        flit_valid <= 1'b1;
        flit.first_start <= flits[flit_index].first_start;
        flit.tlp_space <= flits[flit_index].dws;
      end
      req0_ready_raw <= ($urandom_range(99) < ready_pct);
      req1_ready_raw <= ($urandom_range(99) < ready_pct);
    end
  endtask

  // ------------------------------------------------------------------
  // Checkers

  int errors;
  int cycles;
  int checked_req, checked_cpl, checked_ats, checked_msg, checked_bad;
  int bare_seen;
  int pairs_seen, two_starts_seen, beats_seen, first_flit_cycle, last_flit_cycle;
  int first_out_cycle, last_out_cycle;
  int span;
  tlp_item open_item[6];
  int open_beat[6];

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // A request costs its sender a header, and a line for each 128-byte line
  // the payload touches, counted in three bits. An 11-bit count of the last
  // DW makes a zero length wrap as in the sender.
  function automatic bit takes_credits(tlp_hdr_t hdr);
    return type_known(hdr.tlp_type) && !type_cpl(hdr.tlp_type);
  endfunction

  function automatic int credit_lines(tlp_hdr_t hdr);
    if (!hdr.tlp_type[6]) return 0;
    return (((first_dw_in_line(hdr) + int'(hdr.len_dw) + 2047) % 2048) / 32 + 1) % 8;
  endfunction

  // Credit ledger by class (posted 0), VC and pool: what the sender paid for
  // the flits the unpacker took, less what came back, either as the test's
  // receive buffer takes a request or as the unpacker returns a drop.
  // Link down and reset start both sides again from zero.
  int owed_hdr[2][2][2], owed_data[2][2][2];
  int lost_hdr[2][2][2], lost_data[2][2][2];

  function automatic void ledger_clear();
    owed_hdr  = '{default: 0};
    owed_data = '{default: 0};
    lost_hdr  = '{default: 0};
    lost_data = '{default: 0};
  endfunction

  function automatic void ledger_pay(tlp_item item);
    bit np = !type_posted(item.hdr.tlp_type);
    if (!takes_credits(item.hdr)) return;
    owed_hdr[np][item.hdr.vc][item.hdr.sh]++;
    owed_data[np][item.hdr.vc][item.hdr.sh] += credit_lines(item.hdr);
    if (item.kind == KIND_LOST) begin
      lost_hdr[np][item.hdr.vc][item.hdr.sh]++;
      lost_data[np][item.hdr.vc][item.hdr.sh] += credit_lines(item.hdr);
    end
  endfunction

  function automatic void ledger_return(bit np, bit vc, bit sh, int lines);
    owed_hdr[np][vc][sh]--;
    owed_data[np][vc][sh] -= lines;
  endfunction

  // Only the TLPs past the eighth start of an overfull flit may still be
  // owed, and the TLPs taken that a coming link down will cut off
  int ledger_lost;

  task automatic check_ledger(string when);
    int lost_total = 0;
    int pending = 0;
    foreach (taken_items[i]) begin
      tlp_item item = taken_items[i];
      bit np = !type_posted(item.hdr.tlp_type);
      if (item.done || !takes_credits(item.hdr)) continue;
      lost_hdr[np][item.hdr.vc][item.hdr.sh]++;
      lost_data[np][item.hdr.vc][item.hdr.sh] += credit_lines(item.hdr);
      pending++;
    end
    for (int np = 0; np < 2; np++) begin
      for (int vc = 0; vc < 2; vc++) begin
        for (int sh = 0; sh < 2; sh++) begin
          lost_total += lost_hdr[np][vc][sh];
          if (owed_hdr[np][vc][sh] != lost_hdr[np][vc][sh] ||
              owed_data[np][vc][sh] != lost_data[np][vc][sh]) begin
            fail($sformatf("%s: class %0d VC %0d pool %0d owes %0d headers and %0d lines, lost TLPs hold %0d and %0d",
                           when, np, vc, sh, owed_hdr[np][vc][sh], owed_data[np][vc][sh],
                           lost_hdr[np][vc][sh], lost_data[np][vc][sh]));
          end
        end
      end
    end
    $display("unpacker: credits %s, %0d headers held by lost TLPs, %0d by TLPs still held",
             when, lost_total - pending, pending);
    ledger_lost = lost_total - pending;
    foreach (taken_items[i]) begin
      tlp_item item = taken_items[i];
      bit np = !type_posted(item.hdr.tlp_type);
      if (item.done || !takes_credits(item.hdr)) continue;
      lost_hdr[np][item.hdr.vc][item.hdr.sh]--;
      lost_data[np][item.hdr.vc][item.hdr.sh] -= credit_lines(item.hdr);
    end
  endtask

  // A dropped request returns the credits its sender paid
  task automatic check_credit_return(tlp_hdr_t hdr);
    bit is_request = takes_credits(hdr);
    int lines = credit_lines(hdr);
    if (credit_free.valid != is_request) begin
      fail($sformatf("credit return %0d for dropped type %h", credit_free.valid, hdr.tlp_type));
    end else if (is_request) begin
      if (credit_free.is_np == type_posted(hdr.tlp_type)) fail("credit return class wrong");
      if (credit_free.vc != hdr.vc || credit_free.shared != hdr.sh)
        fail("credit return pool wrong");
      if (int'(credit_free.lines) != lines) begin
        fail($sformatf("credit return of %0d lines, expected %0d", credit_free.lines, lines));
      end
    end
  endtask

  int sops_seen;

  task automatic check_beat(int lane, ref tlp_item queue[$], input rx_beat_t beat, input int ticket,
                            input bit has_ticket);
    tlp_item item;
    if (beat.sop) begin
      if (open_item[lane] != null) fail($sformatf("lane %0d: sop inside an open TLP", lane));
      if (queue.size() == 0) begin
        fail($sformatf("lane %0d: unexpected TLP type %h", lane, beat.hdr.tlp_type));
        return;
      end
      item = queue.pop_front();
      open_item[lane] = item;
      open_beat[lane] = 0;
      sops_seen++;
      if (lane < 2 && takes_credits(item.hdr)) begin
        ledger_return(!type_posted(item.hdr.tlp_type), item.hdr.vc, item.hdr.sh,
                      credit_lines(item.hdr));
      end
      if (beat.hdr != item.hdr) begin
        fail($sformatf("lane %0d: header %h, expected %h", lane, beat.hdr, item.hdr));
      end
      if (has_ticket && ticket != item.ticket) begin
        fail($sformatf("lane %0d: ticket %0d, expected %0d", lane, ticket, item.ticket));
      end
    end
    item = open_item[lane];
    if (item == null) begin
      fail($sformatf("lane %0d: beat without sop", lane));
      return;
    end
    if (open_beat[lane] >= item.num_beats) begin
      fail($sformatf("lane %0d: too many beats", lane));
      return;
    end
    if (beat.data_valid != item.has_data) fail($sformatf("lane %0d: data_valid wrong", lane));
    if (item.has_data && beat.data != item.lines[open_beat[lane]]) begin
      fail($sformatf(
           "lane %0d: line %0d of type %h len %0d differs",
           lane,
           open_beat[lane],
           item.hdr.tlp_type,
           item.hdr.len_dw
           ));
    end
    if (beat.eop != (open_beat[lane] == item.num_beats - 1)) begin
      fail($sformatf("lane %0d: eop wrong at beat %0d of %0d", lane, open_beat[lane], item.num_beats
           ));
    end
    open_beat[lane]++;
    if (beat.eop) begin
      item.done = 1;
      open_item[lane] = null;
    end
  endtask

  // Event pulses toward the statistics counters
  localparam stat_vec_t UnpackerStats = (stat_vec_t'(1) << STAT_MALFORMED) |
      (stat_vec_t'(1) << STAT_DROP_LINKDOWN);
  int stat_tlp_rx, stat_malformed, stat_cut_off;

  // The retrain request may rise only after an overfull flit was taken in
  // this link session, and it holds until the link goes down
  bit overfull_taken, retrain_seen;
  int overfull_taken_cycle, retrain_latency;
  int overfull_taken_count, last_overfull_index;

  task automatic monitor_cycle();
    begin
      cycles++;
      if ((stat & ~UnpackerStats) != '0) fail($sformatf("event pulses %h outside the unpacker's own", stat));
      stat_tlp_rx += int'(tlp_count);
      if (flit_valid && flit_ready) begin
        foreach (flit_starts[flit_index][i]) begin
          ledger_pay(flit_starts[flit_index][i]);
          if (flit_starts[flit_index][i].kind != KIND_LOST) begin
            taken_items.push_back(flit_starts[flit_index][i]);
          end
        end
        flits_taken++;
        if (overfull_flit.exists(flit_index)) begin
          overfull_taken_count++;
          last_overfull_index = flit_index;
        end
        if (overfull_flit.exists(flit_index) && !overfull_taken) begin
          overfull_taken = 1;
          overfull_taken_cycle = cycles;
          overfull_taken_index = flit_index;
        end
      end
      if (retrain_req && !overfull_taken) fail("retrain request without an overfull flit");
      if (retrain_seen && !retrain_req && !link_down) fail("retrain request fell while the link was up");
      // The overfull flit's own first eight TLPs must all have left before
      // the retrain can take the link down under them
      if (retrain_req && !retrain_seen) begin
        retrain_seen = 1;
        retrain_latency = cycles - overfull_taken_cycle;
        foreach (flit_starts[overfull_taken_index][i]) begin
          tlp_item item = flit_starts[overfull_taken_index][i];
          if (item.kind != KIND_LOST && !item.done) begin
            fail($sformatf("retrain requested before TLP %0d of the overfull flit (type %h) left",
                           i, item.hdr.tlp_type));
          end
        end
      end
      if (credit_free.valid) begin
        ledger_return(credit_free.is_np, credit_free.vc, credit_free.shared, int'(credit_free.lines));
      end
      stat_malformed += int'(stat[STAT_MALFORMED]);
      stat_cut_off += int'(stat[STAT_DROP_LINKDOWN]);
      // Lane 0 before lane 1 in one cycle
      if (req0_valid && req0_ready) check_beat(0, expect_req, req0, 0, 0);
      if (req1_valid && req1_ready) begin
        check_beat(1, expect_req, req1, 0, 0);
      end
      if (req0_valid && req0_ready && req1_valid && req1_ready && req0.sop) pairs_seen++;
      // Completions start in link order, and the second lane's is the later
      // of two that start together
      if (cpl_valid) begin
        check_beat(2, expect_cpl, cpl.beat, int'(cpl.p_ticket), 1);
        checked_cpl += cpl.beat.eop;
      end
      // The second lane carries only the header of a completion without data
      if (cpl_bare_valid) begin
        rx_beat_t bare_beat;
        bare_beat = '0;
        bare_beat.hdr = cpl_bare;
        bare_beat.sop = 1'b1;
        bare_beat.eop = 1'b1;
        check_beat(5, expect_cpl, bare_beat, 0, 0);
        checked_cpl++;
        bare_seen++;
      end
      if (ats_cpl_valid) begin
        check_beat(3, expect_ats, ats_cpl, 0, 0);
        checked_ats += ats_cpl.eop;
      end
      if (msg_cpl_valid) begin
        check_beat(4, expect_msg, msg_cpl, 0, 0);
        checked_msg += msg_cpl.eop;
      end
      if ((req0_valid && req0_ready) || (req1_valid && req1_ready) || cpl_valid || ats_cpl_valid ||
          msg_cpl_valid || cpl_bare_valid || err.valid) begin
        if (first_out_cycle == 0) first_out_cycle = cycles;
        last_out_cycle = cycles;
      end
      beats_seen += int'(req0_valid && req0_ready) + int'(req1_valid && req1_ready) +
          int'(cpl_valid) + int'(ats_cpl_valid) + int'(msg_cpl_valid) + int'(cpl_bare_valid);
      if (flit_valid && flit_ready) begin
        if (first_flit_cycle == 0) first_flit_cycle = cycles;
        last_flit_cycle = cycles;
      end
      if (req0_valid && req0_ready && req0.eop) checked_req++;
      if (req1_valid && req1_ready && req1.eop) checked_req++;
      // A cut-off TLP is logged as malformed, and only its link-down drop
      // pulse tells it apart. Each TLP taken and not finished at the link
      // down is logged once, without a function and header when its header
      // did not arrive whole.
      if (err.valid && stat[STAT_DROP_LINKDOWN]) begin
        int found = -1;
        cut_events++;
        if (cut_window == 0) fail("link down event outside a link down");
        if (err.code != ERR_MALFORMED) fail("cut-off TLP not logged as malformed");
        if (err.func_known && err.func != err.hdr.req_id[5:0]) fail("cut-off TLP function wrong");
        if (!err.func_known && err.hdr != '0) fail("cut-off TLP without a function carries a header");
        if (stat[STAT_MALFORMED]) fail("cut-off TLP counted as a malformed pulse");
        if (credit_free.valid) fail("credit return for a cut-off TLP");
        foreach (open_hdrs[i]) begin
          if (found < 0 && open_whole[i] == err.func_known && (!err.func_known || open_hdrs[i] == err.hdr)) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("cut-off event (function known %0d, type %h) names a TLP that was not held or was logged already",
                         err.func_known, err.hdr.tlp_type));
        end else begin
          open_hdrs.delete(found);
          open_whole.delete(found);
        end
      end else if (credit_free.valid && !err.valid) begin
        fail("credit return without a dropped TLP");
      end else if (err.valid && !err.func_known) begin
        overfull_events++;
        if (err.code != ERR_MALFORMED) fail("error without a function is not malformed");
        if (err.hdr != '0) fail("overfull flit event carries a header");
        if (credit_free.valid) fail("credit return for an overfull flit");
      end else if (err.valid) begin
        tlp_item item;
        if (expect_bad.size() == 0) begin
          fail("unexpected error event");
        end else begin
          item = expect_bad.pop_front();
          item.done = 1;
          if (err.hdr != item.hdr)
            fail($sformatf("error header %h, expected %h", err.hdr, item.hdr));
          if (err.code != ERR_MALFORMED) fail("error code is not malformed");
          if (!err.func_known || err.func != item.hdr.req_id[5:0]) fail("error function wrong");
          check_credit_return(item.hdr);
          checked_bad++;
        end
      end
      if ((int'(cpl_valid) + int'(ats_cpl_valid) + int'(msg_cpl_valid) + int'(cpl_bare_valid) +
           int'(req0_valid && req0_ready && req0.sop) + int'(req1_valid && req1_ready)) >= 2) begin
        two_starts_seen++;
      end
    end
  endtask

  // Link down in mid-traffic: what was not delivered is gone, every TLP that
  // had started is logged as cut off, and a new flit stream follows
  int taken_posted[2];
  int linkdown_at, cut_window, cut_events, cut_expected, reset_at, overfull_events;
  int cut_open;
  int cut_whole_header, cut_split_header;
  bit cut_armed;
  bit reset_seen;
  bit link_down_seen;
  tlp_hdr_t open_hdrs[$];
  bit open_whole[$];
  tlp_item taken_items[$];
  int flits_taken;
  int overfull_taken_index;
  int send_limit;
  int stall_cycles;
  string stall_at;

  task automatic count_taken();
    if (req0_valid && req0_ready && req0.sop && type_posted(req0.hdr.tlp_type)) begin
      taken_posted[req0.hdr.vc]++;
    end
    if (req1_valid && req1_ready && req1.sop && type_posted(req1.hdr.tlp_type)) begin
      taken_posted[req1.hdr.vc]++;
    end
  endtask

  // Every TLP whose header starts in a flit the unpacker took, and that
  // neither left whole nor was logged as malformed, is cut off. Its header is
  // whole when its last DW is in a taken flit.
  task automatic switch_stream();
    int base[2];
    open_hdrs.delete();
    open_whole.delete();
    foreach (taken_items[i]) begin
      tlp_item item = taken_items[i];
      if (item.done) continue;
      open_hdrs.push_back(item.hdr);
      open_whole.push_back(item.start_dw + 4 <= FlitDw || item.first_flit + 1 < flits_taken);
      if (open_whole[$] && item.kind != KIND_BAD) cut_whole_header++;
      if (!open_whole[$]) cut_split_header++;
      cut_expected++;
    end
    taken_items.delete();
    flits_taken = 0;
    send_limit = 1 << 30;
    foreach (open_item[l]) open_item[l] = null;
    cut_window = 64 + 2 * open_hdrs.size();
    base[0] = taken_posted[0];
    base[1] = taken_posted[1];
    ledger_clear();
    overfull_taken = 0;
    retrain_seen = 0;
    make_stream(base);
    flit_index = 0;
    flit_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n && reset_at > 0 && !reset_seen && cycles > 0) begin
      // A reset drops everything and restarts the ticket counts
      reset_seen   = 1;
      taken_posted = '{0, 0};
      switch_stream();
      open_hdrs.delete();
      open_whole.delete();
      cut_expected = cut_events;
      cut_window   = 0;
      stat_tlp_rx  = 0;
      sops_seen    = 0;
    end
    if (rst_n) begin
      monitor_cycle();
      count_taken();
      if (cut_armed && open_count() >= cut_open) begin
        link_down <= 1'b1;
        cut_armed = 0;
      end
      if (link_down && !link_down_seen) begin
        link_down_seen = 1;
        switch_stream();
      end
      if (cut_window > 0) begin
        cut_window--;
        if (cut_window == 0 && open_hdrs.size() != 0) begin
          fail($sformatf("%0d TLPs cut off by link down not logged", open_hdrs.size()));
        end
      end
      if (!link_down) drive_cycle();
    end
  end


  // ------------------------------------------------------------------
  // Sequence

  int max_cycles;

  function automatic int max_cycles_first();
    return 40 * flits.size() + 2000;
  endfunction

  function automatic int open_count();
    int count = 0;
    foreach (open_item[l]) count += int'(open_item[l] != null);
    return count;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tlps=%d", num_tlps)) num_tlps = 3000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("send=%d", send_pct)) send_pct = 80;
    if (!$value$plusargs("tiny=%d", tiny_bias)) tiny_bias = 10;
    aligned = $test$plusargs("aligned");
    if (!$value$plusargs("shape=%s", shape)) shape = "";
    bulk = $test$plusargs("bulk");
    if (!$value$plusargs("overfull=%d", overfull_pct)) overfull_pct = 0;
    retrain_mode = $test$plusargs("retrain");
    if (!$value$plusargs("forced_overfull=%d", forced_overfull)) forced_overfull = 1;
    if (!retrain_mode) forced_overfull = 0;
    forced_made = 0;
    if (!$value$plusargs("retrain_cut=%d", retrain_cut)) retrain_cut = 0;
    if (!$value$plusargs("cut_from=%s", cut_from)) cut_from = "taken";
    overfull_taken_count = 0;
    last_overfull_index = -1;
    if (!$value$plusargs("cut_open=%d", cut_open)) cut_open = 0;
    if (!$value$plusargs("stall=%d", stall_cycles)) stall_cycles = 0;
    if (!$value$plusargs("stall_at=%s", stall_at)) stall_at = "header";
    void'($urandom(seed));
    extra_starts = 0;
    overfull_flits = 0;
    overfull_events = 0;
    ledger_clear();
    sops_seen = 0;
    stat_tlp_rx = 0;
    overfull_taken = 0;
    retrain_seen = 0;
    hold_flits = 0;
    cut_expected = 0;
    cut_armed = 0;
    taken_items.delete();
    flits_taken = 0;
    send_limit = 1 << 30;
    cut_whole_header = 0;
    cut_split_header = 0;

    num_tlps_total = 0;
    well_formed_sent = 0;
    eight_start_flits = 0;
    three_flit_tlps = 0;
    straddled_headers = 0;
    make_stream('{0, 0});
    if (!$value$plusargs("linkdown=%d", linkdown_at)) linkdown_at = 0;
    if (!$value$plusargs("reset=%d", reset_at)) reset_at = 0;
    reset_seen = 0;

    errors = 0;
    cycles = 0;
    bare_seen = 0;
    flit_index = 0;
    flit_valid = 1'b0;
    flit = '0;
    link_down = 1'b0;
    req0_ready_raw = 1'b0;
    req1_ready_raw = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    link_down_seen = 0;
    cut_window = 0;
    cut_events = 0;
    taken_posted = '{0, 0};

    // Link down or reset partway through the first stream
    if (retrain_mode && retrain_cut > 0) begin
      automatic int undone = 0;
      while (overfull_taken_count < forced_overfull && cycles < max_cycles_first()) @(posedge clk);
      if (overfull_taken_count < forced_overfull) fail("the forced overfull flits were not all taken");
      if (cut_from == "first_out") begin
        automatic bit any_out = 0;
        while (!any_out && cycles < max_cycles_first()) begin
          @(posedge clk);
          foreach (flit_starts[last_overfull_index][i]) begin
            if (flit_starts[last_overfull_index][i].kind != KIND_LOST &&
                flit_starts[last_overfull_index][i].done) begin
              any_out = 1;
            end
          end
        end
        if (!any_out) fail("none of the overfull flit's own TLPs left");
      end
      repeat (retrain_cut) @(posedge clk);
      foreach (flit_starts[last_overfull_index][i]) begin
        automatic tlp_item item = flit_starts[last_overfull_index][i];
        if (item.kind != KIND_LOST && !item.done) undone++;
      end
      if (undone == 0) fail("the link down came after the overfull flit's own TLPs had left");
      if (forced_overfull == 1 && retrain_req) fail("the retrain request rose before the link down");
      $display("unpacker: link down %0d cycles after overfull flit %0d was %s, %0d of its TLPs inside",
               retrain_cut, last_overfull_index, cut_from == "first_out" ? "first out" : "taken",
               undone);
      link_down <= 1'b1;
      repeat (4) @(posedge clk);
      link_down <= 1'b0;
    end else if (retrain_mode) begin
      // Stop sending once the retrain is asked for, let the unpacker drain,
      // and check that only the lost TLPs and those still held owe credits
      while (!retrain_req && cycles < max_cycles_first()) @(posedge clk);
      if (!retrain_req) fail("no retrain request after the overfull flit");
      hold_flits = 1;
      while (cycles < last_out_cycle + 64 || (flit_valid && !flit_ready)) @(posedge clk);
      $display("unpacker: retrain asked for %0d cycles after the overfull flit was taken",
               retrain_latency);
      check_ledger("before the link down");
      if (ledger_lost == 0) fail("stimulus lost no request past the eighth start");
      link_down <= 1'b1;
      repeat (4) @(posedge clk);
      link_down <= 1'b0;
      hold_flits = 0;
      @(posedge clk);
      if (retrain_req) fail("retrain request held across the link down");
    end else if (reset_at > 0) begin
      while (flit_index < flits.size() * reset_at / 100) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else if (linkdown_at > 0 && stall_cycles > 0) begin
      // With +stall=N the flits stop after one whose last TLP runs on into
      // the next flit, and the link goes down N cycles later. With
      // +stall_at=header the TLP's four header DWs end the last flit taken,
      // and with +stall_at=split its header is split across the two flits.
      tlp_item target;
      for (int k = flits.size() * linkdown_at / 100; k + 1 < flits.size() && target == null; k++) begin
        foreach (flit_starts[k][i]) begin
          tlp_item item;
          item = flit_starts[k][i];
          if (item.kind == KIND_LOST || item.kind == KIND_BAD) continue;
          if (stall_at == "header" && item.start_dw == FlitDw - 4 && item.wire_dw > 4) target = item;
          if (stall_at == "split" && item.start_dw > FlitDw - 4) target = item;
        end
      end
      if (target == null) begin
        fail($sformatf("stimulus has no TLP for +stall_at=%s", stall_at));
      end else begin
        send_limit = target.first_flit + 1;
        while (flit_index < send_limit && cycles < max_cycles_first()) @(posedge clk);
        repeat (stall_cycles) @(posedge clk);
        if (target.done) fail("the TLP meant to wait for its next flit left");
        $display("unpacker: flits stop after flit %0d, link down with a TLP of type %h at DW %0d waiting",
                 target.first_flit, target.hdr.tlp_type, target.start_dw);
      end
      link_down <= 1'b1;
      repeat (4) @(posedge clk);
      link_down <= 1'b0;
    end else if (linkdown_at > 0) begin
      while (flit_index < flits.size() * linkdown_at / 100) @(posedge clk);
      // With +cut_open=N the monitor takes the link down in the first cycle
      // with N TLPs open at once
      if (cut_open > 0) begin
        cut_armed = 1;
        while (cut_armed && cycles < max_cycles_first()) @(posedge clk);
        if (cut_armed) fail($sformatf("never %0d TLPs open at once", cut_open));
        cut_armed = 0;
      end
      link_down <= 1'b1;
      repeat (4) @(posedge clk);
      link_down <= 1'b0;
    end

    max_cycles = 40 * flits.size() + 2000;
    while (cycles < max_cycles && !(flit_index == flits.size() && expect_req.size() == 0 &&
           expect_cpl.size() == 0 && expect_ats.size() == 0 && expect_msg.size() == 0 &&
           expect_bad.size() == 0 && open_item[0] == null && open_item[1] == null &&
           open_item[2] == null && open_item[3] == null && open_item[4] == null &&
           open_item[5] == null)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    if (cycles >= max_cycles) fail($sformatf("watchdog: stopped after %0d cycles", cycles));
    if (flit_index != flits.size())
      fail($sformatf("only %0d of %0d flits taken", flit_index, flits.size()));
    if (expect_req.size() + expect_cpl.size() + expect_ats.size() + expect_msg.size() != 0) begin
      fail($sformatf(
           "TLPs missing: %0d req %0d cpl %0d ats %0d msg",
           expect_req.size(),
           expect_cpl.size(),
           expect_ats.size(),
           expect_msg.size()
           ));
    end
    if (expect_bad.size() != 0) fail($sformatf("%0d malformed TLPs not logged", expect_bad.size()));
    $display("unpacker: event pulses %0d TLPs received, %0d malformed, %0d cut off", stat_tlp_rx,
             stat_malformed, stat_cut_off);
    // An overfull flit counts once as a malformed TLP
    if (stat_malformed != checked_bad + overfull_events || stat_cut_off != cut_events) begin
      fail($sformatf("%0d malformed and %0d cut-off pulses for %0d and %0d events", stat_malformed,
                     stat_cut_off, checked_bad + overfull_events, cut_events));
    end
    // Every TLP whose first beat left is counted once, and without a link
    // down or reset that is every well-formed TLP sent
    if (stat_tlp_rx != sops_seen) begin
      fail($sformatf("TLPs received counted %0d, %0d TLPs started", stat_tlp_rx, sops_seen));
    end
    if (linkdown_at == 0 && reset_at == 0 && !retrain_mode && sops_seen != well_formed_sent) begin
      fail($sformatf("%0d TLPs started, %0d well-formed TLPs sent", sops_seen, well_formed_sent));
    end
    if (cut_open > 0 && cut_expected < 2) begin
      fail($sformatf("the link down met %0d open TLPs, fewer than two", cut_expected));
    end
    if (cut_events != cut_expected) begin
      fail($sformatf("%0d cut-off events for %0d TLPs held at link down", cut_events, cut_expected));
    end
    if (stall_cycles > 0 && stall_at == "header" && cut_whole_header == 0) fail("no whole header was cut off");
    if (stall_cycles > 0 && stall_at == "split" && cut_split_header == 0) fail("no split header was cut off");
    check_ledger("at the end");
    if (overfull_taken && !retrain_req) fail("no retrain request after an overfull flit");
    if (overfull_taken) $display("unpacker: retrain asked for %0d cycles after the first overfull flit was taken",
                                 retrain_latency);
    foreach (open_item[i]) if (open_item[i] != null) fail($sformatf("lane %0d left open", i));

    $display("unpacker: %0d cycles, %0d requests, %0d completions, %0d ats, %0d msg, %0d malformed",
             cycles, checked_req, checked_cpl, checked_ats, checked_msg, checked_bad);
    $display("unpacker: %0d cycles with two or more starts, %0d lane pairs, %0d on the second completion lane",
             two_starts_seen, pairs_seen, bare_seen);
    if (linkdown_at > 0 && reset_at == 0 && !link_down_seen) fail("link down never happened");
    if (reset_at > 0 && !reset_seen) fail("reset never happened");
    if (!bulk && shape == "" && (eight_start_flits == 0 || three_flit_tlps == 0 || straddled_headers == 0)) begin
      fail($sformatf(
           "stimulus missed a case: %0d eight-start flits, %0d three-flit TLPs, %0d straddled headers",
           eight_start_flits,
           three_flit_tlps,
           straddled_headers
           ));
    end
    $display("unpacker: %0d eight-start flits, %0d three-flit TLPs, %0d straddled headers",
             eight_start_flits, three_flit_tlps, straddled_headers);
    if (linkdown_at > 0) begin
      $display("unpacker: %0d cut-off events, %0d whole headers and %0d split headers among them",
               cut_events, cut_whole_header, cut_split_header);
    end
    $display("unpacker: TLPs received counted %0d, %0d started, %0d well-formed sent", stat_tlp_rx,
             sops_seen, well_formed_sent);
    if (overfull_pct > 0 || retrain_mode) begin
      $display("unpacker: %0d overfull flits, %0d logged", overfull_flits, overfull_events);
      if (overfull_flits == 0) fail("stimulus made no overfull flit");
      if (overfull_events != overfull_flits) begin
        fail($sformatf("%0d overfull flits logged, %0d sent", overfull_events, overfull_flits));
      end
    end
    // The link delivers 25 flits every 48 cycles
    if ($value$plusargs(
            "min_rate=%d", min_rate_pct
        ) && 100.0 * real'(flits.size()) / real'(last_flit_cycle - first_flit_cycle + 1) <
            real'(min_rate_pct)) begin
      fail($sformatf("drained below %0d flits per 100 cycles", min_rate_pct));
    end
    // Drain rate from the first TLP out to the last, against one flit a link
    // slot or two TLP starts a cycle, whichever is slower
    if ($test$plusargs("rate")) begin
      span = last_out_cycle - first_out_cycle + 1;
      $display("unpacker rate: %0d flits, %0d TLPs in %0d cycles, %0.3f flits and %0.2f TLPs a cycle, bound %0.0f cycles (%0.1f%%)",
               flits.size(), num_tlps_total, span, real'(flits.size()) / real'(span),
               real'(num_tlps_total) / real'(span), required_cycles,
               100.0 * required_cycles / real'(span));
      if (real'(span) > required_cycles) begin
        fail($sformatf("drain took %0d cycles, more than the %0.0f that the link allows", span,
                       required_cycles));
      end
    end
    $display(
        "unpacker: %0d beats, %0.2f beats a cycle, %0.2f flits a cycle while flits were offered",
        beats_seen, real'(beats_seen) / real'(cycles),
        real'(flits.size()) / real'(last_flit_cycle - first_flit_cycle + 1));
    if (errors != 0) $fatal(1, "TEST FAILED: unpacker, %0d errors", errors);
    begin
      string test_name;
      if (!$value$plusargs("test_name=%s", test_name)) test_name = "unpacker";
      $display("TEST PASSED: %s", test_name);
    end
    $finish;
  end

endmodule
