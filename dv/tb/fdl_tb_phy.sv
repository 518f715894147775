// PHY model between the two instances: slots, latency, FEC flags and link control
module fdl_tb_phy
  import fdl_pkg::*;
  import fdl_tb_pkg::*;
(
  input  logic              clk_i,
  input  logic              core_rst_ni       [2],
  output logic              tx_ready_o        [2],
  input  logic              tx_valid_i        [2],
  input  logic [FLIT_W-1:0] tx_flit_i         [2],
  input  logic              retrain_i         [2],
  output logic              link_up_o         [2],
  output logic              rx_valid_o        [2],
  output logic [FLIT_W-1:0] rx_flit_o         [2],
  output logic [       2:0] rx_corrected_o    [2],
  output logic [       2:0] rx_uncorrectable_o[2]
);

  localparam int INJ_CORRECTED = 0;
  localparam int INJ_UNCORRECTABLE = 1;
  localparam int INJ_MISCORRECT = 2;
  localparam int INJ_LOST = 3;
  localparam int INJ_FORGED = 4;

  // How an injection picks its flit
  localparam int PICK_NEW = 0;
  localparam int PICK_SEQ = 1;
  localparam int PICK_MIDDLE = 2;
  localparam int PICK_ANY = 3;
  localparam int PICK_NAK = 4;
  localparam int PICK_REPLAY = 5;
  localparam int PICK_PAIR = 6;

  typedef struct {
    int kind;
    int group;
    int skip;
    int pick;
    int value;
  } injection_t;

  typedef struct {
    logic [FLIT_W-1:0] flit;
    logic [2:0] corrected;
    logic [2:0] uncorrectable;
    longint unsigned deliver_at;
    bit payload;
    int seq;
    bit bad;
    bit lost;
  } item_t;

  // Test controls
  int latency = 64;
  int link_delay = 32;
  int retrain_down = 64;
  bit side_up[2] = '{1'b1, 1'b1};
  bit link_request = 1'b1;
  int rate[2][3] = '{'{0, 0, 0}, '{0, 0, 0}};
  bit blackout[2] = '{1'b0, 1'b0};
  // Credit counters whose updates the PHY holds at their last delivered limit, by sender
  bit credit_hold[2][NUM_CU_SEL] = '{default: 1'b0};

  // Results
  int unsigned injected[2][5] = '{'{0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0}};
  longint unsigned injected_at[2][$];
  int injected_seq[2][$];
  int unsigned delivered[2] = '{0, 0};
  int unsigned delivered_bad[2] = '{0, 0};
  int unsigned delivered_corrected[2] = '{0, 0};
  int unsigned retrains = 0;
  int unsigned link_drops = 0;
  int gaps[2][$];
  int unsigned held_updates[2] = '{0, 0};

  item_t in_flight[2][$];
  injection_t planned[2][$];
  longint unsigned bad_at[2][int];
  bit link_up = 0;
  int up_count = 0;
  longint unsigned last_new_at[2] = '{0, 0};
  int retrain_hold = 0;
  int held_limit[2][NUM_CU_SEL];
  bit held_known[2][NUM_CU_SEL] = '{default: 1'b0};

  // A credit update field put into the first NOP flit of a side delivered from a given
  // cycle, and reclaim confirmations taken out of a side's flits on their way
  bit update_planned[2] = '{1'b0, 1'b0};
  credit_update_t planned_update[2];
  longint unsigned update_from[2];
  longint update_delivered_at[2] = '{-1, -1};
  bit drop_confirmations[2] = '{1'b0, 1'b0};
  int unsigned confirmations_dropped[2] = '{0, 0};
  int unsigned confirmations_in_payload[2] = '{0, 0};

  // A reclaim request put into every other header of a side's flits, and into every header
  // that carries the counter asked for, until the peer's matching confirmation comes back.
  // The counter is then held at the confirmed limit, rebuilt from the low nine bits that the
  // confirmation carries and what the peer had sent of the counter before it.
  bit reclaim_active[2] = '{1'b0, 1'b0};
  credit_update_t reclaim_request[2];
  int reclaim_sel[2];
  bit reclaim_toggle[2] = '{1'b0, 1'b0};
  int unsigned reclaim_sent[2] = '{0, 0};
  longint reclaim_first_at[2] = '{-1, -1};
  longint reclaim_confirmed_at[2] = '{-1, -1};
  longint reclaim_stop_at[2] = '{-1, -1};
  int reclaim_limit_before[2];
  int reclaim_value[2];
  int reclaim_consumed[2];
  int reclaim_limit[2];
  int unsigned reclaim_held[2] = '{0, 0};

  // A side whose session is cut by its own link-down bit while the PHY stays up. Its
  // flits are still monitored but no longer delivered, and once it sends nothing in a
  // slot (it is Down) its monitor starts a new session.
  bit cut_pending[2] = '{1'b0, 1'b0};
  longint cut_at[2] = '{-1, -1};

  // TLP space of a forged flit, and what became of it
  logic [31:0] forged_dws[$];
  longint forged_at = -1;
  bit forged_clean = 0;
  int slot_phase = 0;
  bit slot = 0;
  fdl_tb_rng rng;

  function automatic void seed(longint unsigned value);
    rng = new(value * 16 + 4000);
  endfunction

  // Corrupts or flags the payload flit of side from_side after skip more new ones
  function automatic void inject(int from_side, int kind, int group, int skip);
    injection_t injection;
    injection.kind  = kind;
    injection.group = group;
    injection.skip  = skip;
    injection.pick  = PICK_NEW;
    injection.value = 0;
    planned[from_side].push_back(injection);
  endfunction

  // As inject, with another way of picking the flit
  function automatic void inject_at(int from_side, int kind, int group, int pick, int value,
                                    int skip);
    injection_t injection;
    injection.kind  = kind;
    injection.group = group;
    injection.skip  = skip;
    injection.pick  = pick;
    injection.value = value;
    planned[from_side].push_back(injection);
  endfunction

  // The next new payload flit of from_side carries dws as its TLP space, filler after
  // them and a CRC computed here, so the receiver takes it as good
  function automatic void forge_next(int from_side, logic [31:0] dws[$]);
    forged_dws = dws;
    forged_at  = -1;
    inject(from_side, INJ_FORGED, 0, 0);
  endfunction

  function automatic void send_update_at(int from_side, longint unsigned from_cycle,
                                         credit_update_t update);
    update_planned[from_side] = 1'b1;
    planned_update[from_side] = update;
    update_from[from_side] = from_cycle;
    update_delivered_at[from_side] = -1;
  endfunction

  // Reclaim request from_side's receiver sends for counter (0 posted VC0 to 4 shared), data
  // or header, keeping keep credits
  function automatic void start_reclaim(int from_side, int counter, bit data, bit id, int keep);
    reclaim_request[from_side].cu_valid = 1'b1;
    reclaim_request[from_side].cu_sel = data ? CU_RECLAIM_DATA : CU_RECLAIM_HDR;
    reclaim_request[from_side].cu_value = {3'(counter), id, 8'(keep)};
    reclaim_sel[from_side] = 2 * counter + int'(data);
    reclaim_toggle[from_side] = 1'b0;
    reclaim_sent[from_side] = 0;
    reclaim_first_at[from_side] = -1;
    reclaim_confirmed_at[from_side] = -1;
    reclaim_stop_at[from_side] = -1;
    reclaim_held[from_side] = 0;
    reclaim_active[from_side] = 1'b1;
  endfunction

  // Confirmation of the request of requester in a header that its peer hands to the PHY
  function automatic void catch_confirmation(int requester, flit_hdr_t hdr);
    credit_update_t request;
    logic [3:0] sel;
    logic [3:0] asked;
    int low;
    int diff;
    request = reclaim_request[requester];
    sel = hdr.cu_sel;
    asked = request.cu_sel;
    if (!reclaim_active[requester] || reclaim_confirmed_at[requester] >= 0) return;
    if (!hdr.cu_valid || sel < 4'(CU_CONFIRM0_HDR)) return;
    if (sel[0] != asked[0] || sel[1] != request.cu_value[8] ||
        hdr.cu_value[11:9] != request.cu_value[11:9])
      return;
    reclaim_confirmed_at[requester] = longint'(cycle);
    reclaim_stop_at[requester] = longint'(cycle) + longint'(latency);
    reclaim_value[requester] = int'(hdr.cu_value[8:0]);
    reclaim_consumed[requester] = link_mon[1-requester].consumed[reclaim_sel[requester]];
    low = reclaim_consumed[requester] & 511;
    diff = (reclaim_value[requester] - low) & 511;
    if (diff >= 256) diff -= 512;
    reclaim_limit[requester] = (reclaim_consumed[requester] + diff) & 32'hFFF;
  endfunction

  function automatic void put_reclaim(int from_side, ref item_t item);
    flit_hdr_t hdr;
    credit_update_t update;
    bit asked;
    hdr = flit_header(deinterleave(item.flit));
    asked = hdr.cu_valid && int'(hdr.cu_sel) == reclaim_sel[from_side];
    if (reclaim_stop_at[from_side] >= 0 && cycle >= reclaim_stop_at[from_side]) begin
      if (!asked || int'(hdr.cu_value) == reclaim_limit[from_side]) return;
      update = '0;
      update.cu_valid = 1'b1;
      update.cu_sel = hdr.cu_sel;
      update.cu_value = CREDIT_W'(reclaim_limit[from_side]);
      item.flit = with_update(item.flit, update);
      reclaim_held[from_side]++;
      return;
    end
    reclaim_toggle[from_side] = !reclaim_toggle[from_side];
    if (!reclaim_toggle[from_side] && !asked) return;
    item.flit = with_update(item.flit, reclaim_request[from_side]);
    reclaim_sent[from_side]++;
    if (reclaim_first_at[from_side] < 0) begin
      reclaim_first_at[from_side] = longint'(cycle);
      reclaim_limit_before[from_side] = link_mon[1-from_side].limit[reclaim_sel[from_side]];
    end
  endfunction

  // Same flit with another credit update field and its CRC made again
  function automatic logic [FLIT_W-1:0] with_update(logic [FLIT_W-1:0] wire_flit,
                                                   credit_update_t update);
    logic [FLIT_W-1:0] logical;
    flit_hdr_t hdr;
    logic [CRC_W-1:0] crc;
    logical = deinterleave(wire_flit);
    hdr = flit_header(logical);
    hdr.cu_valid = update.cu_valid;
    hdr.cu_sel = update.cu_sel;
    hdr.cu_value = update.cu_value;
    logical[FLIT_HDR_W-1:0] = hdr;
    crc = flit_crc(logical);
    for (int b = 0; b < CRC_BYTES; b++) logical[8*(CRC_OFFSET+b)+:8] = crc[63-8*b-:8];
    return fill_parity(interleave(logical));
  endfunction

  function automatic logic [FLIT_W-1:0] forge(logic [FLIT_W-1:0] wire_flit);
    logic [FLIT_W-1:0] logical;
    flit_hdr_t hdr;
    logic [CRC_W-1:0] crc;
    logical = deinterleave(wire_flit);
    hdr = flit_header(logical);
    hdr.first_start = '0;
    logical[FLIT_HDR_W-1:0] = hdr;
    for (int dw = 0; dw < TLP_SPACE_DW; dw++) begin
      logical[8*TLP_SPACE_OFFSET+32*dw+:32] = (dw < forged_dws.size()) ? forged_dws[dw] : 32'h0;
    end
    crc = flit_crc(logical);
    for (int b = 0; b < CRC_BYTES; b++) logical[8*(CRC_OFFSET+b)+:8] = crc[63-8*b-:8];
    return fill_parity(interleave(logical));
  endfunction

  function automatic bit picked(int from_side, injection_t injection, flit_hdr_t hdr, bit is_new);
    unique case (injection.pick)
      PICK_NEW: return is_new;
      PICK_SEQ: return is_new && int'(hdr.seq) == injection.value;
      PICK_MIDDLE: return is_new && link_mon[from_side].middle_of_three();
      PICK_ANY: return 1;
      PICK_NAK: return int'(hdr.ack_type) == injection.value;
      PICK_REPLAY: return hdr.flit_type == FLIT_PAYLOAD && !is_new;
      PICK_PAIR:
      return is_new && last_new_at[from_side] + 1 == cycle && in_flight[from_side].size() > 0 &&
          in_flight[from_side][$].payload;
      default: return 0;
    endcase
  endfunction

  function automatic bit is_up();
    return link_up && link_mon[0].limits_complete() && link_mon[1].limits_complete();
  endfunction

  function automatic int max_gap(int from_side);
    int worst;
    worst = 0;
    for (int i = 0; i < gaps[from_side].size(); i++)
    if (gaps[from_side][i] > worst) worst = gaps[from_side][i];
    return worst;
  endfunction

  function automatic void drop_all();
    for (int d = 0; d < 2; d++) drop_side(d);
  endfunction

  function automatic void drop_side(int d);
    in_flight[d].delete();
    bad_at[d].delete();
    link_mon[d].new_session();
    for (int sel = 0; sel < NUM_CU_SEL; sel++) held_known[d][sel] = 0;
    reclaim_active[0] = 1'b0;
    reclaim_active[1] = 1'b0;
  endfunction

  // A good flit whose update is for a held counter carries the last limit delivered before
  // the hold instead, under a CRC made here. The limits are cumulative, so the receiver
  // sees the sender return nothing of that counter until the hold ends.
  function automatic void hold_credits(int from_side, ref item_t item);
    logic [FLIT_W-1:0] logical;
    flit_hdr_t hdr;
    logic [CRC_W-1:0] crc;
    int sel;
    if (item.uncorrectable != 0) return;
    logical = deinterleave(item.flit);
    if (!flit_crc_ok(logical)) return;
    hdr = flit_header(logical);
    if (!hdr.cu_valid || int'(hdr.cu_sel) >= NUM_CU_SEL) return;
    sel = int'(hdr.cu_sel);
    if (!credit_hold[from_side][sel] || !held_known[from_side][sel]) begin
      held_limit[from_side][sel] = int'(hdr.cu_value);
      held_known[from_side][sel] = 1;
      return;
    end
    if (int'(hdr.cu_value) == held_limit[from_side][sel]) return;
    hdr.cu_value = CREDIT_W'(held_limit[from_side][sel]);
    logical[FLIT_HDR_W-1:0] = hdr;
    crc = flit_crc(logical);
    for (int b = 0; b < CRC_BYTES; b++) logical[8*(CRC_OFFSET+b)+:8] = crc[63-8*b-:8];
    item.flit = fill_parity(interleave(logical));
    held_updates[from_side]++;
  endfunction

  // Flips 1 to 3 distinct bits in the data bytes of one group, which the CRC always detects
  function automatic logic [FLIT_W-1:0] corrupt(logic [FLIT_W-1:0] wire_flit, int group);
    int flips;
    int bit_index;
    int done_bits [$];
    flips = rng.range(1, 3);
    while (done_bits.size() < flips) begin
      bit_index = 8 * GROUP_BASE[group] + rng.range(0, 8 * GROUP_DATA[group] - 1);
      if (bit_index inside {done_bits}) continue;
      done_bits.push_back(bit_index);
      wire_flit[bit_index] = ~wire_flit[bit_index];
    end
    return wire_flit;
  endfunction

  function automatic void apply(ref item_t item, input int kind, input int group);
    unique case (kind)
      INJ_CORRECTED: item.corrected[group] = 1'b1;
      INJ_UNCORRECTABLE: begin
        item.uncorrectable[group] = 1'b1;
        item.flit = corrupt(item.flit, group);
        item.bad = 1;
      end
      INJ_LOST: item.lost = 1;
      INJ_FORGED: item.flit = forge(item.flit);
      default: begin
        item.flit = corrupt(item.flit, group);
        item.bad  = 1;
      end
    endcase
  endfunction

  task automatic take(int from_side);
    item_t item;
    logic [FLIT_W-1:0] logical;
    flit_hdr_t hdr;
    bit is_new;
    logical = deinterleave(tx_flit_i[from_side]);
    hdr = flit_header(logical);
    item.payload = hdr.flit_type == FLIT_PAYLOAD;
    item.seq = int'(hdr.seq);
    is_new = item.payload && int'(hdr.seq) == link_mon[from_side].next_seq;
    catch_confirmation(1 - from_side, hdr);
    link_mon[from_side].on_tx(tx_flit_i[from_side], is_up());
    item.flit = fill_parity(tx_flit_i[from_side]);
    item.corrected = '0;
    item.uncorrectable = '0;
    item.bad = 0;
    item.lost = blackout[from_side];
    item.deliver_at = cycle + longint'(latency);
    if (planned[from_side].size() > 0 && picked(from_side, planned[from_side][0], hdr, is_new))
    begin
      if (planned[from_side][0].skip > 0) begin
        planned[from_side][0].skip--;
      end else begin
        // A pair takes the new flit of the cycle before too, which is still in flight
        if (planned[from_side][0].pick == PICK_PAIR) begin
          item_t earlier;
          earlier = in_flight[from_side].pop_back();
          apply(earlier, planned[from_side][0].kind, planned[from_side][0].group);
          in_flight[from_side].push_back(earlier);
          injected[from_side][planned[from_side][0].kind]++;
          injected_at[from_side].push_back(cycle - 1);
          injected_seq[from_side].push_back(earlier.seq);
        end
        apply(item, planned[from_side][0].kind, planned[from_side][0].group);
        // The flit replaced must hold whole TLPs only, so that its neighbours stay legal
        if (planned[from_side][0].kind == INJ_FORGED) begin
          forged_at = longint'(cycle);
          forged_clean = hdr.first_start == 0 && link_mon[from_side].cont_dw == 0 &&
              link_mon[from_side].partial_hdr.size() == 0;
        end
        injected[from_side][planned[from_side][0].kind]++;
        injected_at[from_side].push_back(cycle);
        injected_seq[from_side].push_back(item.payload ? item.seq : -1);
        void'(planned[from_side].pop_front());
      end
    end
    for (int kind = 0; kind < 3; kind++) begin
      if (rate[from_side][kind] > 0 && rng.range(0, 9999) < rate[from_side][kind]) begin
        apply(item, kind, rng.range(0, 2));
        injected[from_side][kind]++;
      end
    end
    if (is_new) last_new_at[from_side] = cycle;
    if (!cut_pending[from_side]) in_flight[from_side].push_back(item);
  endtask

  task automatic deliver(int from_side);
    item_t item;
    int to_side;
    logic [FLIT_W-1:0] logical;
    bit good;
    to_side = 1 - from_side;
    rx_valid_o[to_side] <= 1'b0;
    if (in_flight[from_side].size() == 0 || in_flight[from_side][0].deliver_at > cycle) return;
    item = in_flight[from_side].pop_front();
    if (!link_up || !link_up_o[to_side]) return;
    if (item.lost) begin
      if (item.payload && !bad_at[from_side].exists(item.seq)) bad_at[from_side][item.seq] = cycle;
      return;
    end
    if ((update_planned[from_side] || drop_confirmations[from_side]) && item.uncorrectable == 0 &&
        flit_crc_ok(deinterleave(item.flit))) begin
      flit_hdr_t hdr;
      credit_update_t none;
      hdr = flit_header(deinterleave(item.flit));
      if (update_planned[from_side] && cycle >= update_from[from_side] &&
          hdr.flit_type == FLIT_NOP) begin
        item.flit = with_update(item.flit, planned_update[from_side]);
        update_planned[from_side] = 1'b0;
        update_delivered_at[from_side] = longint'(cycle);
      end else if (drop_confirmations[from_side] && hdr.cu_valid &&
                   hdr.cu_sel >= CU_CONFIRM0_HDR) begin
        none = '0;
        item.flit = with_update(item.flit, none);
        confirmations_dropped[from_side]++;
        if (hdr.flit_type != FLIT_NOP) confirmations_in_payload[from_side]++;
      end
    end
    if (reclaim_active[from_side] && item.uncorrectable == 0 &&
        flit_crc_ok(deinterleave(item.flit)))
      put_reclaim(from_side, item);
    hold_credits(from_side, item);
    rx_valid_o[to_side] <= 1'b1;
    rx_flit_o[to_side] <= item.flit;
    rx_corrected_o[to_side] <= item.corrected;
    rx_uncorrectable_o[to_side] <= item.uncorrectable;
    delivered[from_side]++;
    logical = deinterleave(item.flit);
    good = item.uncorrectable == 0 && flit_crc_ok(logical);
    if (!good) delivered_bad[from_side]++;
    if (item.corrected != 0) delivered_corrected[from_side]++;
    if (good) link_mon[to_side].on_limit(flit_header(logical));
    if (!item.payload) return;
    if (!good && !bad_at[from_side].exists(item.seq)) bad_at[from_side][item.seq] = cycle;
    if (good && bad_at[from_side].exists(item.seq)) begin
      gaps[from_side].push_back(int'(cycle - bad_at[from_side][item.seq]));
      bad_at[from_side].delete(item.seq);
    end
  endtask

  always @(posedge clk_i) begin
    bit want_up;

    // Link state shared by both ends
    want_up = link_request && core_rst_ni[0] && core_rst_ni[1] && retrain_hold == 0;
    if (retrain_hold > 0) retrain_hold--;
    if (link_up && (retrain_i[0] === 1'b1 || retrain_i[1] === 1'b1)) begin
      retrains++;
      retrain_hold = retrain_down;
      want_up = 0;
    end
    if (!want_up) begin
      if (link_up) begin
        link_drops++;
        drop_all();
      end
      link_up  = 0;
      up_count = 0;
    end else if (!link_up) begin
      up_count++;
      if (up_count >= link_delay) begin
        link_up = 1;
        drop_all();
      end
    end
    for (int s = 0; s < 2; s++) link_up_o[s] <= link_up && side_up[s];

    // Slots and transmit
    for (int s = 0; s < 2; s++) begin
      if (tx_ready_o[s] && link_mon[s] != null) link_mon[s].on_slot();
      if (tx_ready_o[s] && tx_valid_i[s] === 1'b1) begin
        if (link_up && link_up_o[s]) take(s);
      end else if (tx_ready_o[s] && cut_pending[s]) begin
        drop_side(s);
        cut_pending[s] = 1'b0;
        cut_at[s] = longint'(cycle);
      end
    end
    slot_phase += 25;
    slot = slot_phase >= 48;
    if (slot) slot_phase -= 48;
    for (int s = 0; s < 2; s++) tx_ready_o[s] <= slot;

    // Receive
    for (int s = 0; s < 2; s++) deliver(s);
  end

  initial begin
    for (int s = 0; s < 2; s++) begin
      tx_ready_o[s] = 1'b0;
      link_up_o[s] = 1'b0;
      rx_valid_o[s] = 1'b0;
      rx_flit_o[s] = '0;
      rx_corrected_o[s] = '0;
      rx_uncorrectable_o[s] = '0;
    end
  end
endmodule
