-- Cycle model of the arbiter's two-stage decision pipeline for one channel.

const
  NUM_PACKETS: 3;
  NUM_SLOTS: 2;       -- hold entries for the channel
  START: 6;
  FORWARD: true;      -- bypass of the previous cycle's write into the decide stage

type
  Seq: 0..7;
  Size: 1..2;
  Line: 0..1;         -- 0 is A, 1 is B
  Packet: 0..NUM_PACKETS-1;
  Position: 0..NUM_PACKETS;
  Slot: 0..NUM_SLOTS-1;
  Port: 0..2;         -- decision ports: A, B, then the free-cycle candidate
  Event: enum { EV_NONE, EV_HEADER, EV_CHECK, EV_OFFER, EV_RELEASE };
  Lane: enum { LANE_A, LANE_B, LANE_HOLD };
  Place: enum { AT, AHEAD, STRADDLE, BEHIND };
  Tally: 0..7;        -- free-running packet counters, compared mod 8

  Ref: record
    line: Line;
    packet: Packet;
  end;

  ChannelState: record
    expected: Seq;
    winner_valid: boolean;
    winner: Ref;
    restart: Seq;
    finish: Seq;
    winner_gap: boolean;  -- restored on a bad check
    gap_next: boolean;
    admitted: Tally;    -- written by the arbiter
  end;

  Stage: record
    event: Event;
    ref: Ref;           -- header or check
    slot: Slot;         -- hold offer
  end;

  HoldEntry: record
    valid: boolean;
    ref: Ref;
    good: boolean;      -- frame check passed
    shadow: boolean;
  end;

  Output: record
    valid: boolean;
    ref: Ref;
    first: Seq;
    count: 0..3;
    gap: boolean;
    cancel: boolean;
  end;

var
  size: array [Packet] of Size;
  position: array [Line] of Position;
  busy: array [Line] of boolean;          -- header sent, check not yet
  bad: array [Line] of array [Packet] of boolean;

  -- TABLES
  table: ChannelState;
  left: Tally;                            -- written by the message unit
  snapshot: ChannelState;                 -- read stage register
  snapshot_left: Tally;
  bypass_valid: boolean;                  -- table written in the previous cycle
  stage: array [Port] of Stage;

  hold: array [Slot] of HoldEntry;
  output: Output;

  -- SINK
  sink_expected: Seq;
  sink_tail_valid: boolean;
  sink_tail: Ref;
  sink_tail_expected: Seq;

-- HELPERS

function First(p: Packet): Seq;
var total: 0..15;
begin
  total := START;
  for q: Packet do
    if q < p then total := total + size[q]; end;
  end;
  return total % 8;
end;

function Offset(x: 0..15; base: Seq): Seq;
begin
  return (x + 8 - base) % 8;
end;

function Locate(p: Packet; base: Seq): Place;
var offset: Seq;
begin
  offset := Offset(First(p), base);
  if offset = 0 then return AT; end;
  if offset <= 3 then return AHEAD; end;
  if size[p] <= 8 - offset then return BEHIND; end;
  return STRADDLE;
end;

function Overlaps(p: Packet; restart: Seq; finish: Seq): boolean;
var start: -8..8;
begin
  start := Offset(First(p), restart);
  if start >= 4 then start := start - 8; end;
  return start < Offset(finish, restart) & start + size[p] > 0;
end;

function SameRef(a: Ref; b: Ref): boolean;
begin
  return a.line = b.line & a.packet = b.packet;
end;

function SameState(a: ChannelState; b: ChannelState): boolean;
begin
  return a.expected = b.expected & a.winner_valid = b.winner_valid
    & a.gap_next = b.gap_next & a.admitted = b.admitted
    & (a.winner_valid -> (SameRef(a.winner, b.winner) & a.restart = b.restart & a.finish = b.finish
                            & a.winner_gap = b.winner_gap));
end;

function Empty(): boolean;
begin
  return forall p: Port do stage[p].event = EV_NONE end;
