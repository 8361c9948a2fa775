-- ============================================================================
-- jj_link.m : link messages between two ends, lossy channel
-- ============================================================================

-- End A sends data and end B receives it. Both ends send headers, so ACK,
-- RETRY and CREDIT travel from B to A, and both ends run the INIT, idle and
-- control handshakes. A flit taken off the channel as lost stands for a flit
-- that fails its CRC, so it still counts as a wire flit at the receiver.

const
  SEQ_MOD            : 16;
  DEPTH              : 4;
  HOLES              : 2;
  CHAN_DEPTH         : 1;
  PID_MOD            : 16;
  CREDIT_UNIT        : 2;
  CREDIT_MOD         : 4;
  ADVERTISED         : 6;
  PKT_MAX            : 2;
  COUNTDOWN          : 2;

  USE_LOSS           : true;
  USE_CREDIT         : true;
  USE_IDLE           : true;
  USE_WIDTH          : true;
  USE_RESET          : false;

  FIX_GAP_TIMER      : true;
  FIX_IDLE_HOLD      : true;
  FIX_IDLE_ANSWER    : true;
  FIX_CTRL_REPEAT    : true;
  FIX_RESTART_CREDIT : true;
  FIX_ANSWER_HOLD    : true;
  FIX_CROSS_NAK      : true;
  FIX_REPEAT_WAIT    : true;

  END_A              : 0;
  END_B              : 1;

-- ============================================================================
-- Types
-- ============================================================================

type
  seq_t    : 0..SEQ_MOD-1;
  slot_t   : 0..DEPTH-1;
  dist_t   : 0..SEQ_MOD;
  pid_t    : 0..PID_MOD-1;
  end_t    : 0..1;
  cost_t   : 1..PKT_MAX;
  credit_t : 0..ADVERTISED;
  ret_t    : 0..CREDIT_UNIT*CREDIT_MOD-1;
  cval_t   : 0..CREDIT_MOD-1;
  width_t  : 0..1;
  arg_t    : 0..SEQ_MOD-1;

  msg_t  : enum { CREDIT, RETRY_SEL, RETRY_GOBACK, INIT_DONE, WIDTH_REQ,
                  WIDTH_GRANT, WIDTH_SWITCH, IDLE_REQ, IDLE_ACK, IDLE_NAK };
  kind_t : enum { FLIT, QUIET, WAKE };
  -- An end whose request crossed the peer's one answers like a responder
  -- (CROSSED) and may sleep once it also holds the peer's IDLE_ACK.
  idle_t : enum { ACTIVE, REQUESTING, CLOSING, RESPONDING, CROSSED,
                  CROSSED_ACKED, QUIET_TX, ASLEEP, WAKING };
  hole_t : enum { NO_HOLE, NEED_FIRST, WAIT_FIRST, NEED_SECOND, WAIT_SECOND };
  wide_t : enum { W_STABLE, W_REQUEST, W_COUNTDOWN };

  item_t : record
    kind  : kind_t;
    data  : boolean;
    seq   : seq_t;
    ack   : seq_t;
    msg   : msg_t;
    arg   : arg_t;
    pid   : pid_t;
    cost  : cost_t;
    width : width_t;
  end;

  chan_t : record
    items : array [0..CHAN_DEPTH-1] of item_t;
    count : 0..CHAN_DEPTH;
  end;

  entry_t : record
    pid  : pid_t;
    cost : cost_t;
  end;

  -- handshake state kept by both ends
  ctrl_t : record
    idle        : idle_t;
    answer_ack  : boolean;
    answer_nak  : boolean;
    credit_sent : boolean;
    peer_quiet  : boolean;
    must_credit : boolean;
    heard       : boolean;
    done_pend   : boolean;
    done_answer : boolean;
    peer_done   : boolean;
  end;

  tx_t : record
    next_seq : seq_t;
    unacked  : seq_t;
    replay   : array [slot_t] of entry_t;
    select   : array [slot_t] of boolean;
    goback   : boolean;
    walk     : seq_t;
    avail    : credit_t;
    last_val : cval_t;
    next_pid : pid_t;
    head     : cost_t;
    wstate   : wide_t;
    wreq     : boolean;
    count    : 0..COUNTDOWN-1;
    width    : width_t;
  end;

  rx_t : record
    release  : seq_t;
    high     : seq_t;
    store    : array [slot_t] of entry_t;
    hole     : array [slot_t] of hole_t;
    goback   : boolean;
    returned : ret_t;
    sent_val : cval_t;
    held     : credit_t;
    expect   : pid_t;
    grant    : boolean;
    width    : width_t;
    countdown : 0..COUNTDOWN-1;
    bad      : boolean;
  end;

var
  chan       : array [end_t] of chan_t;
  ctrl       : array [end_t] of ctrl_t;
  tx         : tx_t;
  rx         : rx_t;
  in_use     : 0..2*ADVERTISED;
  unreturned : 0..2*ADVERTISED;
  resets     : 0..1;

-- ============================================================================
-- Helpers
-- ============================================================================

function dist(a : seq_t; b : seq_t) : dist_t;
begin
  return (a - b + SEQ_MOD) % SEQ_MOD;
