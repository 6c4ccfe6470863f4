-- Message-level model of one channel's ordering, hold and gap protocol.

const
  NUM_PACKETS: 3;     -- venue packets in the feed
  NUM_SLOTS: 4;       -- hold entries for the channel
  MAX_FAULTS: 1;      -- copies with a corrupted header field
  START_0: 6;         -- first sequence of session 0, wraps inside the feed
  START_1: 2;         -- first sequence of session 1
  SPAN: 4;            -- messages per session, half the sequence space

type
  Seq: 0..7;
  Count: 1..3;
  Session: 0..2;
  Line: 0..1;         -- 0 is A, 1 is B
  Packet: 0..NUM_PACKETS-1;
  Position: 0..NUM_PACKETS;
  Slot: scalarset(NUM_SLOTS);
  Lane: enum { LANE_A, LANE_B, LANE_HOLD };
  Check: enum { CHECK_OPEN, CHECK_GOOD };
  Kind: enum { KIND_HELD, KIND_SHADOW };
  Owner: enum { OWN_WIRE, OWN_LANE, OWN_HOLD, OWN_FREE };
  Place: enum { AT, AHEAD, STRADDLE, BEHIND };

  Ref: record
    line: Line;
    packet: Packet;
  end;

  LineState: record
    position: Position;   -- packet on the wire or next to send
    busy: boolean;        -- header decided, frame check still to come
  end;

  HoldEntry: record
    valid: boolean;
    ref: Ref;
    session: Session;
    first: Seq;
    count: Count;
    check: Check;
    kind: Kind;
  end;

  Winner: record
    valid: boolean;
    ref: Ref;
    restart: Seq;         -- d, E at admission
    finish: Seq;          -- s + c
    gap: boolean;         -- flags the winner took, restored on a bad check
    new_session: boolean;
  end;

  Output: record
    valid: boolean;
    ref: Ref;
    lane: Lane;
    session: Session;
    next: Seq;
    left: 0..3;
    gap: boolean;
    new_session: boolean;
    cancel: boolean;
  end;

  Sink: record
    session: Session;
    expected: Seq;
    tail_valid: boolean;  -- messages of the last packet, still open to a cancel
    tail_ref: Ref;
    tail_expected: Seq;
    tail_session: Session;
    tail_bad: boolean;
  end;

var
  -- FEED AND LINES
  size: array [Packet] of 1..2;
  switch_at: 1..NUM_PACKETS;            -- first packet of session 1, NUM_PACKETS for none
  lines: array [Line] of LineState;
  bad: array [Line] of array [Packet] of boolean;
  owner: array [Line] of array [Packet] of Owner;
  faults: 0..MAX_FAULTS;

  -- ARBITER
  expected: Seq;
  current: Session;
  previous: Session;
  previous_valid: boolean;
  draining: boolean;
  gap_next: boolean;
  session_next: boolean;
  winner: Winner;

  -- HOLD, MESSAGE UNIT, SINK
  hold: array [Slot] of HoldEntry;
  output: Output;
  sink: Sink;

-- FEED

function FeedSession(p: Packet): Session;
begin
  if p >= switch_at then return 1; else return 0; end;
end;

function FeedFirst(p: Packet): Seq;
var total: 0..15;
begin
  if p >= switch_at then total := START_1; else total := START_0; end;
  for q: Packet do
    if q < p & (q >= switch_at) = (p >= switch_at) then
      total := total + size[q];
    end;
  end;
  return total % 8;
end;

function FeedOk(): boolean;
var total0: 0..15; total1: 0..15;
begin
  total0 := 0;
  total1 := 0;
  for q: Packet do
    if q >= switch_at then total1 := total1 + size[q]; else total0 := total0 + size[q]; end;
  end;
  return total0 <= SPAN & total1 <= SPAN;
end;

-- SERIAL COMPARE
-- A distance of exactly half the space compares as behind.

function Offset(x: 0..15; base: Seq): Seq;
begin
  return (x + 8 - base) % 8;
end;

function Locate(first: Seq; count: Count; base: Seq): Place;
var offset: Seq;
begin
  offset := Offset(first, base);
  if offset = 0 then return AT; end;
  if offset <= 3 then return AHEAD; end;
  if count <= 8 - offset then return BEHIND; end;
  return STRADDLE;