end;

function Idle(): boolean;
begin
  return Empty() & !output.valid & !table.winner_valid
    & forall l: Line do position[l] = NUM_PACKETS & !busy[l] end
    & forall h: Slot do !hold[h].valid end;
end;

function LineFree(l: Line): boolean;
begin
  return position[l] < NUM_PACKETS & !busy[l];
end;

-- Hold and gap raise a candidate only when the table says it can act.

function Offerable(h: Slot): boolean;
begin
  return hold[h].valid & !hold[h].shadow & Locate(hold[h].ref.packet, table.expected) != AHEAD;
end;

function Releasable(): boolean;
begin
  return !table.winner_valid
    & !(exists h: Slot do Offerable(h) end)
    & exists h: Slot do hold[h].valid & !hold[h].shadow & hold[h].good end;
end;

-- SINK

procedure SinkMessages(ref: Ref; first: Seq; count: 0..3; gap: boolean);
begin
  assert !sink_tail_valid "bad data left in the stream";
  if count > 0 & bad[ref.line][ref.packet] then
    sink_tail_valid := true;
    sink_tail := ref;
    sink_tail_expected := sink_expected;
  end;
  if count > 0 then
    if gap then
      assert Offset(first, sink_expected) >= 1 & Offset(first, sink_expected) <= 3 "gap flag without a gap";
    else
      assert first = sink_expected "duplicate or reordered message";
    end;
    assert Offset(first, First(ref.packet)) < size[ref.packet] "message outside its packet";
    sink_expected := (first + count) % 8;
  end;
end;

procedure SinkCancel(ref: Ref);
begin
  assert sink_tail_valid & SameRef(sink_tail, ref) "cancel of a packet not at the tail";
  assert bad[ref.line][ref.packet] "cancel of good data";
  sink_expected := sink_tail_expected;
  sink_tail_valid := false;
  undefine sink_tail;
  undefine sink_tail_expected;
end;

-- HOLD

procedure Park(ref: Ref; shadow: boolean);
var placed: boolean;
begin
  placed := false;
  for h: Slot do
    if !placed & !hold[h].valid then
      hold[h].valid := true;
      hold[h].ref := ref;
      hold[h].good := false;
      hold[h].shadow := shadow;
      placed := true;
    end;
  end;
end;

procedure Free(h: Slot);
begin
  undefine hold[h];
  hold[h].valid := false;
end;

-- DECIDE STAGE
-- Works on the view, then the caller writes the view back to the table.

procedure Admit(var view: ChannelState; ref: Ref; open: boolean);
begin
  assert !output.valid "message unit still holds a packet of the channel";
  output.valid := true;
  output.ref := ref;
  output.first := view.expected;
  output.count := Offset(First(ref.packet) + size[ref.packet], view.expected);
  output.gap := view.gap_next;
  output.cancel := false;
  view.admitted := (view.admitted + 1) % 8;
  if open then
    view.winner_valid := true;
    view.winner := ref;
    view.restart := view.expected;
    view.finish := (First(ref.packet) + size[ref.packet]) % 8;
    view.winner_gap := view.gap_next;
  end;
  view.expected := (First(ref.packet) + size[ref.packet]) % 8;
  view.gap_next := false;
end;

procedure DecideHeader(var view: ChannelState; known_left: Tally; ref: Ref);
var place: Place;
begin
  place := Locate(ref.packet, view.expected);
  if place = BEHIND then
    if view.winner_valid & Overlaps(ref.packet, view.restart, view.finish) then
      Park(ref, true);
    end;
  elsif (place = AT | place = STRADDLE) & !view.winner_valid & view.admitted = known_left then
    Admit(view, ref, true);
  else
    Park(ref, false);
  end;
end;

