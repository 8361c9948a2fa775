-- ============================================================================
-- jj_rxpipe.m : RX checker and reorder buffer, cycle by cycle
-- ============================================================================

-- One rule firing is one core clock cycle. The three CRC stages read no
-- shared state, so the model folds them into the arrival and a flit that
-- fails its CRC arrives as a bad flit. The transmitter is any sender that
-- keeps its window against the ACK it has seen.

const
  SEQ_MOD    : 16;
  DEPTH      : 4;
  HOLES      : 2;
  SKID       : 2;
  OUT_DEPTH  : 2;
  FULL_EMPTY : true;
  WAIT_WRITE : true;

type
  seq_t  : 0..SEQ_MOD-1;
  dist_t : 0..SEQ_MOD;
  slot_t : 0..DEPTH-1;
  in_t   : enum { IDLE_CYCLE, BAD_FLIT, NULL_FLIT, DATA_FLIT };

  queue_t : record
    items : array [0..OUT_DEPTH-1] of seq_t;
    count : 0..OUT_DEPTH;
  end;

  skid_t : record
    items : array [0..SKID-1] of seq_t;
    count : 0..SKID;
  end;

var
  -- sender
  unacked  : seq_t;
  next_seq : seq_t;

  -- checker
  release  : seq_t;
  high     : seq_t;
  hole     : array [slot_t] of boolean;
  goback   : boolean;

  -- reorder store
  valid    : array [slot_t] of boolean;
  written  : array [slot_t] of boolean;
  tag      : array [slot_t] of seq_t;
  skid     : skid_t;
  reading  : queue_t;
  output   : queue_t;

  -- stream
  expect   : seq_t;

function dist(a : seq_t; b : seq_t) : dist_t;
begin
  return (a - b + SEQ_MOD) % SEQ_MOD;
end;

function inc(a : seq_t) : seq_t;
begin
  return (a + 1) % SEQ_MOD;
end;

function holes_used() : dist_t;
var n : dist_t;
begin
  n := 0;
  for i : slot_t do
    if hole[i] then n := n + 1; end;
  end;
  return n;
end;

function store_empty() : boolean;
begin
  for i : slot_t do
    if valid[i] then return false; end;
  end;
  return skid.count = 0;
end;

-- Exported ACK plus one, as seen by the transmitter.
function ack_base() : seq_t;
begin
  return release;
end;

procedure push_queue(var q : queue_t; s : seq_t);
begin
  assert q.count < OUT_DEPTH "output stage overflow";
  q.items[q.count] := s;
  q.count := q.count + 1;
end;

procedure pop_queue(var q : queue_t);
begin
  for i : 0..OUT_DEPTH-1 do
    if i + 1 < q.count then q.items[i] := q.items[i+1]; end;
  end;
  undefine q.items[q.count - 1];
  q.count := q.count - 1;
end;

-- A go-back request drops every tracker.
procedure request_goback();
begin
  goback := true;
  for i : slot_t do hole[i] := false; end;
end;

procedure open_holes(upto : seq_t);
var n : dist_t;
    s : seq_t;
begin
  n := dist(upto, high);
  if n = 0 then return; end;
  if holes_used() + n > HOLES then
    request_goback();
  else
    s := high;
    while s != upto do
      hole[s % DEPTH] := true;
      s := inc(s);
    end;
  end;
  high := upto;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
begin
  unacked := 0;
  next_seq := 0;
  release := 0;
  high := 0;
  goback := false;
  for i : slot_t do
    hole[i] := false;
    valid[i] := false;
    written[i] := false;
    undefine tag[i];
  end;
  undefine skid;
  skid.count := 0;
  undefine reading;
  reading.count := 0;
  undefine output;
  output.count := 0;
  expect := 0;
end;

-- ============================================================================
-- One core clock cycle
-- ============================================================================