end;

function Less(a: Seq; b: Seq): boolean;
begin
  return Offset(b, a) >= 1 & Offset(b, a) <= 3;
end;

function Overlaps(first: Seq; count: Count; restart: Seq; finish: Seq): boolean;
var start: -8..8; stop: 0..8;
begin
  start := Offset(first, restart);
  if start >= 4 then start := start - 8; end;
  stop := Offset(finish, restart);
  return start < stop & start + count > 0;
end;

function SameRef(a: Ref; b: Ref): boolean;
begin
  return a.line = b.line & a.packet = b.packet;
end;

-- HOLD QUERIES

function Live(h: Slot; session: Session): boolean;
begin
  return hold[h].valid & hold[h].kind = KIND_HELD & hold[h].session = session;
end;

function CoversExpected(): boolean;
begin
  return exists h: Slot do
    Live(h, current) & (Locate(hold[h].first, hold[h].count, expected) = AT
                        | Locate(hold[h].first, hold[h].count, expected) = STRADDLE)
  end;
end;

-- A hole is real once any held packet beyond it has passed its check.
function HeadHoleReal(): boolean;
begin
  return !CoversExpected()
    & exists h: Slot do
        Live(h, current) & hold[h].check = CHECK_GOOD
        & Locate(hold[h].first, hold[h].count, expected) = AHEAD
      end;
end;

function HeadHoleEnd(): Seq;
var best: 0..8;
begin
  best := 8;
  for h: Slot do
    if Live(h, current) then
      if Locate(hold[h].first, hold[h].count, expected) = AHEAD then
        if Offset(hold[h].first, expected) < best then best := Offset(hold[h].first, expected); end;
      end;
    end;
  end;
  assert best < 8 "head hole without an upper bound";
  return (expected + best) % 8;
end;

function LowestOld(h: Slot): boolean;
begin
  return forall k: Slot do
    (k != h & Live(k, previous))
      -> (Locate(hold[k].first, hold[k].count, expected) = AHEAD
          & Offset(hold[k].first, expected) >= Offset(hold[h].first, expected))
  end;
end;

function SessionStartReady(g: Slot): boolean;
begin
  return Live(g, current) & hold[g].check = CHECK_GOOD
    & forall k: Slot do (k != g & Live(k, current)) -> !Less(hold[k].first, hold[g].first) end;
end;

function Idle(): boolean;
begin
  return forall l: Line do lines[l].position = NUM_PACKETS & !lines[l].busy end
    & forall h: Slot do !hold[h].valid end
    & !output.valid & !winner.valid & !draining;
end;

-- SINK

procedure SinkMessage(ref: Ref; session: Session; sequence: Seq; gap: boolean; new_session: boolean);
begin
  if sink.tail_valid & !SameRef(sink.tail_ref, ref) then
    assert !sink.tail_bad "bad data left in the stream";
    sink.tail_valid := false;
    undefine sink.tail_ref;
    undefine sink.tail_expected;
    undefine sink.tail_session;
    undefine sink.tail_bad;
  end;
  if !sink.tail_valid then
    sink.tail_valid := true;
    sink.tail_ref := ref;
    sink.tail_expected := sink.expected;
    sink.tail_session := sink.session;
    sink.tail_bad := bad[ref.line][ref.packet];
  end;

  if new_session then
    assert session != sink.session "session flag without a new session";
    sink.session := session;
  else
    assert session = sink.session "session changed without its flag";
    if gap then
      assert Less(sink.expected, sequence) "gap flag without a gap";
    else
      assert sequence = sink.expected "sequence out of order or duplicated";
    end;
  end;

  if !bad[ref.line][ref.packet] then
    assert session = FeedSession(ref.packet) "good message with a foreign session";
    assert Offset(sequence, FeedFirst(ref.packet)) < size[ref.packet] "good message outside its packet";
  end;
  sink.expected := (sequence + 1) % 8;
end;