procedure DecideCheck(var view: ChannelState; ref: Ref);
var good: boolean;
begin
  good := !bad[ref.line][ref.packet];
  if view.winner_valid & SameRef(view.winner, ref) then
    if good then
      for h: Slot do
        if hold[h].valid then
          if hold[h].shadow then Free(h); end;
        end;
      end;
    else
      if output.valid then
        assert SameRef(output.ref, ref) "cancel behind another packet";
        output.cancel := true;
      else
        output.valid := true;
        output.ref := ref;
        output.first := view.restart;
        output.count := 0;
        output.gap := false;
        output.cancel := true;
        view.admitted := (view.admitted + 1) % 8;
      end;
      view.expected := view.restart;
      view.gap_next := view.winner_gap;
      for h: Slot do
        if hold[h].valid then hold[h].shadow := false; end;
      end;
    end;
    view.winner_valid := false;
    undefine view.winner;
    undefine view.restart;
    undefine view.finish;
    undefine view.winner_gap;
  else
    for h: Slot do
      if hold[h].valid then
        if SameRef(hold[h].ref, ref) then
          if good then hold[h].good := true; else Free(h); end;
        end;
      end;
    end;
  end;
end;

procedure DecideOffer(var view: ChannelState; known_left: Tally; h: Slot);
var place: Place;
begin
  if hold[h].valid then
    if !hold[h].shadow then
      place := Locate(hold[h].ref.packet, view.expected);
      if place = BEHIND then
        if view.winner_valid & Overlaps(hold[h].ref.packet, view.restart, view.finish) then
          hold[h].shadow := true;
        else
          Free(h);
        end;
      elsif place != AHEAD & !view.winner_valid & view.admitted = known_left then
        Admit(view, hold[h].ref, !hold[h].good);
        Free(h);
      end;
    end;
  end;
end;

procedure DecideRelease(var view: ChannelState);
var best: 0..8;
begin
  if !view.winner_valid
     & !(exists h: Slot do hold[h].valid & !hold[h].shadow
           & (Locate(hold[h].ref.packet, view.expected) = AT
              | Locate(hold[h].ref.packet, view.expected) = STRADDLE) end)
     & (exists h: Slot do hold[h].valid & !hold[h].shadow & hold[h].good
           & Locate(hold[h].ref.packet, view.expected) = AHEAD end) then
    best := 8;
    for h: Slot do
      if hold[h].valid then
        if !hold[h].shadow & Locate(hold[h].ref.packet, view.expected) = AHEAD then
          if Offset(First(hold[h].ref.packet), view.expected) < best then
            best := Offset(First(hold[h].ref.packet), view.expected);
          end;
        end;
      end;
    end;
    view.expected := (view.expected + best) % 8;
    view.gap_next := true;
  end;
end;

-- START

ruleset middle: Size do
  startstate "feed"
  begin
    size[0] := 1;
    size[1] := middle;
    size[2] := 1;
    for l: Line do
      position[l] := 0;
      busy[l] := false;
      for p: Packet do bad[l][p] := false; end;
    end;
    undefine table;
    table.expected := START;
    table.winner_valid := false;
    table.gap_next := false;
    table.admitted := 0;
    left := 0;
    snapshot := table;
    snapshot_left := 0;
    bypass_valid := false;
    for p: Port do
      undefine stage[p];
      stage[p].event := EV_NONE;
    end;
    for h: Slot do
      undefine hold[h];
      hold[h].valid := false;
    end;
    undefine output;
    output.valid := false;
    sink_expected := START;
    sink_tail_valid := false;
    undefine sink_tail;
    undefine sink_tail_expected;
  end;
end;

-- CLOCK
-- Inputs per line: 0 none, 1 good header, 2 bad header, 3 drop, 4 check.
-- The candidate port takes a hold offer (0 to NUM_SLOTS-1) or a range
-- release (NUM_SLOTS) only in a cycle with no line event.