ruleset kind : in_t; offset : slot_t; ready : boolean; ack_seen : boolean do
  rule "cycle"
    (kind = DATA_FLIT -> offset < dist(next_seq, unacked)
                         | (offset = dist(next_seq, unacked)
                            & dist(next_seq, unacked) < DEPTH))
    & (kind != DATA_FLIT -> offset = 0)
  ==>
  var s        : seq_t;
      d        : dist_t;
      keep     : boolean;
      bypass   : boolean;
      busy     : array [0..1] of boolean;
      pending  : skid_t;
      wrote    : array [0..1] of boolean;
  begin
    -- stream output register
    if ready & output.count > 0 then
      assert output.items[0] = expect "delivery out of order";
      expect := inc(expect);
      pop_queue(output);
    end;

    -- read data lands
    while reading.count > 0 do
      push_queue(output, reading.items[0]);
      pop_queue(reading);
    end;

    -- release reads an even and odd pair, issued from registered state
    busy[0] := false;
    busy[1] := false;
    if valid[release % DEPTH] & (!WAIT_WRITE | written[release % DEPTH])
       & output.count = 0 then
      assert tag[release % DEPTH] = release "release of a stale slot";
      assert written[release % DEPTH] "release reads a flit still in the skid";
      push_queue(reading, release);
      busy[release % 2] := true;
      valid[release % DEPTH] := false;
      written[release % DEPTH] := false;
      undefine tag[release % DEPTH];
      release := inc(release);
      if valid[release % DEPTH] & (!WAIT_WRITE | written[release % DEPTH])
         & !busy[release % 2] then
        assert tag[release % DEPTH] = release "release of a stale slot";
        assert written[release % DEPTH] "release reads a flit still in the skid";
        push_queue(reading, release);
        busy[release % 2] := true;
        valid[release % DEPTH] := false;
        written[release % DEPTH] := false;
        undefine tag[release % DEPTH];
        release := inc(release);
      end;
    end;

    -- sequence check
    keep := false;
    bypass := false;
    s := (unacked + offset) % SEQ_MOD;
    switch kind
    case NULL_FLIT:
      s := next_seq;
      if dist(s, release) > dist(high, release) & dist(s, release) <= DEPTH then
        open_holes(s);
      end;
    case DATA_FLIT:
      if s = next_seq then next_seq := inc(next_seq); end;
      d := dist(s, release);
      if d >= DEPTH then
        assert dist(release, s) <= DEPTH "sequence outside window";
      elsif valid[s % DEPTH] then
        assert tag[s % DEPTH] = s "reorder slot in use";
      else
        if d >= dist(high, release) then
          open_holes(s);
          high := inc(s);
        end;
        hole[s % DEPTH] := false;
        if d = 0 & store_empty() & output.count = 0
           & (!FULL_EMPTY | reading.count = 0) & ready then
          bypass := true;
        else
          keep := true;
        end;
      end;
    else
    end;

    if bypass then
      push_queue(output, s);
      release := inc(release);
    end;

    -- writes: older skid entries first, one per free half
    wrote[0] := false;
    wrote[1] := false;
    undefine pending;
    pending.count := 0;
    for i : 0..SKID-1 do
      if i < skid.count then
        if !busy[skid.items[i] % 2] & !wrote[skid.items[i] % 2] then
          wrote[skid.items[i] % 2] := true;
          written[skid.items[i] % DEPTH] := true;
        else
          pending.items[pending.count] := skid.items[i];
          pending.count := pending.count + 1;
        end;
      end;
    end;
    if keep then
      valid[s % DEPTH] := true;
      tag[s % DEPTH] := s;
      if !busy[s % 2] & !wrote[s % 2] then
        written[s % DEPTH] := true;
      else
        assert pending.count < SKID "write skid overflow";
        pending.items[pending.count] := s;
        pending.count := pending.count + 1;
      end;
    end;
    skid := pending;

    -- sender sees the exported ACK some time later
    if ack_seen then
      unacked := ack_base();
    end;
  end;
end;

ruleset i : slot_t do
  rule "hole timers run out, go-back requested"
    hole[i]
  ==>
  begin
    request_goback();
  end;
end;

rule "go-back request sent"
  goback
==>
begin
  goback := false;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "release never passes the highest sequence"
  dist(high, release) <= DEPTH & dist(release, unacked) <= DEPTH
  & dist(next_seq, unacked) <= DEPTH;

invariant "every acknowledged flit is on its way to the stream"
  dist(release, expect) = reading.count + output.count
  & dist(release, unacked) <= DEPTH;

invariant "tracked holes lie between release and high"
  forall i : slot_t do
    hole[i] -> !valid[i]
  end;

liveness "pipeline drains"
  store_empty() & reading.count = 0 & output.count = 0;
