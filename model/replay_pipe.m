-- Replay pipeline cycle by cycle: framer and replay buffer at one end, checker and hold buffer at the other

const
  SEQ_MOD : 8;
  -- The replay buffer has exactly one entry per unacknowledged flit
  WINDOW : 2;
  HOLD_DEPTH : 2;
  HOLD_BANKS : 2;
  FWD_DELAY : 2;
  REV_DELAY : 1;
  FAULT_BUDGET : 2;
  RETRAIN_EXPIRIES : 4;
  -- Cycles from the nak decision to the header that carries it
  NAK_HEADER_CYCLES : 2;
  -- Cycles from acting on a nak to the framer sending the requested flit
  REPLAY_CYCLES : 3;

type
  seq_t : 0..SEQ_MOD-1;
  span_t : 0..SEQ_MOD-1;
  abs_t : 0..2*SEQ_MOD-1;
  replay_index_t : 0..WINDOW-1;
  hold_index_t : 0..HOLD_DEPTH-1;
  link_kind_t : enum { IDLE, PAYLOAD, NOP, BAD };
  ack_type_t : enum { ACK, SEL_NAK, GBN_NAK };
  rx_mode_t : enum { RX_ACKING, RX_SELECTIVE, RX_GO_BACK };

  -- Flit contents as the model tracks them. The wrap bit is bookkeeping of the
  -- model. It counts from the receiver's release pointer and flips with it.
  data_t : record
    seq : seq_t;
    wrap : boolean;
  end;

  link_flit_t : record
    kind : link_kind_t;
    seq : seq_t;
    data : data_t;
  end;

  header_t : record
    valid : boolean;
    ack_type : ack_type_t;
    ack_seq : seq_t;
    nak_id : boolean;
  end;

var
  -- Transmitter
  tx_next : seq_t;
  tx_oldest : seq_t;
  tx_oldest_wrap : boolean;
  tx_go_back : boolean;
  tx_replay_ptr : seq_t;
  tx_sel_pending : boolean;
  tx_sel_seq : seq_t;
  tx_last_type : ack_type_t;
  tx_last_seq : seq_t;
  tx_last_nak_id : boolean;
  tx_expiries : 0..RETRAIN_EXPIRIES;
  tx_slot_last : boolean;
  replay_ram : array [replay_index_t] of data_t;
  -- Read data register of the replay buffer, tagged by sequence number
  replay_read : data_t;

  -- Links, the last stage is the one the far end takes
  fwd : array [1..FWD_DELAY] of link_flit_t;
  rev : array [1..REV_DELAY] of header_t;

  -- Receiver
  rx_mode : rx_mode_t;
  rx_expected : seq_t;
  rx_hold_next : seq_t;
  rx_nak_id : boolean;
  rx_nak_id_sent : boolean;
  rx_release : seq_t;
  rx_write : data_t;
  hold_ram : array [hold_index_t] of data_t;
  rx_out_full : boolean;
  rx_slot_last : boolean;

  -- Bookkeeping of the model
  faults : 0..FAULT_BUDGET;
  acted : boolean;
  nop_seen : boolean;
  nak_wait : 0..NAK_HEADER_CYCLES;
  replay_wait : 0..REPLAY_CYCLES;
  replay_wait_seq : seq_t;
  -- The latest copy of an unacknowledged flit was lost or corrupted
  lost : array [replay_index_t] of boolean;

-- Sequence arithmetic

function span(later : seq_t; earlier : seq_t) : span_t;
begin
  return (later + SEQ_MOD - earlier) % SEQ_MOD;
end;

function inc(s : seq_t) : seq_t;
begin
  return (s + 1) % SEQ_MOD;
end;

function is_ahead(later : seq_t; earlier : seq_t) : boolean;
begin
  return span(later, earlier) < SEQ_MOD / 2;
end;

function abs_of(s : seq_t; wrap : boolean) : abs_t;
begin
  return (wrap ? s + SEQ_MOD : s);
end;

function abs_span(later : abs_t; earlier : abs_t) : abs_t;
begin
  return (later + 2 * SEQ_MOD - earlier) % (2 * SEQ_MOD);
end;

-- Transmitter

function tx_wrap_of(s : seq_t) : boolean;
begin
  return (s < tx_oldest) != tx_oldest_wrap;
end;