procedure SinkCancel(ref: Ref);
begin
  assert sink.tail_valid & SameRef(sink.tail_ref, ref) "cancel of a packet not at the tail";
  assert sink.tail_bad "cancel of good data";
  sink.expected := sink.tail_expected;
  sink.session := sink.tail_session;
  sink.tail_valid := false;
  undefine sink.tail_ref;
  undefine sink.tail_expected;
  undefine sink.tail_session;
  undefine sink.tail_bad;
end;

-- ARBITER ACTIONS

procedure Free(ref: Ref);
begin
  owner[ref.line][ref.packet] := OWN_FREE;
end;

procedure Release(h: Slot);
begin
  Free(hold[h].ref);
  undefine hold[h];
  hold[h].valid := false;
end;

procedure Hold(ref: Ref; session: Session; first: Seq; count: Count; kind: Kind);
var placed: boolean;
begin
  placed := false;
  for h: Slot do
    if !placed & !hold[h].valid then
      hold[h].valid := true;
      hold[h].ref := ref;
      hold[h].session := session;
      hold[h].first := first;
      hold[h].count := count;
      hold[h].check := CHECK_OPEN;
      hold[h].kind := kind;
      owner[ref.line][ref.packet] := OWN_HOLD;
      placed := true;
    end;
  end;

  -- hold full: drop and count
  if !placed then Free(ref); end;
end;

procedure Admit(ref: Ref; lane: Lane; session: Session; first: Seq; count: Count; open: boolean);
begin
  assert !output.valid & !winner.valid "admission with the channel busy in the message unit";
  output.valid := true;
  output.ref := ref;
  output.lane := lane;
  output.session := session;
  output.next := expected;
  output.left := Offset(first + count, expected);
  output.gap := gap_next;
  output.new_session := session_next;
  output.cancel := false;
  owner[ref.line][ref.packet] := OWN_LANE;

  if open then
    winner.valid := true;
    winner.ref := ref;
    winner.restart := expected;
    winner.finish := (first + count) % 8;
    winner.gap := gap_next;
    winner.new_session := session_next;
  end;

  expected := (first + count) % 8;
  gap_next := false;
  session_next := false;
end;

procedure Arrive(ref: Ref; session: Session; first: Seq; count: Count);
var place: Place;
begin
  if previous_valid & session = previous then
    Free(ref);
  elsif session != current | draining then
    Hold(ref, session, first, count, KIND_HELD);
  else
    place := Locate(first, count, expected);
    if place = BEHIND then
      if winner.valid & Overlaps(first, count, winner.restart, winner.finish) then
        Hold(ref, session, first, count, KIND_SHADOW);
      else
        Free(ref);
      end;
    elsif (place = AT | place = STRADDLE) & !winner.valid & !output.valid then
      if ref.line = 0 then
        Admit(ref, LANE_A, session, first, count, true);
      else
        Admit(ref, LANE_B, session, first, count, true);
      end;
    else
      Hold(ref, session, first, count, KIND_HELD);
    end;
  end;
end;

procedure SwitchSession(session: Session);
begin
  assert !draining "third session during a switch";
  previous := current;
  previous_valid := true;
  current := session;
  draining := true;

  -- packets of neither session are stale
  for h: Slot do
    if hold[h].valid then
      if hold[h].session != current & hold[h].session != previous then
        if hold[h].check = CHECK_GOOD then Release(h); end;
      end;
    end;
  end;
end;

procedure WinnerCheck(good: boolean);
begin
  if good then
    for h: Slot do
      if hold[h].valid then
        if hold[h].kind = KIND_SHADOW then Release(h); end;
      end;
    end;
  else
    -- cancel rides behind the winner's messages in its lane
    if output.valid then
      assert SameRef(output.ref, winner.ref) "another packet in the message unit";
      output.cancel := true;
    else
      output.valid := true;
      output.ref := winner.ref;
      if winner.ref.line = 0 then output.lane := LANE_A; else output.lane := LANE_B; end;
      output.session := current;
      output.next := winner.restart;
      output.left := 0;
      output.gap := false;
      output.new_session := false;
      output.cancel := true;
      owner[winner.ref.line][winner.ref.packet] := OWN_LANE;
    end;

    expected := winner.restart;
    gap_next := winner.gap;
    session_next := winner.new_session;

    -- shadows still open or good become ordinary held packets
    for h: Slot do
      if hold[h].valid then
        if hold[h].kind = KIND_SHADOW then hold[h].kind := KIND_HELD; end;
      end;
    end;
  end;
  undefine winner;
  winner.valid := false;
