-- Cycle model of the arbiter's two-stage decision pipeline for one channel.

const
  NUM_PACKETS: 3;
  NUM_SLOTS: 2;       -- hold entries for the channel
  START: 6;
  FORWARD: true;      -- bypass of the previous cycle's write into the decide stage

type
  Seq: 0..7;
  Size: 0..2;         -- 0 is a heartbeat
  Line: 0..1;         -- 0 is A, 1 is B
  Packet: 0..NUM_PACKETS-1;
  Position: 0..NUM_PACKETS;
  Slot: 0..NUM_SLOTS-1;
  Port: 0..2;         -- decision ports: A, B, then the free-cycle candidate
  Event: enum { EV_NONE, EV_HEADER, EV_CHECK, EV_OFFER, EV_RELEASE };
  Place: enum { AT, AHEAD, STRADDLE, BEHIND };
  Tally: 0..7;        -- free-running packet counters, compared mod 8

  Ref: record
    line: Line;
    packet: Packet;
  end;

  ChannelState: record
    valid: boolean;     -- the channel has state
    promote: boolean;   -- a held packet becomes the first packet
    expected: Seq;
    winner_valid: boolean;
    winner: Ref;
    restart: Seq;
    finish: Seq;
    winner_gap: boolean;  -- restored on a bad check
    winner_first: boolean;  -- the first packet after a reset, d = s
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
    from: Seq;          -- first undelivered sequence
    good: boolean;      -- frame check passed
    shadow: boolean;
    promoted: boolean;  -- a shadow of a first packet that failed
  end;

  Output: record
    valid: boolean;
    ref: Ref;
    first: Seq;
    count: 0..3;
    gap: boolean;
    session: boolean;   -- first message carries the session flag
    cancel: boolean;
    released: boolean;  -- on the hold lane, which never diverts
  end;

  Diversion: record
    valid: boolean;     -- reported, E not yet written
    ref: Ref;
    value: Seq;         -- E', where the lane stopped
    gap: boolean;
  end;

var
  size: array [Packet] of Size;
  diverts: boolean;                       -- second feed: heartbeat and diversions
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
  divert: Diversion;

  hold: array [Slot] of HoldEntry;
  output: Output;

  -- SINK
  sink_started: boolean;                  -- a session flag was seen
  sink_expected: Seq;
  sink_tail_valid: boolean;
  sink_tail: Ref;
  sink_tail_expected: Seq;
  sink_tail_started: boolean;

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

function Finish(p: Packet): Seq;
begin
  return (First(p) + size[p]) % 8;
end;

function Offset(x: 0..15; base: Seq): Seq;
begin
  return (x + 8 - base) % 8;
end;

-- In the second feed line B does not send the heartbeat.
function LineEnd(l: Line): Position;
begin
  if diverts & l = 1 then return NUM_PACKETS - 1; end;
  return NUM_PACKETS;
end;

function Beat(p: Packet): boolean;
begin
  return size[p] = 0;
end;

function Locate(from: Seq; p: Packet; base: Seq): Place;
var offset: Seq;
begin
  offset := Offset(from, base);
  if offset = 0 then return AT; end;
  if offset <= 3 then return AHEAD; end;
  if Offset(Finish(p), from) <= 8 - offset then return BEHIND; end;
  return STRADDLE;
end;

function Overlaps(from: Seq; p: Packet; restart: Seq; finish: Seq): boolean;
var start: -8..8;
begin
  start := Offset(from, restart);
  if start >= 4 then start := start - 8; end;
  return start < Offset(finish, restart) & start + Offset(Finish(p), from) > 0;
end;

function SameRef(a: Ref; b: Ref): boolean;
begin
  return a.line = b.line & a.packet = b.packet;
end;

function SameState(a: ChannelState; b: ChannelState): boolean;
begin
  return a.valid = b.valid & a.promote = b.promote
    & a.expected = b.expected & a.winner_valid = b.winner_valid
    & a.gap_next = b.gap_next & a.admitted = b.admitted
    & (a.winner_valid -> (SameRef(a.winner, b.winner) & a.restart = b.restart & a.finish = b.finish
                            & a.winner_gap = b.winner_gap & a.winner_first = b.winner_first));
end;

function Empty(): boolean;
begin
  return forall p: Port do stage[p].event = EV_NONE end;
end;

function Idle(): boolean;
begin
  return Empty() & !output.valid & !table.winner_valid & !divert.valid
    & forall l: Line do position[l] = LineEnd(l) & !busy[l] end
    & forall h: Slot do !hold[h].valid end;
end;