function tx_outstanding() : span_t;
begin
  return span(tx_next, tx_oldest);
end;

function tx_replay_due() : boolean;
begin
  return tx_sel_pending | tx_go_back;
end;

function tx_replay_target() : seq_t;
begin
  return (tx_sel_pending ? tx_sel_seq : tx_replay_ptr);
end;

function tx_next_to_send() : seq_t;
begin
  return (tx_replay_due() ? tx_replay_target() : tx_next);
end;

procedure tx_start_go_back(from : seq_t);
begin
  tx_sel_pending := false;
  undefine tx_sel_seq;
  if from = tx_next then
    tx_go_back := false;
    undefine tx_replay_ptr;
  else
    tx_go_back := true;
    tx_replay_ptr := from;
  end;
end;

procedure start_replay_wait(s : seq_t);
begin
  if s != tx_next then
    replay_wait := 0;
    replay_wait_seq := s;
  end;
end;

procedure tx_take_header(h : header_t);
var
  advance : span_t;
  old_oldest : seq_t;
begin
  advance := span(h.ack_seq, tx_oldest);
  assert advance <= tx_outstanding() "ack outside the window";

  -- Cumulative ack, freeing replay buffer entries
  if advance > 0 then
    old_oldest := tx_oldest;
    if h.ack_seq < tx_oldest then
      tx_oldest_wrap := !tx_oldest_wrap;
    end;
    for i : replay_index_t do
      if span((old_oldest + i) % SEQ_MOD, old_oldest) < advance then
        lost[(old_oldest + i) % WINDOW] := false;
        undefine replay_ram[(old_oldest + i) % WINDOW];
      end;
    end;
    tx_oldest := h.ack_seq;
    tx_expiries := 0;
    faults := 0;
    if tx_go_back & span(tx_replay_ptr, old_oldest) < advance then
      tx_start_go_back(tx_oldest);
    end;
    if tx_sel_pending & span(tx_sel_seq, old_oldest) < advance then
      tx_sel_pending := false;
      undefine tx_sel_seq;
    end;
    if !isundefined(replay_wait_seq) then
      if span(replay_wait_seq, old_oldest) < advance then
        undefine replay_wait;
        undefine replay_wait_seq;
      end;
    end;
  end;

  -- Nak, acted on once
  if h.ack_type != ACK
     & (h.ack_type != tx_last_type
        | h.ack_seq != tx_last_seq
        | h.nak_id != tx_last_nak_id) then
    if h.nak_id = rx_nak_id then
      assert !acted "acted twice on one nak";
      acted := true;
    end;
    if h.ack_type = GBN_NAK then
      tx_start_go_back(h.ack_seq);
    elsif h.ack_seq != tx_next then
      tx_sel_pending := true;
      tx_sel_seq := h.ack_seq;
    end;
    start_replay_wait(h.ack_seq);
  end;
  tx_last_type := h.ack_type;
  if h.ack_type = ACK then
    undefine tx_last_seq;
    undefine tx_last_nak_id;
  else
    tx_last_seq := h.ack_seq;
    tx_last_nak_id := h.nak_id;
  end;
end;

-- Receiver

function rx_has_space(s : seq_t) : boolean;
begin
  return span(s, rx_release) < HOLD_DEPTH;
end;

function hold_entry(s : seq_t) : hold_index_t;
begin
  return s % HOLD_DEPTH;
end;

function hold_bank(s : seq_t) : 0..HOLD_BANKS-1;
begin
  return s % HOLD_BANKS;
end;

function rx_header() : header_t;
var
  h : header_t;
begin
  h.valid := true;
  switch rx_mode
  case RX_ACKING:
    h.ack_type := ACK;
  case RX_SELECTIVE:
    h.ack_type := SEL_NAK;
  case RX_GO_BACK:
    h.ack_type := GBN_NAK;
  end;
  h.ack_seq := rx_expected;
  h.nak_id := rx_nak_id;
  return h;
end;

-- The header would change nothing at the transmitter
function is_stale(h : header_t) : boolean;
begin
  if !h.valid then
    return true;
  end;
  if h.ack_seq != tx_oldest | h.ack_type != tx_last_type then
    return false;
  end;
  return h.ack_type = ACK
       | (h.ack_seq = tx_last_seq & h.nak_id = tx_last_nak_id);
end;