end;

procedure FrameCheck(ref: Ref; good: boolean);
var found: boolean;
begin
  if winner.valid & SameRef(winner.ref, ref) then
    WinnerCheck(good);
  else
    found := false;
    for h: Slot do
      if hold[h].valid then
        if SameRef(hold[h].ref, ref) then
          assert !found & hold[h].check = CHECK_OPEN "two hold entries for one copy";
          found := true;
          if good then
            hold[h].check := CHECK_GOOD;
            if hold[h].session != current & !(previous_valid & hold[h].session = previous) then
              SwitchSession(hold[h].session);
            end;
          else
            Release(h);
          end;
        end;
      end;
    end;
  end;
end;

procedure Send(l: Line; faulty: boolean; session: Session; first: Seq; count: Count);
var ref: Ref;
begin
  ref.line := l;
  ref.packet := lines[l].position;
  bad[l][ref.packet] := faulty;
  lines[l].busy := true;
  Arrive(ref, session, first, count);
end;

-- START

ruleset s0: 1..2; s1: 1..2; s2: 1..2; at: 1..NUM_PACKETS do
  startstate "feed"
  begin
    size[0] := s0;
    size[1] := s1;
    size[2] := s2;
    switch_at := at;
    for l: Line do
      lines[l].position := 0;
      lines[l].busy := false;
      for p: Packet do
        bad[l][p] := false;
        owner[l][p] := OWN_WIRE;
      end;
    end;
    faults := 0;
    expected := START_0;
    current := 0;
    undefine previous;
    previous_valid := false;
    draining := false;
    gap_next := false;
    session_next := false;
    undefine winner;
    winner.valid := false;
    for h: Slot do
      undefine hold[h];
      hold[h].valid := false;
    end;
    undefine output;
    output.valid := false;
    sink.session := 0;
    sink.expected := START_0;
    undefine sink.tail_ref;
    undefine sink.tail_expected;
    undefine sink.tail_session;
    undefine sink.tail_bad;
    sink.tail_valid := false;
  end;
end;

assume "feed fits half the sequence space" FeedOk();

-- LINES

ruleset l: Line do
  alias line: lines[l] do

  rule "line drops a packet"
    line.position < NUM_PACKETS & !line.busy
  ==>
  begin
    owner[l][line.position] := OWN_FREE;
    line.position := line.position + 1;
  end;

  rule "line delivers a good copy"
    line.position < NUM_PACKETS & !line.busy
  ==>
  begin
    Send(l, false, FeedSession(line.position), FeedFirst(line.position), size[line.position]);
  end;

  rule "line delivers a bad copy"
    line.position < NUM_PACKETS & !line.busy
  ==>
  begin
    Send(l, true, FeedSession(line.position), FeedFirst(line.position), size[line.position]);
  end;

  -- one step behind or up to three ahead
  ruleset shift: 1..4 do
    rule "bad copy with a corrupted sequence"
      line.position < NUM_PACKETS & !line.busy & faults < MAX_FAULTS
    ==>
    begin
      faults := faults + 1;
      Send(l, true, FeedSession(line.position), (FeedFirst(line.position) + shift + 3 * (shift / 4)) % 8,
           size[line.position]);
    end;
  end;

  ruleset v: Count do
    rule "bad copy with a corrupted count"
      line.position < NUM_PACKETS & !line.busy & faults < MAX_FAULTS
      & v != size[line.position]
    ==>
    begin
      faults := faults + 1;
      Send(l, true, FeedSession(line.position), FeedFirst(line.position), v);
    end;
  end;

  ruleset v: Session do
    rule "bad copy with a corrupted session"
      line.position < NUM_PACKETS & !line.busy & faults < MAX_FAULTS
      & v != FeedSession(line.position)
    ==>
    begin
      faults := faults + 1;
      Send(l, true, v, FeedFirst(line.position), size[line.position]);
    end;
  end;

  rule "frame check"
    line.busy
  ==>
  var ref: Ref;
  begin
    ref.line := l;
    ref.packet := line.position;
    FrameCheck(ref, !bad[l][line.position]);
    line.busy := false;
    line.position := line.position + 1;
  end;

  end;