end;

function inc(a : seq_t) : seq_t;
begin
  return (a + 1) % SEQ_MOD;
end;

-- Sequence of slot i in the window that starts at base.
function slot_seq(base : seq_t; i : slot_t) : seq_t;
begin
  return (base + (i - base % DEPTH + DEPTH) % DEPTH) % SEQ_MOD;
end;

function peer(e : end_t) : end_t;
begin
  return 1 - e;
end;

function credit_value() : cval_t;
begin
  if !USE_CREDIT then return 0; end;
  return (rx.returned / CREDIT_UNIT) % CREDIT_MOD;
end;

function holes_used() : dist_t;
var n : dist_t;
begin
  n := 0;
  for i : slot_t do
    if rx.hole[i] != NO_HOLE then n := n + 1; end;
  end;
  return n;
end;

function missing_below_high() : boolean;
begin
  for i : slot_t do
    if i < dist(rx.high, rx.release)
       & isundefined(rx.store[(rx.release + i) % DEPTH].pid) then
      return true;
    end;
  end;
  return false;
end;

function retry_pending() : boolean;
begin
  return holes_used() > 0 | rx.goback | missing_below_high();
end;

function replay_empty() : boolean;
begin
  return tx.unacked = tx.next_seq;
end;

function tx_replay_pending() : boolean;
begin
  if tx.goback then return true; end;
  for i : slot_t do
    if tx.select[i] then return true; end;
  end;
  return false;
end;

function lowest_need() : seq_t;
var s : seq_t;
begin
  for i : slot_t do
    s := (rx.release + i) % SEQ_MOD;
    if rx.hole[s % DEPTH] = NEED_FIRST | rx.hole[s % DEPTH] = NEED_SECOND then
      return s;
    end;
  end;
  error "no hole to request";
  return 0;
end;

function any_need() : boolean;
begin
  for i : slot_t do
    if rx.hole[i] = NEED_FIRST | rx.hole[i] = NEED_SECOND then return true; end;
  end;
  return false;
end;

function in_flight(e : end_t; m : msg_t) : boolean;
begin
  for i : 0..CHAN_DEPTH-1 do
    if i < chan[e].count then
      if chan[e].items[i].kind = FLIT & chan[e].items[i].msg = m then
        return true;
      end;
    end;
  end;
  return false;
end;

function link_up(e : end_t) : boolean;
begin
  return ctrl[e].heard & ctrl[e].peer_done;
end;

function responding(e : end_t) : boolean;
begin
  return ctrl[e].idle = RESPONDING | ctrl[e].idle = CROSSED
       | ctrl[e].idle = CROSSED_ACKED;
end;

function closing(e : end_t) : boolean;
begin
  return ctrl[e].idle = CLOSING | responding(e);
end;

function awake(e : end_t) : boolean;
begin
  return ctrl[e].idle = ACTIVE | ctrl[e].idle = REQUESTING | closing(e)
       | ctrl[e].idle = WAKING;
end;

-- New data flits wait while an idle handshake is open.
function new_data_ok(e : end_t) : boolean;
begin
  if FIX_IDLE_HOLD then
    return ctrl[e].idle = ACTIVE | ctrl[e].idle = WAKING;
  else
    return awake(e);
  end;
end;

-- Own side of the idle condition: nothing to resend, nothing missing,
-- no credit return unsent, no width change under way.
function idle_ready(e : end_t) : boolean;
begin
  if !link_up(e) then return false; end;
  if e = END_A then
    return replay_empty() & !tx_replay_pending() & tx.wstate = W_STABLE;
  else
    return !retry_pending()
         & credit_value() = rx.sent_val & !rx.grant
         & isundefined(rx.countdown);
  end;
end;

-- ============================================================================
-- Channel
-- ============================================================================

procedure push(e : end_t; it : item_t);
begin
  assert chan[e].count < CHAN_DEPTH "channel overflow";
  chan[e].items[chan[e].count] := it;
  chan[e].count := chan[e].count + 1;
end;

procedure pop(e : end_t);
begin
  for i : 0..CHAN_DEPTH-1 do
    if i < CHAN_DEPTH - 1 then
      chan[e].items[i] := chan[e].items[i+1];
    end;
  end;
  undefine chan[e].items[CHAN_DEPTH-1];
  chan[e].count := chan[e].count - 1;
end;

procedure flush(e : end_t);
begin
  undefine chan[e].items;
  chan[e].count := 0;
end;

-- ============================================================================
-- Header sending
-- ============================================================================

-- A CREDIT null equal to the one behind it in the channel carries only
-- cumulative values that are already on their way, so it is not generated.
-- This prunes states and hides no case, because losing either copy leaves
-- the same values crossing.
function repeats_tail(e : end_t) : boolean;
var last : item_t;
begin
  if chan[e].count = 0 then return false; end;
  last := chan[e].items[chan[e].count - 1];
  if last.kind != FLIT | last.data | last.msg != CREDIT then return false; end;
  if e = END_A then
    return last.seq = tx.next_seq & last.width = tx.width;
  else
    return last.ack = (rx.release + SEQ_MOD - 1) % SEQ_MOD
         & last.arg = credit_value();
  end;