procedure rx_drop_held();
var
  s : seq_t;
begin
  for i : hold_index_t do
    s := (rx_release + (i + HOLD_DEPTH - rx_release % HOLD_DEPTH) % HOLD_DEPTH) % SEQ_MOD;
    if span(s, rx_release) > span(rx_expected, rx_release) then
      undefine hold_ram[i];
    end;
  end;
end;

-- A nak that no header has carried yet is replaced under the same identifier.
-- The header stamped in this very cycle counts as carrying it.
-- Some flit from first up to but not including last has lost its latest copy
function lost_between(first : seq_t; last : seq_t) : boolean;
var
  s : seq_t;
begin
  for i : replay_index_t do
    s := (first + i) % SEQ_MOD;
    if span(s, first) < span(last, first) & lost[s % WINDOW] then
      return true;
    end;
  end;
  return false;
end;

-- A selective nak is given up for a bad flit, a full hold buffer or a gap
-- that really lost a flit, never for a gap that a replay is still filling
procedure rx_nak(mode : rx_mode_t; excused : boolean);
begin
  if rx_mode = RX_SELECTIVE & mode = RX_GO_BACK then
    assert excused "selective nak given up for a flit still in flight";
  end;
  if rx_nak_id_sent then
    rx_nak_id := !rx_nak_id;
    rx_nak_id_sent := false;
  end;
  acted := false;
  if isundefined(nak_wait) then
    nak_wait := 0;
  end;
  rx_mode := mode;
  if mode = RX_GO_BACK then
    rx_drop_held();
    undefine rx_hold_next;
  else
    rx_hold_next := inc(rx_expected);
  end;
end;

-- Returns whether the flit is to be written into the hold buffer
function rx_decide_payload(s : seq_t) : boolean;
var
  ahead : span_t;
  held : span_t;
begin
  ahead := span(s, rx_expected);
  if !is_ahead(s, rx_expected) then
    assert span(rx_expected, s) <= WINDOW "payload flit from outside the window";
    return false;
  end;
  assert ahead < WINDOW "payload flit beyond the window";

  switch rx_mode
  case RX_ACKING:
    if ahead = 0 & rx_has_space(s) then
      rx_expected := inc(s);
      return true;
    elsif ahead = 1 & rx_has_space(s) then
      rx_nak(RX_SELECTIVE, false);
      rx_hold_next := inc(s);
      return true;
    else
      rx_nak(RX_GO_BACK, false);
    end;

  case RX_SELECTIVE:
    held := span(rx_hold_next, rx_expected);
    if ahead = 0 & rx_has_space(s) then
      rx_expected := rx_hold_next;
      rx_mode := RX_ACKING;
      undefine rx_hold_next;
      return true;
    elsif ahead > 0 & ahead < held then
      -- already held
    elsif ahead = held & rx_has_space(s) then
      rx_hold_next := inc(s);
      return true;
    else
      rx_nak(RX_GO_BACK, ahead = 0 | ahead = held | lost_between(rx_hold_next, s));
    end;

  case RX_GO_BACK:
    if ahead = 0 then
      if rx_has_space(s) then
        rx_expected := inc(s);
        rx_mode := RX_ACKING;
        return true;
      else
        rx_nak(RX_GO_BACK, true);
      end;
    end;
  end;
  return false;
end;

procedure rx_decide_nop(s : seq_t);
var
  ahead : span_t;
begin
  ahead := span(s, rx_expected);
  if !is_ahead(s, rx_expected) then
    assert span(rx_expected, s) <= WINDOW "NOP from outside the window";
    return;
  end;
  assert ahead <= WINDOW "NOP beyond the window";

  switch rx_mode
  case RX_ACKING:
    if ahead = 1 then
      rx_nak(RX_SELECTIVE, false);
    elsif ahead > 1 then
      rx_nak(RX_GO_BACK, false);
    end;
  case RX_SELECTIVE:
    if ahead > span(rx_hold_next, rx_expected) then
      rx_nak(RX_GO_BACK, lost_between(rx_hold_next, s));
    end;
  case RX_GO_BACK:
  end;
end;

procedure rx_decide_bad();
begin
  switch rx_mode
  case RX_ACKING:
    rx_nak(RX_SELECTIVE, false);
  case RX_SELECTIVE:
    rx_nak(RX_GO_BACK, true);
  case RX_GO_BACK:
  end;