ruleset input_a: 0..4; input_b: 0..4; drain: boolean; candidate: 0..NUM_SLOTS+1 do
  rule "clock"
    (input_a = 0 | (input_a <= 3 & LineFree(0)) | (input_a = 4 & busy[0]))
    & (input_b = 0 | (input_b <= 3 & LineFree(1)) | (input_b = 4 & busy[1]))
    & (!drain | output.valid)
    & (candidate = NUM_SLOTS + 1 | (input_a = 0 & input_b = 0))
    & (candidate >= NUM_SLOTS | Offerable(candidate))
    & (candidate != NUM_SLOTS | Releasable())
    & !(input_a = 0 & input_b = 0 & !drain & candidate = NUM_SLOTS + 1 & Empty())
  ==>
  var view: ChannelState; wrote: boolean; old: ChannelState; known_left: Tally; old_left: Tally;
  begin
    -- decide stage, ports in fixed order
    if Empty() then
      view := table;
      known_left := left;
    else
      if FORWARD & bypass_valid then view := table; else view := snapshot; end;
      assert !FORWARD | SameState(view, table) "stale read in the decide stage";
      known_left := snapshot_left;
    end;
    old := table;
    for p: Port do
      if stage[p].event = EV_HEADER then
        DecideHeader(view, known_left, stage[p].ref);
      elsif stage[p].event = EV_CHECK then
        DecideCheck(view, stage[p].ref);
      elsif stage[p].event = EV_OFFER then
        DecideOffer(view, known_left, stage[p].slot);
      elsif stage[p].event = EV_RELEASE then
        DecideRelease(view);
      end;
    end;
    table := view;

    -- message unit, one packet or cancel record leaves
    old_left := left;
    if drain then
      if output.count > 0 then
        SinkMessages(output.ref, output.first, output.count, output.gap);
      end;
      if output.cancel then SinkCancel(output.ref); end;
      undefine output;
      output.valid := false;
      left := (left + 1) % 8;
    end;
    wrote := !SameState(table, old);

    -- read stage
    snapshot := old;
    snapshot_left := old_left;
    bypass_valid := wrote;

    for p: Port do
      undefine stage[p];
      stage[p].event := EV_NONE;
    end;
    for l: Line do
      if (l = 0 & input_a = 1) | (l = 1 & input_b = 1)
         | (l = 0 & input_a = 2) | (l = 1 & input_b = 2) then
        stage[l].event := EV_HEADER;
        stage[l].ref.line := l;
        stage[l].ref.packet := position[l];
        bad[l][position[l]] := (l = 0 & input_a = 2) | (l = 1 & input_b = 2);
        busy[l] := true;
      elsif (l = 0 & input_a = 3) | (l = 1 & input_b = 3) then
        position[l] := position[l] + 1;
      elsif (l = 0 & input_a = 4) | (l = 1 & input_b = 4) then
        stage[l].event := EV_CHECK;
        stage[l].ref.line := l;
        stage[l].ref.packet := position[l];
        busy[l] := false;
        position[l] := position[l] + 1;
      end;
    end;
    if candidate < NUM_SLOTS then
      stage[2].event := EV_OFFER;
      stage[2].slot := candidate;
    elsif candidate = NUM_SLOTS then
      stage[2].event := EV_RELEASE;
    end;

    -- read registers are idle with nothing in the decide stage next cycle
    if Empty() then
      undefine snapshot;
      undefine snapshot_left;
      bypass_valid := false;
    end;
  end;
end;

rule "drained"
  Idle()
==>
begin
end;

-- PROPERTIES

invariant "count never reads low"
  Empty() | Offset(table.admitted, snapshot_left) >= Offset(table.admitted, left);

invariant "at most one packet of the channel in the message unit"
  Offset(table.admitted, left) <= 1 & (output.valid = (table.admitted != left));

invariant "open winner belongs to the line's packet on the wire"
  table.winner_valid
    -> ((busy[table.winner.line] & position[table.winner.line] = table.winner.packet)
        | exists p: Port do stage[p].event = EV_CHECK & SameRef(stage[p].ref, table.winner) end);

invariant "drained channel is consistent"
  Idle() -> (sink_expected = table.expected & (!sink_tail_valid | !bad[sink_tail.line][sink_tail.packet]));
