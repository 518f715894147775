-- Replay protocol at message level: one transmitter, one receiver, two lossy channels

const
  SEQ_MOD : 8;
  WINDOW : 3;
  HOLD_DEPTH : 4;
  FWD_DEPTH : 1;
  REV_DEPTH : 1;
  -- Channel faults allowed between two steps of ack progress
  FAULT_BUDGET : 3;
  RETRAIN_EXPIRIES : 4;

type
  seq_t : 0..SEQ_MOD-1;
  span_t : 0..SEQ_MOD-1;
  abs_t : 0..2*SEQ_MOD-1;
  hold_index_t : 0..HOLD_DEPTH-1;
  flit_kind_t : enum { PAYLOAD, NOP, BAD };
  ack_type_t : enum { ACK, SEL_NAK, GBN_NAK };
  rx_mode_t : enum { RX_ACKING, RX_SELECTIVE, RX_GO_BACK };

  -- The wrap bit is bookkeeping of the model only. With the sequence number
  -- it names the flit modulo twice the sequence space, so a flit taken for
  -- another one of the same sequence number shows up at delivery. It counts
  -- from the release pointer, so every wrap bit flips when that pointer wraps.
  flit_t : record
    kind : flit_kind_t;
    seq : seq_t;
    wrap : boolean;
  end;

  header_t : record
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
  tx_last_nak_id : boolean;
  tx_last_type : ack_type_t;
  tx_last_seq : seq_t;
  tx_expiries : 0..RETRAIN_EXPIRIES;

  -- Receiver
  rx_mode : rx_mode_t;
  rx_expected : seq_t;
  rx_hold_next : seq_t;
  rx_nak_id : boolean;
  rx_nak_id_sent : boolean;
  rx_release : seq_t;
  rx_hold : array [hold_index_t] of boolean;

  -- Channels, oldest entry first
  fwd : array [0..FWD_DEPTH-1] of flit_t;
  fwd_count : 0..FWD_DEPTH;
  rev : array [0..REV_DEPTH-1] of header_t;
  rev_count : 0..REV_DEPTH;
  faults : 0..FAULT_BUDGET;

  -- The transmitter has acted on the receiver's latest nak
  acted : boolean;
  -- A good NOP has told the receiver the next sequence number to be sent
  nop_seen : boolean;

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

-- Transmitter view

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

-- Sequence number of the next payload flit on the wire, which a NOP carries
function tx_next_to_send() : seq_t;
begin
  if tx_sel_pending then
    return tx_sel_seq;
  elsif tx_go_back then
    return tx_replay_ptr;
  else
    return tx_next;
  end;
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

procedure fwd_push(kind : flit_kind_t; s : seq_t);
begin
  assert fwd_count < FWD_DEPTH "forward channel overflow";
  fwd[fwd_count].kind := kind;
  fwd[fwd_count].seq := s;
  if kind = PAYLOAD then
    fwd[fwd_count].wrap := tx_wrap_of(s);
  else
    undefine fwd[fwd_count].wrap;
  end;
  fwd_count := fwd_count + 1;
end;

procedure fwd_remove(i : 0..FWD_DEPTH-1);
begin
  for j : 0..FWD_DEPTH-1 do
    if j >= i & j < FWD_DEPTH - 1 then
      fwd[j] := fwd[j + 1];
    end;
  end;
  undefine fwd[FWD_DEPTH - 1];
  fwd_count := fwd_count - 1;
end;

procedure rev_remove(i : 0..REV_DEPTH-1);
begin
  for j : 0..REV_DEPTH-1 do
    if j >= i & j < REV_DEPTH - 1 then
      rev[j] := rev[j + 1];
    end;
  end;
  undefine rev[REV_DEPTH - 1];
  rev_count := rev_count - 1;
end;

procedure tx_take_header(h : header_t);
var
  advance : span_t;
  old_oldest : seq_t;
begin
  advance := span(h.ack_seq, tx_oldest);
  assert advance <= tx_outstanding() "ack outside the window";

  -- Cumulative ack
  if advance > 0 then
    old_oldest := tx_oldest;
    if h.ack_seq < tx_oldest then
      tx_oldest_wrap := !tx_oldest_wrap;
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
  end;

  -- A nak repeats its header unchanged, so act on it once. Any nak after an
  -- ACK is a new one.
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
  end;
  tx_last_type := h.ack_type;
  if h.ack_type = ACK then
    undefine tx_last_nak_id;
    undefine tx_last_seq;
  else
    tx_last_nak_id := h.nak_id;
    tx_last_seq := h.ack_seq;
  end;
end;

-- Receiver view

function rx_has_space(s : seq_t) : boolean;
begin
  return span(s, rx_release) < HOLD_DEPTH;
end;