end;

-- HOLD RELEASE

ruleset h: Slot do
  rule "hold offers a packet"
    hold[h].valid & hold[h].kind = KIND_HELD
    & ((!draining & hold[h].session = current
        & Locate(hold[h].first, hold[h].count, expected) != AHEAD)
     | (draining & previous_valid & hold[h].session = previous
        & (Locate(hold[h].first, hold[h].count, expected) != AHEAD
           | (hold[h].check = CHECK_GOOD & LowestOld(h)))))
    & (Locate(hold[h].first, hold[h].count, expected) = BEHIND
       | (!winner.valid & !output.valid))
  ==>
  var ref: Ref;
  begin
    ref := hold[h].ref;
    if Locate(hold[h].first, hold[h].count, expected) = BEHIND then
      -- a copy covered by a pending winner must stay as its shadow
      if winner.valid & Overlaps(hold[h].first, hold[h].count, winner.restart, winner.finish) then
        hold[h].kind := KIND_SHADOW;
      else
        Release(h);
      end;
    else
      -- an old-session packet beyond E ends a released range
      if Locate(hold[h].first, hold[h].count, expected) = AHEAD then
        expected := hold[h].first;
        gap_next := true;
      end;
      Admit(ref, LANE_HOLD, hold[h].session, hold[h].first, hold[h].count,
            hold[h].check = CHECK_OPEN);
      undefine hold[h];
      hold[h].valid := false;
    end;
  end;
end;

-- GAP

rule "gap releases the head range"
  !draining & !winner.valid & HeadHoleReal()
==>
begin
  expected := HeadHoleEnd();
  gap_next := true;
end;

ruleset g: Slot do
  rule "new session takes over"
    draining & !winner.valid & !output.valid
    & (forall h: Slot do !(hold[h].valid & hold[h].session = previous) end)
    & SessionStartReady(g)
  ==>
  begin
    expected := hold[g].first;
    session_next := true;
    draining := false;
  end;
end;

-- MESSAGE UNIT AND SINK

rule "message leaves"
  output.valid & output.left > 0
==>
begin
  SinkMessage(output.ref, output.session, output.next, output.gap, output.new_session);
  output.next := (output.next + 1) % 8;
  output.left := output.left - 1;
  output.gap := false;
  output.new_session := false;
  if output.left = 0 & !output.cancel then
    Free(output.ref);
    undefine output;
    output.valid := false;
  end;
end;

rule "cancel record leaves"
  output.valid & output.left = 0 & output.cancel
==>
begin
  SinkCancel(output.ref);
  Free(output.ref);
  undefine output;
  output.valid := false;
end;

rule "drained"
  Idle()
==>
begin
end;

-- PROPERTIES

invariant "one owner per copy"
  forall l: Line do forall p: Packet do
    ((owner[l][p] = OWN_WIRE) = (lines[l].position < p | (lines[l].position = p & !lines[l].busy)))
    & ((owner[l][p] = OWN_LANE) = (output.valid & output.ref.line = l & output.ref.packet = p))
    & ((owner[l][p] = OWN_HOLD)
       = exists h: Slot do hold[h].valid & hold[h].ref.line = l & hold[h].ref.packet = p end)
  end end;

invariant "one hold entry per copy"
  forall h: Slot do forall k: Slot do
    (h != k & hold[h].valid & hold[k].valid) -> !SameRef(hold[h].ref, hold[k].ref)
  end end;

invariant "open checks belong to the line's packet on the wire"
  (winner.valid -> (lines[winner.ref.line].busy & lines[winner.ref.line].position = winner.ref.packet))
  & forall h: Slot do
      (hold[h].valid & hold[h].check = CHECK_OPEN)
        -> (lines[hold[h].ref.line].busy & lines[hold[h].ref.line].position = hold[h].ref.packet)
    end;

invariant "shadows only behind a pending winner"
  forall h: Slot do (hold[h].valid & hold[h].kind = KIND_SHADOW) -> winner.valid end;

invariant "drained channel is consistent"
  Idle() -> ((!sink.tail_valid | !sink.tail_bad) & sink.expected = expected & sink.session = current);