end;

function msg_ok(e : end_t; m : msg_t) : boolean;
begin
  if e = END_A & tx.wstate = W_COUNTDOWN then
    return m = WIDTH_SWITCH;
  end;
  if ctrl[e].must_credit then
    return m = CREDIT;
  end;
  switch m
  case CREDIT:
    return true;
  case RETRY_SEL:
    return e = END_B & any_need();
  case RETRY_GOBACK:
    return e = END_B & rx.goback;
  case INIT_DONE:
    return ctrl[e].done_pend | ctrl[e].done_answer;
  case WIDTH_REQ:
    return e = END_A & tx.wstate = W_REQUEST & tx.wreq;
  case WIDTH_GRANT:
    return e = END_B & rx.grant;
  case WIDTH_SWITCH:
    return false;
  case IDLE_REQ:
    return false;
  case IDLE_ACK:
    -- The closing CREDIT goes ahead of the repeats, as the rotation rule
    -- forces a CREDIT into every run of headers.
    return ctrl[e].answer_ack
         | (FIX_IDLE_ANSWER & responding(e) & ctrl[e].credit_sent
            & !ctrl[e].peer_quiet);
  case IDLE_NAK:
    return ctrl[e].answer_nak;
  end;
  return false;
end;

-- The scheduler takes the first message that is due in the order of the
-- message type, and a CREDIT when nothing else is due.
function pick_msg(e : end_t) : msg_t;
begin
  if msg_ok(e, WIDTH_SWITCH) | e = END_A & tx.wstate = W_COUNTDOWN then
    return WIDTH_SWITCH;
  end;
  for m : msg_t do
    if m != CREDIT & msg_ok(e, m) then return m; end;
  end;
  return CREDIT;
end;

-- Fill ACK and MSG the way the late stamp does, then update the sender.
procedure stamp(e : end_t; var it : item_t; m : msg_t);
var s : seq_t;
begin
  it.kind := FLIT;
  it.msg := m;
  if e = END_B then
    it.ack := (rx.release + SEQ_MOD - 1) % SEQ_MOD;
  else
    it.width := tx.width;
  end;

  switch m
  case CREDIT:
    if e = END_B then
      it.arg := credit_value();
      rx.sent_val := credit_value();
    end;
    ctrl[e].must_credit := false;
    if closing(e) then
      ctrl[e].credit_sent := true;
    end;
  case RETRY_SEL:
    s := lowest_need();
    assert dist(s, rx.release) < DEPTH "selective request outside window";
    it.arg := dist(s, rx.release);
    if rx.hole[s % DEPTH] = NEED_FIRST then
      rx.hole[s % DEPTH] := WAIT_FIRST;
    else
      rx.hole[s % DEPTH] := WAIT_SECOND;
    end;
  case RETRY_GOBACK:
    rx.goback := false;
  case INIT_DONE:
    if ctrl[e].done_answer then
      it.arg := 1;
      ctrl[e].done_answer := false;
    else
      it.arg := 0;
      ctrl[e].done_pend := false;
    end;
  case WIDTH_REQ:
    it.arg := 1 - tx.width;
    tx.wreq := false;
  case WIDTH_GRANT:
    rx.grant := false;
  case WIDTH_SWITCH:
    it.arg := tx.count;
    if tx.count = 0 then
      tx.wstate := W_STABLE;
      tx.width := 1 - tx.width;
      undefine tx.count;
    else
      tx.count := tx.count - 1;
    end;
  case IDLE_ACK:
    ctrl[e].answer_ack := false;
    if ctrl[e].idle = ACTIVE then
      -- agreed only now, when the answer is stamped
      ctrl[e].idle := RESPONDING;
    end;
  case IDLE_NAK:
    ctrl[e].answer_nak := false;
  end;
end;

procedure send_null(e : end_t; m : msg_t);
var it : item_t;
begin
  undefine it;
  it.data := false;
  if e = END_A then
    it.seq := tx.next_seq;
  end;
  stamp(e, it, m);
  push(e, it);
end;

procedure send_data(s : seq_t; m : msg_t);
var it : item_t;
begin
  undefine it;
  it.data := true;
  it.seq := s;
  it.pid := tx.replay[s % DEPTH].pid;
  it.cost := tx.replay[s % DEPTH].cost;
  stamp(END_A, it, m);
  push(END_A, it);
end;

-- ============================================================================
-- Receive side of end B
-- ============================================================================

-- A go-back request drops every tracker and its pending requests.
procedure request_goback();
begin
  rx.goback := true;
  for i : slot_t do rx.hole[i] := NO_HOLE; end;
end;

procedure open_holes(upto : seq_t);
var n    : dist_t;
    s    : seq_t;
begin
  n := dist(upto, rx.high);
  if n = 0 then return; end;
  if holes_used() + n > HOLES then
    -- Too many holes: ask for go-back and track none of the new ones.
    request_goback();
  else
    s := rx.high;
    while s != upto do
      rx.hole[s % DEPTH] := NEED_FIRST;
      s := inc(s);
    end;
  end;
  rx.high := upto;