function LineFree(l: Line): boolean;
begin
  return position[l] < LineEnd(l) & !busy[l];
end;

-- A packet of the channel that its line lane can still divert, or a diversion in flight.
function LaneBusy(): boolean;
begin
  return (output.valid & !output.released & !output.cancel) | divert.valid;
end;

-- Hold and gap raise a candidate only when the table says it can act.

function Offerable(h: Slot): boolean;
begin
  return hold[h].valid & !hold[h].shadow
    & (!table.valid | Locate(hold[h].from, hold[h].ref.packet, table.expected) != AHEAD);
end;

function Releasable(): boolean;
begin
  return table.valid & !table.promote & !table.winner_valid & !LaneBusy()
    & !(exists h: Slot do Offerable(h) end)
    & exists h: Slot do hold[h].valid & !hold[h].shadow & hold[h].good end;
end;

-- SINK

procedure SinkMessages(ref: Ref; first: Seq; count: 0..3; gap: boolean; session: boolean);
begin
  assert !sink_tail_valid "bad data left in the stream";
  if count > 0 & bad[ref.line][ref.packet] then
    sink_tail_valid := true;
    sink_tail := ref;
    sink_tail_expected := sink_expected;
    sink_tail_started := sink_started;
  end;
  if count > 0 & session then
    -- a session starts at the first message of a packet, without a gap flag
    assert !gap "gap flag on a session start";
    assert first = First(ref.packet) "session start inside a packet";
    sink_started := true;
    sink_expected := (first + count) % 8;
  elsif count > 0 then
    assert sink_started "message before a session start";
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
  sink_started := sink_tail_started;
  sink_tail_valid := false;
  undefine sink_tail;
  undefine sink_tail_expected;
  undefine sink_tail_started;
end;

-- HOLD

procedure Park(ref: Ref; from: Seq; good: boolean; shadow: boolean);
var placed: boolean;
begin
  placed := false;
  for h: Slot do
    if !placed & !hold[h].valid then
      hold[h].valid := true;
      hold[h].ref := ref;
      hold[h].from := from;
      hold[h].good := good;
      hold[h].shadow := shadow;
      hold[h].promoted := false;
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

procedure Admit(var view: ChannelState; ref: Ref; open: boolean; released: boolean);
begin
  assert !output.valid "message unit still holds a packet of the channel";
  output.valid := true;
  output.ref := ref;
  output.first := view.expected;
  output.count := Offset(Finish(ref.packet), view.expected);
  output.gap := view.gap_next;
  output.session := false;
  output.cancel := false;
  output.released := released;
  view.admitted := (view.admitted + 1) % 8;
  if open then
    view.winner_valid := true;
    view.winner := ref;
    view.restart := view.expected;
    view.finish := Finish(ref.packet);
    view.winner_gap := view.gap_next;
    view.winner_first := false;
  end;
  view.expected := Finish(ref.packet);
  view.gap_next := false;
end;

-- The first packet after a reset, or a promoted packet, is delivered from its first
-- message with the session flag.
procedure AdmitFirst(var view: ChannelState; ref: Ref; from: Seq; open: boolean; released: boolean);
begin
  view.valid := true;
  view.promote := false;
  view.expected := from;
  view.gap_next := false;
  Admit(view, ref, open, released);
  output.session := true;
  if open then view.winner_first := true; end;
end;

-- A heartbeat beyond E is always held as a packet without messages. The span it skips is
-- a range like any other, so E reaches its s only by copies or a release.
procedure DecideHeartbeat(var view: ChannelState; ref: Ref);
begin
  if view.valid & !view.promote & Locate(First(ref.packet), ref.packet, view.expected) = AHEAD then
    Park(ref, First(ref.packet), false, false);
  end;
end;

-- A first packet that cannot go direct is held, and the channel waits in a promotion with
-- E at the packet's end, so hold offers it with no range before it. Nothing changes when
-- hold has no room.
procedure HoldFirst(var view: ChannelState; ref: Ref);
var placed: boolean;
begin
  placed := false;
  for h: Slot do
    if !placed & !hold[h].valid then
      Park(ref, First(ref.packet), false, false);
      hold[h].promoted := true;
      placed := true;
    end;
  end;
  if placed then
    view.valid := true;
    view.promote := true;
    view.expected := Finish(ref.packet);
    view.gap_next := false;
  end;
end;