end;

procedure flip_wraps();
begin
  tx_oldest_wrap := !tx_oldest_wrap;
  for i : replay_index_t do
    if !isundefined(replay_ram[i].seq) then
      replay_ram[i].wrap := !replay_ram[i].wrap;
    end;
  end;
  if !isundefined(replay_read.seq) then
    replay_read.wrap := !replay_read.wrap;
  end;
  for i : 1..FWD_DELAY do
    if fwd[i].kind = PAYLOAD then
      fwd[i].data.wrap := !fwd[i].data.wrap;
    end;
  end;
  if !isundefined(rx_write.seq) then
    rx_write.wrap := !rx_write.wrap;
  end;
  for i : hold_index_t do
    if !isundefined(hold_ram[i].seq) then
      hold_ram[i].wrap := !hold_ram[i].wrap;
    end;
  end;
end;

function payload_in_flight() : boolean;
begin
  for i : 1..FWD_DELAY do
    if fwd[i].kind = PAYLOAD then
      return true;
    end;
  end;
  return false;
end;

-- Nothing in flight or pending can move the ack any more, the hold buffer
-- has drained and NOPs have told the receiver what comes next. The replay
-- timer is longer than all of that, so only here does it expire in the count
-- toward a retrain.
function tx_stuck() : boolean;
begin
  for i : 1..REV_DELAY do
    if !is_stale(rev[i]) then
      return false;
    end;
  end;
  return tx_oldest != tx_next
       & !tx_replay_due()
       & !payload_in_flight()
       & is_stale(rx_header())
       & rx_release = rx_expected
       & isundefined(rx_write.seq)
       & !rx_out_full
       & nop_seen;
end;

procedure link_up();
begin
  tx_next := 0;
  tx_oldest := 0;
  tx_oldest_wrap := false;
  tx_go_back := false;
  undefine tx_replay_ptr;
  tx_sel_pending := false;
  undefine tx_sel_seq;
  tx_last_type := ACK;
  undefine tx_last_seq;
  undefine tx_last_nak_id;
  tx_expiries := 0;
  tx_slot_last := false;
  undefine replay_ram;
  undefine replay_read;

  for i : 1..FWD_DELAY do
    fwd[i].kind := IDLE;
    undefine fwd[i].seq;
    undefine fwd[i].data;
  end;
  for i : 1..REV_DELAY do
    rev[i].valid := false;
    undefine rev[i].ack_type;
    undefine rev[i].ack_seq;
    undefine rev[i].nak_id;
  end;

  rx_mode := RX_ACKING;
  rx_expected := 0;
  undefine rx_hold_next;
  rx_nak_id := false;
  rx_nak_id_sent := true;
  rx_release := 0;
  undefine rx_write;
  undefine hold_ram;
  rx_out_full := false;
  rx_slot_last := false;

  faults := 0;
  acted := false;
  nop_seen := false;
  for i : replay_index_t do
    lost[i] := false;
  end;
  undefine nak_wait;
  undefine replay_wait;
  undefine replay_wait_seq;
end;

startstate "link up"
begin
  link_up();
end;

-- One clock cycle. The inputs are the two ends' slots, whether the packer
-- has a flit and the unpacker's ready.
ruleset tx_slot : boolean;
        rx_slot : boolean;
        new_ready : boolean;
        unpack_ready : boolean do
rule "cycle"
  -- Slots come every one or two cycles at each end
  (tx_slot | tx_slot_last)
  & (rx_slot | rx_slot_last)
  & (new_ready -> tx_slot & !tx_replay_due() & tx_outstanding() < WINDOW)
  & (unpack_ready -> rx_out_full)
==>
var
  arriving : link_flit_t;
  header_in : header_t;
  sent : link_flit_t;
  stamp : header_t;
  write_now : data_t;
  store : boolean;
  target : seq_t;
  release_bank_busy : boolean;
  expected_start : seq_t;