end;

procedure rx_data(it : item_t);
var d : dist_t;
begin
  d := dist(it.seq, rx.release);
  if d >= DEPTH then
    assert dist(rx.release, it.seq) <= DEPTH "sequence outside window";
    return;
  end;
  if d < dist(rx.high, rx.release) then
    if !isundefined(rx.store[it.seq % DEPTH].pid) then
      assert rx.store[it.seq % DEPTH].pid = it.pid "duplicate with other payload";
      return;
    end;
  else
    open_holes(it.seq);
    rx.high := inc(it.seq);
  end;
  assert isundefined(rx.store[it.seq % DEPTH].pid) "reorder slot in use";
  rx.store[it.seq % DEPTH].pid := it.pid;
  rx.store[it.seq % DEPTH].cost := it.cost;
  rx.hole[it.seq % DEPTH] := NO_HOLE;
end;

procedure rx_null(it : item_t);
var d : dist_t;
begin
  d := dist(it.seq, rx.release);
  assert d <= DEPTH "null SEQ outside window";
  if d > dist(rx.high, rx.release) then
    open_holes(it.seq);
  end;
end;

-- ============================================================================
-- Control messages, both ends
-- ============================================================================

procedure answer_idle(e : end_t);
begin
  if ctrl[e].idle = RESPONDING | ctrl[e].idle = CROSSED
     | ctrl[e].idle = CROSSED_ACKED then
    ctrl[e].answer_ack := true;
    return;
  end;
  if ctrl[e].idle != ACTIVE & ctrl[e].idle != REQUESTING then
    error "IDLE_REQ in unexpected state";
  end;
  if idle_ready(e) then
    ctrl[e].answer_ack := true;
    ctrl[e].answer_nak := false;
    ctrl[e].credit_sent := false;
    -- a crossing request also answers this end's own one
    if ctrl[e].idle = REQUESTING then
      ctrl[e].idle := CROSSED;
    elsif FIX_ANSWER_HOLD then
      ctrl[e].idle := RESPONDING;
    end;
  else
    ctrl[e].answer_nak := true;
  end;
end;

procedure rx_control(e : end_t; it : item_t);
begin
  switch it.msg
  case CREDIT:
    if !ctrl[e].heard then
      ctrl[e].heard := true;
      ctrl[e].done_pend := true;
    end;
  case INIT_DONE:
    -- Only an end that is already up answers a request.
    if it.arg = 0 & link_up(e) then
      ctrl[e].done_answer := true;
    end;
    ctrl[e].peer_done := true;
  case IDLE_REQ:
    answer_idle(e);
  case IDLE_ACK:
    if ctrl[e].idle = REQUESTING then
      ctrl[e].idle := CLOSING;
      ctrl[e].credit_sent := false;
    elsif ctrl[e].idle = CROSSED then
      ctrl[e].idle := CROSSED_ACKED;
    elsif FIX_IDLE_ANSWER & (ctrl[e].idle = CLOSING | ctrl[e].idle = CROSSED_ACKED
                             | ctrl[e].idle = QUIET_TX) then
      -- repeat of an answer already taken
    else
      error "IDLE_ACK in unexpected state";
    end;
  case IDLE_NAK:
    if ctrl[e].idle = REQUESTING then
      ctrl[e].idle := ACTIVE;
    elsif ctrl[e].idle = CROSSED | ctrl[e].idle = CROSSED_ACKED then
      -- The peer refused the request that this end took as its answer. The
      -- peer still takes this end's IDLE_ACK, so this end must not resume.
      if !FIX_CROSS_NAK then
        ctrl[e].idle := ACTIVE;
      end;
    elsif !FIX_REPEAT_WAIT & ctrl[e].idle = ACTIVE then
      -- answer to an early repeat, after the first answer was taken
    else
      error "IDLE_NAK in unexpected state";
    end;
  case WIDTH_REQ:
    if e != END_B then error "WIDTH_REQ at the data sender"; end;
    if !isundefined(rx.countdown) then error "WIDTH_REQ during a switch"; end;
    rx.grant := true;
  case WIDTH_GRANT:
    if e != END_A then error "WIDTH_GRANT at the data receiver"; end;
    if tx.wstate = W_REQUEST then
      tx.wstate := W_COUNTDOWN;
      tx.count := COUNTDOWN - 1;
      tx.wreq := false;
    elsif !FIX_CTRL_REPEAT then
      error "WIDTH_GRANT in unexpected state";
    end;
  case WIDTH_SWITCH:
    if e != END_B then error "WIDTH_SWITCH at the data sender"; end;
    rx.countdown := it.arg;
  case RETRY_SEL:
    if e != END_A then error "RETRY at the data receiver"; end;
  case RETRY_GOBACK:
    if e != END_A then error "RETRY at the data receiver"; end;
  end;
end;

-- ACK first, then RETRY and CREDIT, as the header order requires.
procedure rx_at_a(it : item_t);
var base : seq_t;
    s    : seq_t;
    v    : cval_t;
    diff : dist_t;