procedure DecideHeader(var view: ChannelState; known_left: Tally; ref: Ref);
var place: Place;
begin
  if Beat(ref.packet) then
    DecideHeartbeat(view, ref);
  elsif !view.valid then
    if view.admitted = known_left & !divert.valid then
      AdmitFirst(view, ref, First(ref.packet), true, false);
    else
      HoldFirst(view, ref);
    end;
  elsif view.promote then
    Park(ref, First(ref.packet), false, false);
  else
    place := Locate(First(ref.packet), ref.packet, view.expected);
    if place = BEHIND then
      if view.winner_valid & Overlaps(First(ref.packet), ref.packet, view.restart, view.finish) then
        Park(ref, First(ref.packet), false, true);
      end;
    elsif (place = AT | place = STRADDLE) & !view.winner_valid & view.admitted = known_left
          & !divert.valid then
      Admit(view, ref, true, false);
    else
      Park(ref, First(ref.packet), false, false);
    end;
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
      -- a winner diverted before its first message left nothing to cancel
      if output.valid & SameRef(output.ref, ref) then
        output.cancel := true;
      elsif sink_tail_valid & SameRef(sink_tail, ref) then
        assert !output.valid "cancel behind another packet";
        output.valid := true;
        output.ref := ref;
        output.first := view.restart;
        output.count := 0;
        output.gap := false;
        output.session := false;
        output.cancel := true;
        output.released := false;
        view.admitted := (view.admitted + 1) % 8;
      end;
      -- a diversion of the failed winner writes nothing
      if divert.valid & SameRef(divert.ref, ref) then
        undefine divert;
        divert.valid := false;
      end;
      if !view.winner_first then
        view.expected := view.restart;
        view.gap_next := view.winner_gap;
      elsif exists h: Slot do hold[h].valid & hold[h].shadow end then
        -- E stays, so every former shadow is offered at or behind it
        view.promote := true;
        view.gap_next := false;
      else
        view.valid := false;
      end;
      for h: Slot do
        if hold[h].valid then
          if hold[h].shadow & view.winner_first then hold[h].promoted := true; end;
          hold[h].shadow := false;
        end;
      end;
    end;
    view.winner_valid := false;
    undefine view.winner;
    undefine view.restart;
    undefine view.finish;
    undefine view.winner_gap;
    undefine view.winner_first;
  end;
  -- held copies, and the held rest of a diverted winner
  for h: Slot do
    if hold[h].valid then
      if SameRef(hold[h].ref, ref) then
        if good then hold[h].good := true; else Free(h); end;
      end;
    end;
  end;
  -- a promotion whose last shadow failed leaves the channel without state
  if view.promote & !(exists h: Slot do hold[h].valid & hold[h].promoted end) then
    view.promote := false;
    view.valid := false;
  end;
end;

procedure DecideOffer(var view: ChannelState; known_left: Tally; h: Slot);
var place: Place;
begin
  if hold[h].valid & !divert.valid then
    if !view.valid then
      Free(h);
    elsif view.promote then
      -- the first offer with messages whose check passed is granted as the first packet,
      -- once no promoted shadow has its check open
      if hold[h].good & !Beat(hold[h].ref.packet) & !view.winner_valid
         & view.admitted = known_left
         & !(exists g: Slot do hold[g].valid & hold[g].promoted & !hold[g].good end) then
        AdmitFirst(view, hold[h].ref, hold[h].from, false, true);
        Free(h);
      end;
    elsif !hold[h].shadow then
      place := Locate(hold[h].from, hold[h].ref.packet, view.expected);
      if Beat(hold[h].ref.packet) then
        if place != AHEAD then Free(h); end;
      elsif place = BEHIND then
        if view.winner_valid & Overlaps(hold[h].from, hold[h].ref.packet, view.restart, view.finish) then
          hold[h].shadow := true;
        else
          Free(h);
        end;
      elsif place != AHEAD & !view.winner_valid & view.admitted = known_left then
        Admit(view, hold[h].ref, !hold[h].good, true);
        Free(h);
      end;
    end;
  end;
end;

procedure DecideRelease(var view: ChannelState);
var best: 0..8;
begin
  if view.valid & !view.promote & !view.winner_valid & !LaneBusy()
     & !(exists h: Slot do hold[h].valid & !hold[h].shadow
           & (Locate(hold[h].from, hold[h].ref.packet, view.expected) = AT
              | Locate(hold[h].from, hold[h].ref.packet, view.expected) = STRADDLE) end)
     & (exists h: Slot do hold[h].valid & !hold[h].shadow & hold[h].good
           & Locate(hold[h].from, hold[h].ref.packet, view.expected) = AHEAD end) then
    best := 8;
    for h: Slot do
      if hold[h].valid then
        if !hold[h].shadow & Locate(hold[h].from, hold[h].ref.packet, view.expected) = AHEAD then
          if Offset(hold[h].from, view.expected) < best then
            best := Offset(hold[h].from, view.expected);
          end;
        end;
      end;
    end;
    view.expected := (view.expected + best) % 8;
    view.gap_next := true;
  end;