begin
  arriving := fwd[FWD_DELAY];
  header_in := rev[REV_DELAY];

  -- Budget bookkeeping for what was decided last cycle
  if !isundefined(nak_wait) then
    if rx_slot then
      undefine nak_wait;
    else
      assert nak_wait < NAK_HEADER_CYCLES "nak missed its header budget";
      nak_wait := nak_wait + 1;
    end;
  end;
  if !isundefined(replay_wait) then
    assert replay_wait < REPLAY_CYCLES "replay missed its budget";
    replay_wait := replay_wait + 1;
  end;

  ---- Transmitter, from the state at the start of the cycle

  undefine sent;
  sent.kind := IDLE;
  if tx_replay_due() then
    target := tx_replay_target();
  end;

  -- Framer: replay, else new, else NOP
  if tx_slot then
    if tx_replay_due() then
      if !isundefined(replay_read.seq) then
        if replay_read.seq = target then
          sent.kind := PAYLOAD;
          sent.seq := target;
          sent.data := replay_read;
        end;
      end;
    elsif new_ready then
      sent.kind := PAYLOAD;
      sent.seq := tx_next;
      sent.data.seq := tx_next;
      sent.data.wrap := tx_wrap_of(tx_next);
    end;
    if sent.kind = IDLE then
      sent.kind := NOP;
      sent.seq := tx_next_to_send();
    end;
  end;

  -- Replay buffer read, one cycle ahead of the framer
  if tx_replay_due() & !(sent.kind = PAYLOAD) then
    assert !(tx_slot & new_ready) "two accesses to the replay buffer";
    if isundefined(replay_read.seq) then
      replay_read := replay_ram[target % WINDOW];
    elsif replay_read.seq != target then
      replay_read := replay_ram[target % WINDOW];
    end;
    assert !isundefined(replay_read.seq) "replay read an empty entry";
    assert replay_read.seq = target "replay read an overwritten entry";
  end;

  -- State updates of the framer
  if sent.kind = PAYLOAD then
    nop_seen := false;
    lost[sent.seq % WINDOW] := false;
    if !isundefined(replay_wait_seq) then
      if replay_wait_seq = sent.seq then
        undefine replay_wait;
        undefine replay_wait_seq;
      end;
    end;
    if tx_replay_due() then
      undefine replay_read;
      if tx_sel_pending then
        tx_sel_pending := false;
        undefine tx_sel_seq;
      else
        tx_replay_ptr := inc(tx_replay_ptr);
        if tx_replay_ptr = tx_next then
          tx_go_back := false;
          undefine tx_replay_ptr;
        end;
      end;
    else
      -- The entry of the flit WINDOW behind is free, or the window would be full
      replay_ram[tx_next % WINDOW] := sent.data;
      tx_next := inc(tx_next);
    end;
  end;
  if !tx_replay_due() then
    undefine replay_read;
  end;

  -- Acks and naks from the far end, after the framer
  if header_in.valid then
    tx_take_header(header_in);
    nop_seen := false;
  end;

  tx_slot_last := tx_slot;

  ---- Receiver, from the state at the start of the cycle

  -- Header stamp of the far end's framer. A nak decided below in the same
  -- cycle clears the sent flag again.
  if rx_slot then
    stamp := rx_header();
    rx_nak_id_sent := true;
  else
    undefine stamp;
    stamp.valid := false;
  end;

  -- Hold buffer write decided last cycle, which wins its bank
  write_now := rx_write;
  undefine rx_write;
  if !isundefined(write_now.seq) then
    assert isundefined(hold_ram[hold_entry(write_now.seq)].seq) "hold entry overwritten";
    hold_ram[hold_entry(write_now.seq)] := write_now;
  end;

  -- Sequence decision on the arriving flit, against the state at the start
  -- of the cycle
  expected_start := rx_expected;
  if arriving.kind = BAD then
    rx_decide_bad();
  elsif arriving.kind = NOP then
    rx_decide_nop(arriving.seq);
    if arriving.seq = tx_next_to_send() & tx_oldest != tx_next then
      nop_seen := true;
    end;
  elsif arriving.kind = PAYLOAD then
    store := rx_decide_payload(arriving.seq);
    if store then
      rx_write := arriving.data;
      assert arriving.data.seq = arriving.seq "payload under the wrong sequence number";
    end;
  end;

  -- Release to the unpacker, one read a cycle on the bank not being written
  if unpack_ready then
    rx_out_full := false;
  end;
  release_bank_busy := false;
  if !isundefined(write_now.seq) then
    release_bank_busy := hold_bank(write_now.seq) = hold_bank(rx_release);
  end;
  if rx_release != expected_start & !rx_out_full & !release_bank_busy then
    if !isundefined(write_now.seq) then
      assert hold_bank(write_now.seq) != hold_bank(rx_release) "two accesses to one hold bank";
    end;
    assert !isundefined(hold_ram[hold_entry(rx_release)].seq) "released an empty hold entry";
    assert hold_ram[hold_entry(rx_release)].seq = rx_release
           & !hold_ram[hold_entry(rx_release)].wrap "released the wrong flit";
    undefine hold_ram[hold_entry(rx_release)];
    rx_out_full := true;
    rx_release := inc(rx_release);
    if rx_release = 0 then
      flip_wraps();
      if sent.kind = PAYLOAD then
        sent.data.wrap := !sent.data.wrap;
      end;
    end;
  end;

  rx_slot_last := rx_slot;

  ---- Links move one stage
  for i : 1..FWD_DELAY do
    if i < FWD_DELAY then
      fwd[FWD_DELAY - i + 1] := fwd[FWD_DELAY - i];
    end;
  end;
  fwd[1] := sent;
  if sent.kind != PAYLOAD then
    undefine fwd[1].data;
  end;
  if sent.kind = IDLE then
    undefine fwd[1].seq;
  end;
  for i : 1..REV_DELAY do
    if i < REV_DELAY then
      rev[REV_DELAY - i + 1] := rev[REV_DELAY - i];
    end;
  end;
  rev[1] := stamp;