begin
  base := inc(it.ack);
  if dist(base, tx.unacked) > dist(tx.next_seq, tx.unacked) then
    error "ACK beyond the last sequence sent";
  end;
  s := tx.unacked;
  while s != base do
    assert dist(rx.release, s) >= 1 & dist(rx.release, s) <= DEPTH
      "replay entry freed before its release";
    undefine tx.replay[s % DEPTH];
    tx.select[s % DEPTH] := false;
    s := inc(s);
  end;
  tx.unacked := base;
  if tx.goback & dist(tx.walk, tx.unacked) >= DEPTH then
    tx.walk := tx.unacked;
  end;
  if tx.goback & tx.walk = tx.next_seq then
    tx.goback := false;
    undefine tx.walk;
  end;

  switch it.msg
  case RETRY_SEL:
    s := (base + it.arg) % SEQ_MOD;
    if dist(s, tx.unacked) < dist(tx.next_seq, tx.unacked) then
      tx.select[s % DEPTH] := true;
    end;
  case RETRY_GOBACK:
    if !replay_empty() then
      tx.goback := true;
      tx.walk := tx.unacked;
    end;
  case CREDIT:
    v := it.arg;
    diff := (v - tx.last_val + CREDIT_MOD) % CREDIT_MOD;
    tx.last_val := v;
    if diff > 0 then
      assert unreturned >= CREDIT_UNIT * diff "credit counter wrapped";
      unreturned := unreturned - CREDIT_UNIT * diff;
      assert tx.avail + CREDIT_UNIT * diff <= ADVERTISED
        "available credits above the advertised total";
      tx.avail := tx.avail + CREDIT_UNIT * diff;
    end;
  else
  end;
  rx_control(END_A, it);
end;

procedure rx_at_b(it : item_t);
begin
  if it.width != rx.width then
    rx.bad := true;
    return;
  end;
  if it.data then
    if FIX_IDLE_HOLD & (closing(END_B) | ctrl[END_B].idle = QUIET_TX) then
      error "data flit after the idle handshake";
    end;
    rx_data(it);
  else
    rx_null(it);
  end;
  rx_control(END_B, it);
end;

-- Every wire flit, good or bad, moves the width countdown.
procedure count_flit();
begin
  if !isundefined(rx.countdown) then
    if rx.countdown = 0 then
      rx.width := 1 - rx.width;
      undefine rx.countdown;
    else
      rx.countdown := rx.countdown - 1;
    end;
  end;
end;

-- ============================================================================
-- Power state changes
-- ============================================================================

procedure go_quiet(e : end_t);
var it : item_t;
begin
  undefine it;
  it.kind := QUIET;
  push(e, it);
  ctrl[e].credit_sent := false;
  if !FIX_IDLE_ANSWER then
    ctrl[e].idle := ASLEEP;
  elsif ctrl[e].peer_quiet then
    ctrl[e].idle := ASLEEP;
  else
    ctrl[e].idle := QUIET_TX;
  end;
end;

procedure wake(e : end_t);
var it : item_t;
begin
  undefine it;
  it.kind := WAKE;
  push(e, it);
  ctrl[e].must_credit := true;
  if ctrl[e].peer_quiet then
    ctrl[e].idle := WAKING;
  else
    ctrl[e].idle := ACTIVE;
  end;
end;

-- ============================================================================
-- Link down and restart
-- ============================================================================

procedure link_init(keep_held : credit_t);
begin
  flush(END_A);
  flush(END_B);
  for e : end_t do
    ctrl[e].idle := ACTIVE;
    ctrl[e].answer_ack := false;
    ctrl[e].answer_nak := false;
    ctrl[e].credit_sent := false;
    ctrl[e].peer_quiet := false;
    ctrl[e].must_credit := false;
    ctrl[e].heard := false;
    ctrl[e].done_pend := false;
    ctrl[e].done_answer := false;
    ctrl[e].peer_done := false;
  end;

  tx.next_seq := 0;
  tx.unacked := 0;
  undefine tx.replay;
  for i : slot_t do tx.select[i] := false; end;
  tx.goback := false;
  undefine tx.walk;
  tx.avail := 0;
  tx.last_val := 0;
  tx.wstate := W_STABLE;
  tx.wreq := false;
  undefine tx.count;
  tx.width := 0;

  rx.release := 0;
  rx.high := 0;
  undefine rx.store;
  for i : slot_t do rx.hole[i] := NO_HOLE; end;
  rx.goback := false;
  rx.held := keep_held;
  rx.returned := USE_CREDIT ? (ADVERTISED - keep_held) % (CREDIT_UNIT * CREDIT_MOD) : 0;
  rx.sent_val := 0;
  tx.next_pid := 0;
  rx.expect := 0;
  rx.grant := false;
  rx.width := 0;
  undefine rx.countdown;
  rx.bad := false;

  in_use := keep_held;
  unreturned := ADVERTISED - keep_held;
end;

-- ============================================================================
-- Canonical form
-- ============================================================================

-- Every rule of the model is modular in sequence numbers and credit values,
-- so states that differ by a rotation behave the same. The model rotates
-- each state so that the oldest unacknowledged sequence and the last credit
-- value seen by A are zero. Only ACK and CREDIT processing at A move them.