end;

-- The write slot takes a diversion in a cycle with nothing of the channel in the decide
-- stage. E goes back to where the lane stopped.
procedure DivertWrite(var view: ChannelState);
begin
  view.expected := divert.value;
  view.gap_next := divert.gap;
  if view.winner_valid & SameRef(view.winner, divert.ref) then
    view.finish := divert.value;
  end;
  undefine divert;
  divert.valid := false;
end;

-- START

-- Feed 0 is three data packets. Feed 1 is two data packets and a heartbeat on line A, and
-- the message unit may divert. Feed 2 is three data packets on a channel without state.
-- Feeds 1 and 2 keep every packet to one message, so the run stays within five minutes.
ruleset middle: 1..2; feed: 0..2 do
  startstate "feed"
  begin
    assume feed = 0 | middle = 1;
    diverts := feed = 1;
    size[0] := 1;
    size[1] := middle;
    if feed = 1 then size[2] := 0; else size[2] := 1; end;
    for l: Line do
      position[l] := 0;
      busy[l] := false;
      for p: Packet do bad[l][p] := false; end;
    end;
    undefine table;
    table.valid := feed != 2;
    table.promote := false;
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
    undefine divert;
    divert.valid := false;
    for h: Slot do
      undefine hold[h];
      hold[h].valid := false;
    end;
    undefine output;
    output.valid := false;
    sink_started := feed != 2;
    sink_expected := START;
    sink_tail_valid := false;
    undefine sink_tail;
    undefine sink_tail_expected;
    undefine sink_tail_started;
  end;
end;

-- CLOCK
-- Inputs per line: 0 none, 1 good header, 2 bad header, 3 drop, 4 check.
-- The candidate port takes a hold offer (0 to NUM_SLOTS-1) or a range
-- release (NUM_SLOTS) only in a cycle with no line event.
-- The message unit sends its packet whole (drain 1), or diverts it after
-- no messages (line lanes only), and the whole packet goes to hold.

ruleset input_a: 0..4; input_b: 0..4; drain: 0..2; candidate: 0..NUM_SLOTS+1; write: boolean do
  rule "clock"
    (input_a = 0 | (input_a <= 3 & LineFree(0)) | (input_a = 4 & busy[0]))
    & (input_b = 0 | (input_b <= 3 & LineFree(1)) | (input_b = 4 & busy[1]))
    & (drain = 0 | output.valid)
    & (drain <= 1 | (diverts & !output.released & !output.cancel & !divert.valid
                     & drain - 2 < output.count))
    & (candidate = NUM_SLOTS + 1 | (input_a = 0 & input_b = 0))
    & (candidate >= NUM_SLOTS | Offerable(candidate))
    & (candidate != NUM_SLOTS | Releasable())
    & (!write | (divert.valid & Empty()))
    & !(input_a = 0 & input_b = 0 & drain = 0 & candidate = NUM_SLOTS + 1 & !write & Empty())
  ==>
  var view: ChannelState; wrote: boolean; old: ChannelState; known_left: Tally; old_left: Tally;
      stopped: Seq; open: boolean;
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
    if write then
      DivertWrite(view);
    end;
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

    -- message unit, one packet or cancel record leaves, or the packet is diverted
    old_left := left;
    -- a packet whose check failed in this cycle is not diverted any more
    if drain = 1 | (drain >= 2 & output.cancel) then
      if output.count > 0 then
        SinkMessages(output.ref, output.first, output.count, output.gap, output.session);
      end;
      if output.cancel then SinkCancel(output.ref); end;
      undefine output;
      output.valid := false;
      left := (left + 1) % 8;
    elsif drain >= 2 then
      SinkMessages(output.ref, output.first, drain - 2, output.gap, output.session);
      stopped := (output.first + drain - 2) % 8;
      open := table.winner_valid & SameRef(table.winner, output.ref);
      Park(output.ref, stopped, !open, false);
      divert.valid := true;
      divert.ref := output.ref;
      divert.value := stopped;
      divert.gap := drain = 2 & output.gap;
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
  Idle() -> ((!table.valid | sink_expected = table.expected | table.gap_next)
             & sink_started = table.valid & !table.promote
             & (!sink_tail_valid | !bad[sink_tail.line][sink_tail.packet]));