end;
end;

-- Faults strike the flit or header that the far end takes next
procedure mark_lost();
begin
  if fwd[FWD_DELAY].kind = PAYLOAD then
    if span(fwd[FWD_DELAY].seq, tx_oldest) < tx_outstanding() then
      lost[fwd[FWD_DELAY].seq % WINDOW] := true;
    end;
  end;
end;

rule "corrupt flit"
  fwd[FWD_DELAY].kind != IDLE & fwd[FWD_DELAY].kind != BAD & faults < FAULT_BUDGET
==>
begin
  mark_lost();
  fwd[FWD_DELAY].kind := BAD;
  undefine fwd[FWD_DELAY].seq;
  undefine fwd[FWD_DELAY].data;
  faults := faults + 1;
end;

rule "lose flit"
  fwd[FWD_DELAY].kind != IDLE & faults < FAULT_BUDGET
==>
begin
  mark_lost();
  fwd[FWD_DELAY].kind := IDLE;
  undefine fwd[FWD_DELAY].seq;
  undefine fwd[FWD_DELAY].data;
  faults := faults + 1;
end;

rule "lose header"
  rev[REV_DELAY].valid & faults < FAULT_BUDGET
==>
begin
  undefine rev[REV_DELAY];
  rev[REV_DELAY].valid := false;
  faults := faults + 1;
end;

procedure tx_expire();
begin
  tx_start_go_back(tx_oldest);
  start_replay_wait(tx_oldest);
  nop_seen := false;
end;

rule "replay timer expires"
  tx_stuck() & tx_expiries < RETRAIN_EXPIRIES
==>
begin
  tx_expire();
  tx_expiries := tx_expiries + 1;
end;

-- Safety must hold whatever the timer setting
rule "replay timer expires early"
  tx_oldest != tx_next
==>
begin
  tx_expire();
end;

-- Link down after the fourth expiry flushes both ends
rule "retrain"
  tx_expiries = RETRAIN_EXPIRIES
==>
begin
  link_up();
end;

-- Properties

invariant "window never exceeded"
  tx_outstanding() <= WINDOW;

invariant "acked flits were received"
  abs_span(abs_of(rx_expected, rx_expected < rx_release),
           abs_of(tx_oldest, tx_oldest_wrap))
    <= tx_outstanding();

invariant "hold buffer within its size"
  span(rx_expected, rx_release) <= HOLD_DEPTH;

invariant "no replay due when all acked"
  tx_oldest = tx_next -> !tx_replay_due();

invariant "every expiry is paid for by a fault"
  tx_expiries <= faults;

invariant "no retrain"
  tx_expiries < RETRAIN_EXPIRIES;

liveness "all sent flits delivered and acked"
  tx_oldest = tx_next
  & rx_mode = RX_ACKING
  & rx_release = rx_expected
  & isundefined(rx_write.seq)
  & !rx_out_full;