function rot(a : seq_t; k : seq_t) : seq_t;
begin
  return (a - k + SEQ_MOD) % SEQ_MOD;
end;

procedure normalize();
var k      : seq_t;
    kc     : cval_t;
    replay : array [slot_t] of entry_t;
    select : array [slot_t] of boolean;
    store  : array [slot_t] of entry_t;
    hole   : array [slot_t] of hole_t;
begin
  k := tx.unacked;
  if k != 0 then
    tx.next_seq := rot(tx.next_seq, k);
    tx.unacked := 0;
    if !isundefined(tx.walk) then tx.walk := rot(tx.walk, k); end;
    tx.next_pid := rot(tx.next_pid, k);
    rx.release := rot(rx.release, k);
    rx.high := rot(rx.high, k);
    rx.expect := rot(rx.expect, k);
    for i : slot_t do
      replay[(i - k % DEPTH + DEPTH) % DEPTH] := tx.replay[i];
      select[(i - k % DEPTH + DEPTH) % DEPTH] := tx.select[i];
      store[(i - k % DEPTH + DEPTH) % DEPTH] := rx.store[i];
      hole[(i - k % DEPTH + DEPTH) % DEPTH] := rx.hole[i];
    end;
    for i : slot_t do
      if !isundefined(replay[i].pid) then replay[i].pid := rot(replay[i].pid, k); end;
      if !isundefined(store[i].pid) then store[i].pid := rot(store[i].pid, k); end;
    end;
    tx.replay := replay;
    tx.select := select;
    rx.store := store;
    rx.hole := hole;
    for e : end_t do
      for i : 0..CHAN_DEPTH-1 do
        if i < chan[e].count then
          if !isundefined(chan[e].items[i].seq) then
            chan[e].items[i].seq := rot(chan[e].items[i].seq, k);
          end;
          if !isundefined(chan[e].items[i].ack) then
            chan[e].items[i].ack := rot(chan[e].items[i].ack, k);
          end;
          if !isundefined(chan[e].items[i].pid) then
            chan[e].items[i].pid := rot(chan[e].items[i].pid, k);
          end;
        end;
      end;
    end;
  end;

  kc := tx.last_val;
  if kc != 0 then
    tx.last_val := 0;
    rx.sent_val := (rx.sent_val - kc + CREDIT_MOD) % CREDIT_MOD;
    rx.returned := (rx.returned - CREDIT_UNIT * kc + CREDIT_UNIT * CREDIT_MOD)
                 % (CREDIT_UNIT * CREDIT_MOD);
    for i : 0..CHAN_DEPTH-1 do
      if i < chan[END_B].count then
        if chan[END_B].items[i].kind = FLIT & chan[END_B].items[i].msg = CREDIT then
          chan[END_B].items[i].arg := (chan[END_B].items[i].arg - kc + CREDIT_MOD)
                                    % CREDIT_MOD;
        end;
      end;
    end;
  end;
end;

-- ============================================================================
-- Start
-- ============================================================================

ruleset c : cost_t do
startstate "link up"
begin
  undefine chan;
  undefine ctrl;
  undefine tx;
  undefine rx;
  tx.next_pid := 0;
  tx.head := c;
  resets := 1;
  link_init(0);
end;
end;

-- ============================================================================
-- End A transmit
-- ============================================================================

-- Packets leave A's transaction layer in order, so the packet at the head
-- waits for its credits and the next one is chosen only after it is sent.
ruleset c : cost_t do
  rule "A sends a new data flit"
    new_data_ok(END_A) & link_up(END_A)
    & chan[END_A].count < CHAN_DEPTH
    & dist(tx.next_seq, tx.unacked) < DEPTH & (!USE_CREDIT | tx.avail >= tx.head)
    & !tx_replay_pending()
  ==>
  begin
    tx.replay[tx.next_seq % DEPTH].pid := tx.next_pid;
    tx.replay[tx.next_seq % DEPTH].cost := tx.head;
    if USE_CREDIT then
      tx.avail := tx.avail - tx.head;
      in_use := in_use + tx.head;
    end;
    tx.head := c;
    tx.next_pid := (tx.next_pid + 1) % PID_MOD;
    send_data(tx.next_seq, pick_msg(END_A));
    tx.next_seq := inc(tx.next_seq);
  end;
end;

ruleset i : slot_t do
  rule "A resends a selected flit"
    awake(END_A) & tx.select[i] & chan[END_A].count < CHAN_DEPTH
  ==>
  begin
    tx.select[i] := false;
    send_data(slot_seq(tx.unacked, i), pick_msg(END_A));
  end;
end;

rule "A resends the next go-back flit"
    awake(END_A) & tx.goback & chan[END_A].count < CHAN_DEPTH
  ==>
  var s : seq_t;
  begin
    s := tx.walk;
    tx.walk := inc(tx.walk);
    if tx.walk = tx.next_seq then
      tx.goback := false;
      undefine tx.walk;
    end;
    send_data(s, pick_msg(END_A));
  end;