-- Sequence number that hold entry i stands for
function rx_entry_seq(i : hold_index_t) : seq_t;
begin
  return (rx_release + (i + HOLD_DEPTH - rx_release % HOLD_DEPTH) % HOLD_DEPTH) % SEQ_MOD;
end;

procedure rx_store(s : seq_t; wrap : boolean);
begin
  assert isundefined(rx_hold[s % HOLD_DEPTH]) "hold entry overwritten";
  rx_hold[s % HOLD_DEPTH] := wrap;
end;

procedure rx_drop_held();
begin
  for i : hold_index_t do
    if span(rx_entry_seq(i), rx_release) > span(rx_expected, rx_release) then
      undefine rx_hold[i];
    end;
  end;
end;

-- A nak that no header has carried yet is replaced under the same identifier.
-- Toggling twice would bring back the identifier the transmitter last saw.
procedure rx_nak(mode : rx_mode_t);
begin
  if rx_nak_id_sent then
    rx_nak_id := !rx_nak_id;
    rx_nak_id_sent := false;
  end;
  acted := false;
  rx_mode := mode;
  if mode = RX_GO_BACK then
    rx_drop_held();
    undefine rx_hold_next;
  else
    rx_hold_next := inc(rx_expected);
  end;
end;

procedure rx_take_payload(s : seq_t; wrap : boolean);
var
  ahead : span_t;
  held : span_t;
begin
  ahead := span(s, rx_expected);
  if !is_ahead(s, rx_expected) then
    assert span(rx_expected, s) <= WINDOW "payload flit from outside the window";
    return;
  end;
  assert ahead < WINDOW "payload flit beyond the window";

  switch rx_mode
  case RX_ACKING:
    if ahead = 0 & rx_has_space(s) then
      rx_store(s, wrap);
      rx_expected := inc(s);
    elsif ahead = 1 & rx_has_space(s) then
      rx_nak(RX_SELECTIVE);
      rx_store(s, wrap);
      rx_hold_next := inc(s);
    else
      rx_nak(RX_GO_BACK);
    end;

  case RX_SELECTIVE:
    held := span(rx_hold_next, rx_expected);
    if ahead = 0 & rx_has_space(s) then
      rx_store(s, wrap);
      rx_expected := rx_hold_next;
      rx_mode := RX_ACKING;
      undefine rx_hold_next;
    elsif ahead > 0 & ahead < held then
      -- already held
    elsif ahead = held & rx_has_space(s) then
      rx_store(s, wrap);
      rx_hold_next := inc(s);
    else
      rx_nak(RX_GO_BACK);
    end;

  case RX_GO_BACK:
    if ahead = 0 then
      if rx_has_space(s) then
        rx_store(s, wrap);
        rx_expected := inc(s);
        rx_mode := RX_ACKING;
      else
        -- The replay has come and still finds no room: ask again
        rx_nak(RX_GO_BACK);
      end;
    end;
  end;
end;

procedure rx_take_nop(s : seq_t);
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
      rx_nak(RX_SELECTIVE);
    elsif ahead > 1 then
      rx_nak(RX_GO_BACK);
    end;
  case RX_SELECTIVE:
    if ahead > span(rx_hold_next, rx_expected) then
      rx_nak(RX_GO_BACK);
    end;
  case RX_GO_BACK:
  end;
end;

procedure rx_take_bad();
begin
  switch rx_mode
  case RX_ACKING:
    rx_nak(RX_SELECTIVE);
  case RX_SELECTIVE:
    rx_nak(RX_GO_BACK);
  case RX_GO_BACK:
  end;
end;

function rx_header() : header_t;
var
  h : header_t;
begin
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

-- The receiver's header would change nothing at the transmitter
function rx_header_is_stale() : boolean;
var
  h : header_t;
begin
  h := rx_header();
  if h.ack_seq != tx_oldest | h.ack_type != tx_last_type then
    return false;
  end;
  return h.ack_type = ACK
       | (h.ack_seq = tx_last_seq & h.nak_id = tx_last_nak_id);
end;

-- Nothing in flight or pending can move the ack any more. The replay timer
-- is longer than the round trip plus a full hold buffer drain and spans many
-- NOP slots, so only here does it expire in the count toward a retrain.
function tx_stuck() : boolean;
var
  payload_in_flight : boolean;
begin
  payload_in_flight := false;
  for i : 0..FWD_DEPTH-1 do
    if i < fwd_count then
      if fwd[i].kind = PAYLOAD then
        payload_in_flight := true;
      end;
    end;
  end;
  return tx_oldest != tx_next
       & !tx_replay_due()
       & !payload_in_flight
       & rev_count = 0
       & rx_header_is_stale()
       & rx_release = rx_expected
       & nop_seen;
end;