ruleset e : end_t do
  rule "send a null flit"
    awake(e) & chan[e].count < CHAN_DEPTH
    & !(pick_msg(e) = CREDIT & repeats_tail(e))
  ==>
  begin
    send_null(e, pick_msg(e));
  end;
end;

-- ============================================================================
-- Channel delivery and loss
-- ============================================================================

rule "B takes a flit"
  chan[END_A].count > 0
==>
var it : item_t;
begin
  it := chan[END_A].items[0];
  pop(END_A);
  switch it.kind
  case QUIET:
    ctrl[END_B].peer_quiet := true;
    if ctrl[END_B].idle = QUIET_TX then
      ctrl[END_B].idle := ASLEEP;
    end;
  case WAKE:
    ctrl[END_B].peer_quiet := false;
    if ctrl[END_B].idle = WAKING then
      ctrl[END_B].idle := ACTIVE;
    elsif ctrl[END_B].idle = ASLEEP then
      wake(END_B);
    elsif ctrl[END_B].idle = QUIET_TX then
      error "peer wakes before its own lanes slept";
    end;
  case FLIT:
    if ctrl[END_B].idle = ASLEEP then
      -- receive lanes asleep, the flit is gone
    else
      count_flit();
      rx_at_b(it);
    end;
  end;
end;

rule "A takes a flit"
  chan[END_B].count > 0
==>
var it : item_t;
begin
  it := chan[END_B].items[0];
  pop(END_B);
  switch it.kind
  case QUIET:
    ctrl[END_A].peer_quiet := true;
    if ctrl[END_A].idle = QUIET_TX then
      ctrl[END_A].idle := ASLEEP;
    end;
  case WAKE:
    ctrl[END_A].peer_quiet := false;
    if ctrl[END_A].idle = WAKING then
      ctrl[END_A].idle := ACTIVE;
    elsif ctrl[END_A].idle = ASLEEP then
      wake(END_A);
    elsif ctrl[END_A].idle = QUIET_TX then
      error "peer wakes before its own lanes slept";
    end;
  case FLIT:
    if ctrl[END_A].idle = ASLEEP then
    else
      rx_at_a(it);
    end;
  end;
  normalize();
end;

ruleset e : end_t do
  rule "flit fails its CRC"
    USE_LOSS & chan[e].count > 0 & chan[e].items[0].kind = FLIT
  ==>
  begin
    pop(e);
    if e = END_A & ctrl[END_B].idle != ASLEEP then
      count_flit();
    end;
  end;
end;

-- ============================================================================
-- End B release, credits and timers
-- ============================================================================

rule "B releases the next flit"
  !isundefined(rx.store[rx.release % DEPTH].pid)
==>
var i : slot_t;
begin
  i := rx.release % DEPTH;
  assert rx.store[i].pid = rx.expect "delivery out of order";
  rx.expect := (rx.expect + 1) % PID_MOD;
  if USE_CREDIT then
    assert rx.held + rx.store[i].cost <= ADVERTISED
      "receiver holds more than the advertised credits";
    rx.held := rx.held + rx.store[i].cost;
  end;
  undefine rx.store[i];
  rx.release := inc(rx.release);
end;

rule "B transaction layer frees one credit"
  rx.held > 0
==>
begin
  rx.held := rx.held - 1;
  in_use := in_use - 1;
  rx.returned := (rx.returned + 1) % (CREDIT_UNIT * CREDIT_MOD);
  unreturned := unreturned + 1;
end;

ruleset i : slot_t do
  rule "B hole timer expires"
    rx.hole[i] = WAIT_FIRST | rx.hole[i] = WAIT_SECOND
  ==>
  begin
    if rx.hole[i] = WAIT_FIRST then
      rx.hole[i] := NEED_SECOND;
    else
      request_goback();
    end;
  end;
end;

rule "B gap timer expires"
  FIX_GAP_TIMER & !rx.goback & missing_below_high()
==>
begin
  request_goback();
end;

-- ============================================================================
-- Initialization and control repeats
-- ============================================================================

ruleset e : end_t do
  rule "INIT_DONE repeat timer expires"
    FIX_CTRL_REPEAT & ctrl[e].heard & !link_up(e) & !ctrl[e].done_pend
    & !in_flight(e, INIT_DONE) & !in_flight(peer(e), INIT_DONE)
    & !ctrl[peer(e)].done_answer
  ==>
  begin
    ctrl[e].done_pend := true;
  end;
end;

-- ============================================================================
-- Width change of the A to B direction
-- ============================================================================

rule "A decides to change width"
  USE_WIDTH & link_up(END_A) & tx.wstate = W_STABLE & ctrl[END_A].idle = ACTIVE
==>
begin
  tx.wstate := W_REQUEST;
  tx.wreq := true;
end;

rule "A width request timer expires"
  FIX_CTRL_REPEAT & tx.wstate = W_REQUEST & !tx.wreq
  & !in_flight(END_A, WIDTH_REQ) & !in_flight(END_B, WIDTH_GRANT) & !rx.grant
==>
begin
  tx.wreq := true;
end;

rule "width retrain"
  rx.bad & (ctrl[END_A].idle = ACTIVE | ctrl[END_A].idle = REQUESTING)
  & (ctrl[END_B].idle = ACTIVE | ctrl[END_B].idle = REQUESTING)
==>
begin
  flush(END_A);
  flush(END_B);
  rx.width := tx.width;
  undefine rx.countdown;
  rx.bad := false;
  for i : slot_t do tx.select[i] := false; end;
  if !replay_empty() then
    tx.goback := true;
    tx.walk := tx.unacked;
  end;
end;

-- ============================================================================
-- Idle entry and exit
-- ============================================================================

ruleset e : end_t do
  rule "idle timer expires, send IDLE_REQ"
    USE_IDLE & ctrl[e].idle = ACTIVE & idle_ready(e)
    & !ctrl[e].answer_ack & !ctrl[e].answer_nak & !ctrl[e].must_credit
    & chan[e].count < CHAN_DEPTH
    & !(e = END_A & tx.wstate != W_STABLE)
  ==>
  begin
    send_null(e, IDLE_REQ);
    ctrl[e].idle := REQUESTING;
  end;

  rule "IDLE_REQ repeat timer expires"
    FIX_CTRL_REPEAT & ctrl[e].idle = REQUESTING & chan[e].count < CHAN_DEPTH
    & !in_flight(e, IDLE_REQ)
    & (!FIX_REPEAT_WAIT
       | (!in_flight(peer(e), IDLE_ACK) & !in_flight(peer(e), IDLE_NAK)
          & !ctrl[peer(e)].answer_ack & !ctrl[peer(e)].answer_nak))
  ==>
  begin
    send_null(e, IDLE_REQ);
  end;

  rule "closing rotation done, lanes go quiet"
    closing(e)
    & ctrl[e].credit_sent & !ctrl[e].answer_ack & !ctrl[e].answer_nak
    & chan[e].count < CHAN_DEPTH
    & (!FIX_IDLE_ANSWER | ctrl[e].idle = CLOSING | ctrl[e].idle = CROSSED_ACKED
       | ctrl[e].peer_quiet)
    & (!FIX_IDLE_HOLD | e = END_B | replay_empty())
  ==>
  begin
    go_quiet(e);
  end;

  rule "wake on local cause"
    ctrl[e].idle = ASLEEP & chan[e].count < CHAN_DEPTH
    & (e = END_A | credit_value() != rx.sent_val)
  ==>
  begin
    wake(e);
  end;

  rule "link-health timer expires against a sleeping peer"
    ctrl[e].peer_quiet & (ctrl[e].idle = ACTIVE | ctrl[e].idle = REQUESTING)
  ==>
  begin
    error "peer asleep while this end is awake: training cannot wake it";
  end;
end;

-- ============================================================================
-- Core reset of one end
-- ============================================================================

rule "core reset of A"
  USE_RESET & resets > 0
==>
var kept : credit_t;
begin
  resets := 0;
  if FIX_RESTART_CREDIT then
    link_init(rx.held);
  else
    kept := rx.held;
    link_init(0);
    rx.held := kept;
    in_use := kept;
  end;
end;

rule "core reset of B"
  USE_RESET & resets > 0
==>
var kept : credit_t;
begin
  resets := 0;
  if FIX_RESTART_CREDIT then
    link_init(0);
  else
    kept := rx.held;
    link_init(0);
    rx.held := kept;
    in_use := kept;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "credits conserved"
  tx.avail + in_use + unreturned = ADVERTISED;

invariant "credits within the advertised total"
  tx.avail <= ADVERTISED & in_use <= ADVERTISED & unreturned <= ADVERTISED;

invariant "window respected"
  dist(tx.next_seq, tx.unacked) <= DEPTH
  & dist(rx.release, tx.unacked) <= dist(tx.next_seq, tx.unacked)
  & dist(rx.high, rx.release) <= dist(tx.next_seq, rx.release);

invariant "replay holds every unacknowledged flit"
  forall i : slot_t do
    i < dist(tx.next_seq, tx.unacked)
      -> !isundefined(tx.replay[(tx.unacked + i) % DEPTH].pid)
  end;

invariant "sleeping end has nothing unacknowledged"
  ((ctrl[END_A].idle = QUIET_TX | ctrl[END_A].idle = ASLEEP) -> replay_empty())
  & ((ctrl[END_B].idle = QUIET_TX | ctrl[END_B].idle = ASLEEP)
     -> (rx.release = rx.high & !retry_pending()));

invariant "both asleep only with every ack crossed"
  (ctrl[END_A].idle = ASLEEP & ctrl[END_B].idle = ASLEEP)
  -> (replay_empty() & rx.release = tx.next_seq & !tx_replay_pending());

liveness "link drains and can send the largest packet"
  replay_empty() & rx.release = tx.next_seq & rx.high = rx.release
  & !retry_pending() & rx.held = 0 & (!USE_CREDIT | tx.avail >= PKT_MAX)
  & link_up(END_A) & link_up(END_B) & tx.wstate = W_STABLE
  & ctrl[END_A].idle = ACTIVE & ctrl[END_B].idle = ACTIVE;