procedure flip_wraps();
begin
  tx_oldest_wrap := !tx_oldest_wrap;
  for i : 0..FWD_DEPTH-1 do
    if i < fwd_count & fwd[i].kind = PAYLOAD then
      fwd[i].wrap := !fwd[i].wrap;
    end;
  end;
  for i : hold_index_t do
    if !isundefined(rx_hold[i]) then
      rx_hold[i] := !rx_hold[i];
    end;
  end;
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
  undefine tx_last_nak_id;
  undefine tx_last_seq;
  tx_expiries := 0;

  rx_mode := RX_ACKING;
  rx_expected := 0;
  undefine rx_hold_next;
  rx_nak_id := false;
  rx_nak_id_sent := true;
  rx_release := 0;
  undefine rx_hold;

  undefine fwd;
  fwd_count := 0;
  undefine rev;
  rev_count := 0;
  faults := 0;
  acted := false;
  nop_seen := false;
end;

startstate "link up"
begin
  link_up();
end;

-- Transmitter

rule "send new flit"
  !tx_replay_due() & tx_outstanding() < WINDOW & fwd_count < FWD_DEPTH
==>
begin
  fwd_push(PAYLOAD, tx_next);
  tx_next := inc(tx_next);
  nop_seen := false;
end;

rule "send replayed flit"
  tx_replay_due() & fwd_count < FWD_DEPTH
==>
begin
  nop_seen := false;
  if tx_sel_pending then
    fwd_push(PAYLOAD, tx_sel_seq);
    tx_sel_pending := false;
    undefine tx_sel_seq;
  else
    fwd_push(PAYLOAD, tx_replay_ptr);
    tx_replay_ptr := inc(tx_replay_ptr);
    if tx_replay_ptr = tx_next then
      tx_go_back := false;
      undefine tx_replay_ptr;
    end;
  end;
end;

-- Also while a replay is due, as the framer does when the replay data is late
rule "send NOP"
  fwd_count < FWD_DEPTH
==>
begin
  fwd_push(NOP, tx_next_to_send());
end;

rule "take header"
  rev_count > 0
==>
var
  h : header_t;
begin
  h := rev[0];
  rev_remove(0);
  tx_take_header(h);
  nop_seen := false;
end;

rule "replay timer expires"
  tx_stuck() & tx_expiries < RETRAIN_EXPIRIES
==>
begin
  tx_start_go_back(tx_oldest);
  tx_expiries := tx_expiries + 1;
  nop_seen := false;
end;

-- Link down flushes both ends, so the flits it drops are lost by design
rule "retrain"
  tx_expiries = RETRAIN_EXPIRIES
==>
begin
  link_up();
end;

-- Safety must hold whatever the timer setting
rule "replay timer expires early"
  tx_oldest != tx_next
==>
begin
  tx_start_go_back(tx_oldest);
  nop_seen := false;
end;

-- Receiver

rule "take flit"
  fwd_count > 0
==>
var
  f : flit_t;
begin
  f := fwd[0];
  fwd_remove(0);
  switch f.kind
  case PAYLOAD:
    rx_take_payload(f.seq, f.wrap);
  case NOP:
    rx_take_nop(f.seq);
    if f.seq = tx_next_to_send() then
      nop_seen := true;
    end;
  case BAD:
    rx_take_bad();
  end;
end;

rule "send header"
  rev_count < REV_DEPTH
==>
begin
  rev[rev_count] := rx_header();
  rev_count := rev_count + 1;
  rx_nak_id_sent := true;
end;

rule "release to unpacker"
  rx_release != rx_expected
==>
var
  entry : hold_index_t;
begin
  entry := rx_release % HOLD_DEPTH;
  assert !isundefined(rx_hold[entry]) "released an empty hold entry";
  assert !rx_hold[entry] "released the wrong flit";
  undefine rx_hold[entry];
  rx_release := inc(rx_release);
  if rx_release = 0 then
    flip_wraps();
  end;
end;

-- Channels

ruleset i : 0..FWD_DEPTH-1 do
  rule "lose flit"
    i < fwd_count & faults < FAULT_BUDGET
  ==>
  begin
    fwd_remove(i);
    faults := faults + 1;
  end;

  rule "corrupt flit"
    i < fwd_count & faults < FAULT_BUDGET & fwd[i].kind != BAD
  ==>
  begin
    fwd[i].kind := BAD;
    undefine fwd[i].seq;
    undefine fwd[i].wrap;
    faults := faults + 1;
  end;
end;

ruleset i : 0..REV_DEPTH-1 do
  rule "lose header"
    i < rev_count & faults < FAULT_BUDGET
  ==>
  begin
    rev_remove(i);
    faults := faults + 1;
  end;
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
  tx_oldest = tx_next & rx_mode = RX_ACKING & rx_release = rx_expected;
