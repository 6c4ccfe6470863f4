Ordering protocol models
========================

The ordering, duplicate and late frame check rules of hfh_arb, hfh_hold and
hfh_gap are checked with two Murphi models before their RTL is written. Both
models work on one channel, two lines (A and B) and a 3-bit sequence space
compared as serial numbers modulo 8. ``make model`` translates each model with
rumur, compiles the verifier with ``cc -O2 -mcx16`` and runs it with a limit of
five minutes per model. The target is not part of CI.

The message model (``model/ordering.m``) checks the protocol as a sequence of
atomic events. The pipeline model (``model/arb_pipe.m``) checks the arbiter's
two-stage decision pipeline cycle by cycle. The rules we had to decide while
writing them are collected in `Ordering rules`_ and should be copied into the
interface specification.

Message model
-------------

The venue feed has three packets of one or two messages. Session 0 starts at
sequence 6, so every run wraps. Session 1 starts at sequence 2 and begins at
packet 1, at packet 2 or not at all. Each session spans at most four messages
(half the sequence space), and every feed that meets this is a start state (20
feeds).

Each line sends every packet once, in feed order, and may drop it. The header
of a copy reaches the arbiter first, its frame check later, and the line's next
header after that check. The two lines interleave freely, so either line can
lead. A copy is good, bad with intact fields, or bad with one corrupted field:
sequence (one behind or up to three ahead), message count (any other value from
1 to 3) or session (any other of three values). At most one copy per run is
corrupted. A corrupted copy always fails its frame check.

The model contains:

* the arbiter: E, current and previous session, the draining flag, the pending
  winner (d, s + c, line, the gap and session flags it carried), and the gap
  and session flags for the next message;
* hold: four entries for the channel, each with its copy, the header fields as
  read, check state (open or good) and kind (held or shadow);
* hfh_gap: the ranges are the holes between E and the held packets of the
  current session, as defined in `Ordering rules`_. The skew timer, the
  request and the release are one nondeterministic event, which may release the
  head range once it is real;
* hfh_msg: the packet of the channel inside the message unit, sent one message
  per event, with the cancel record behind it;
* the sink, which checks the stream and applies cancel records.

Properties checked:

* order: each message carries the next sequence of the sink's session, a gap
  flag only ahead of it, and a session flag only for a new session. Nothing is
  delivered twice outside a cancelled range;
* data: a message from a good copy carries that packet's session and one of
  its sequence numbers, and no message of a bad copy survives without a cancel
  (checked when the next packet starts and when the channel drains);
* ownership: every copy is on the wire, in hfh_msg, in hold or free, exactly
  one at a time, and at most one hold entry names it. Open checks in hold and
  the pending winner belong to the packet on their line's wire;
* deadlock: every state has an enabled rule except the drained state (both
  lines finished, hold empty, nothing in hfh_msg, no winner, no switch in
  progress). In the drained state the sink's position and session equal E and
  the current session. This is rumur's ``stuck`` detection. It implies that
  the channel always drains because the model has no cycle: every rule
  advances a line, frees or moves a hold entry, sends output or moves E
  forward, and E moves back only on a frame check.

Left out of the message model:

* the radio line, hfh_fix and the recovery line, so a range closes only by a
  line copy or by release, and a request has no reply;
* the fifth-range rule, because three held positions open at most two ranges;
* a channel reset (R4), other channels, output backpressure timing and the
  diversion of a partial packet to hold when a lane buffer is full;
* a measure of hold occupancy. Hold has four entries and drops a new packet
  when full, but we did not check whether any run fills it;
* two corrupted copies in one run, and sequence corruption more than one
  behind or three ahead;
* the liveness property itself. An earlier version of the model with seven
  corrupted sequence values and a rumur ``liveness`` property on the drained
  state passed (7,773,196 states, 300 s). The run in ``make model`` relies on
  the acyclic argument above.

Pipeline model
--------------

The decision pipeline has two stages. The read stage registers the channel's
state and the events of the cycle. The decide stage decides them in fixed
order (line A, line B, then the free-cycle candidate) and writes the table at
the end of the cycle. Each decision sees the result of the one before it in
the same cycle. The table holds E, the pending winner (line, d, s + c and the
gap flag it carried), the gap flag for the next message and a count of packets
admitted to hfh_msg. hfh_msg keeps its own count of packets that have left,
and the packets of the channel inside hfh_msg are the difference.

Each cycle chooses, for each line, nothing, a good header, a bad header, a
dropped packet or the frame check of its last header. A check may arrive in the
cycle after its header, while the header is still being decided. The candidate
port carries a hold offer or a range release only in a cycle with no line
event. hfh_msg may send its packet and cancel record in any cycle.

Because the decide stage reads a state registered one cycle earlier, it must
see every write of the previous cycle. The model carries the bypass explicitly
(``FORWARD``) and asserts that the decide stage never works on a stale value.
The departure count from hfh_msg is used as read one cycle late without a
bypass, and the model checks that this can only make the count read high.

The model starts from one of three feeds, all at sequence 6, with hold keeping
two entries:

* Feed 0 is three data packets, the middle one of one or two messages, on a
  channel in its session.
* Feed 1 is two data packets of one message and a heartbeat that line A sends
  after them, whose s is the end of the feed. The heartbeat is held as a packet
  without messages, so the span it skips is a range that copies fill or a
  release closes, and its offer is discarded once E has reached its s. hfh_msg
  may divert the packet it holds from a line lane before its first message. The
  rest goes to hold, and the diversion's E write waits for a cycle with nothing
  in the decide stage. Until then the channel counts as busy for direct
  decisions, offers and releases.
* Feed 2 is three data packets of one message on a channel without state. The
  first packet goes direct with d = s and takes shadows. Its bad check with a
  shadow starts a promotion, and without one returns the channel to no state. A
  first packet that cannot go direct (a packet of the channel or its cancel
  record is in hfh_msg) is held and starts a promotion of its own, with E at its
  end. It is granted from hold as the first packet, and its failure returns the
  channel to no state.

The model checks order, duplicates and cancels at the sink as the message model
does, that at most one packet of the channel is inside hfh_msg, and that the
channel drains consistently. The sink also checks that a session starts at the
first message of a packet, without the gap flag, and that no message comes
before a session start.

Left out of the pipeline model: sessions, corrupted fields, other channels,
payload beats and the fixed delay that matches them. It does not check
progress, because a hold offer that changes nothing leaves a two-state cycle
that deadlock detection cannot see. Progress is covered by the message model.
To stay within five minutes, feed 1 diverts only before a packet's first
message and never a hold lane packet, feed 2 has no diversion (so the
promotion that a diversion of the first packet starts is not modeled), and
only feed 0 has a packet of two messages. Hold offers its entries in any order,
not lowest first, so a promotion may grant a higher shadow first and the sink's
order check then covers the lower one. On a channel without state the sink
takes a session start at any packet, so the model does not check that a good copy
of a failed first packet is delivered rather than skipped by a later start. The
held first packet is checked for order, duplicates and a consistent drain only.
The message model has no heartbeats,
diversions or resets, so these rules are checked in the pipeline model only.

Results
-------

Both models pass. The runs used rumur 2025.02.02 on an 8-thread host. The table gives
one run of ``make model`` on the current models, made at a load average of about 11
from other builds (23 minutes of processor time over 8 threads for both models, 7.6
minutes of wall time). Both fit the five-minute limit there, arb_pipe with 18 s to spare. An earlier run of arb_pipe at a load average of 25
to 28 took 879 s, so the limit is met only with most threads free.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Time (s)
   * - ordering
     - pass
     - 6,818,297
     - 22,267,642
     - 156
   * - arb_pipe
     - pass
     - 4,428,670
     - 27,846,303
     - 282

We also ran three probes that are not part of ``make model``:

* arb_pipe with ``FORWARD`` false fails within three cycles. A line's frame
  check is decided on the state read before its own header was admitted, so
  the winner record is lost and the count of packets in hfh_msg goes wrong.
* arb_pipe with an earlier heartbeat rule, in which a heartbeat beyond E moved E
  whenever nothing was held, failed in feed 1 (208,312 states, 34 s). B's copy
  of the first packet goes direct, A loses the next one and sends the heartbeat
  while B's lane still holds the packet, so the heartbeat moves E. The lane then
  diverts the packet before its first message, and the diversion's E write moves
  E back under the heartbeat. The current rule holds every heartbeat beyond E,
  so no heartbeat moves E.
* ordering with the session switched as soon as a copy of an unseen session
  arrives (and kept after its bad check) fails at once. A copy of session 0
  whose session field reads 2 moves the channel to session 2, and the real
  session 1 then looks like a third session.

Counterexamples and directed tests
----------------------------------

The models found two faults in our first reading of the plan. Both are fixed
in the models and in the rules below. Each one, and each case from the second
review of the plan, becomes a top-level directed test. Sequence numbers are
written as venue values, ``[s, s+c)`` is a packet, and "hdr" and "fcs" are the
header decision and the frame check of a copy.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Test
     - Stimulus
     - Expected output
   * - CE1, held copy dropped under a pending winner (message model)
     - Channel in session 7. A: S8 [1,2) hdr, fcs good (session switch, E = 1,
       the copy waits in hold). B: S8 [1,2) hdr in the cycles before hold's
       grant, fcs bad. Sweep B's header across the window around A's check.
     - Message 1 from B with the session flag, then a cancel from 1, then
       message 1 from A's held copy with the session flag. Before the fix A's
       copy was dropped as a duplicate, message 1 was lost and the session flag
       never came again.
   * - CE1 variant, same fault after a release
     - E = 100. Both lines lose [100,101). A: [101,102) hdr, fcs good (held).
       The range [100,101) is released. B: [101,102) hdr before hold's grant,
       fcs bad.
     - 101 from B with the gap flag, cancel from 101, 101 from A with the gap
       flag. No second gap at 101.
   * - CE2, gap flag lost with a cancelled winner (pipeline model)
     - E = 100. Both lines lose [100,101). A: [101,102) hdr, fcs bad. B loses
       [101,102). B: [102,103) hdr, fcs good (held). Skew window and timeout
       expire, range [100,102) released. A: [102,103) hdr, fcs bad.
     - 102 from A with the gap flag, cancel from 102, then 102 from B with the
       gap flag. Before the fix B's copy came without the flag.
   * - CE3, check decided on a stale state (pipeline model, bypass off)
     - A: [100,101) minimum-size frame with a bad frame check, the check
       reaching the arbiter in the cycle after the header decision. B:
       [100,101) good, later.
     - 100 from A, cancel from 100, 100 from B. Repeat with A and B headers of
       the same channel completing in the same cycle and in adjacent cycles.
   * - Review case 1, corrupted session
     - Channel in session 7, E = 1000. A: [1000,1001) hdr with the session
       field reading 5, fcs bad. B: [1000,1001) session 7 hdr, fcs good. Then
       [1001,1002) on both lines.
     - 1000 and 1001 once each, no session or gap flag, session 7 kept, the
       previous session unchanged.
   * - Review case 2, corrupted count
     - E = 100. A: [100,110) hdr with the count reading 32,778, fcs bad. B
       loses [100,110). Then [110,120) good on both lines.
     - A's messages, then a cancel from 100 that retracts what A's lane sent.
       The range [100,110) opens when [110,120) arrives and is real after its
       good check. If it is released, 110 carries the gap flag. No range ends
       at 32,878, and later traffic is delivered.
   * - Review case 3, withdrawn range
     - E = 100. [100,110) lost on both lines. A: [110,120) hdr, B: [110,120)
       hdr (both held), A: fcs bad, B: fcs good.
     - The range [100,110) stays open after A's failure and becomes real with
       B's check. After the release, 110 to 119 once with the gap flag on 110.
       The channel does not stall.
   * - CE4, heartbeat undone by a diversion (pipeline model, earlier heartbeat rule)
     - E = 100. B: [100,101) hdr, fcs good (direct on lane B). Both lines lose
       [101,102). A: heartbeat with s = 102 while lane B still holds
       [100,101), then lane B diverts [100,101) before its first message.
     - The heartbeat is held with count 0. 100 from hold without a flag, then
       the range [101,102) is real and, once released, the heartbeat's offer is
       discarded. Before the fix the heartbeat moved E to 102 and the
       diversion's E write moved it back to 100.
   * - Reset case, shadow of a failed first packet (pipeline model, feed 2)
     - Channel without state. A: [100,101) hdr (first packet, direct). B:
       [100,101) hdr, fcs good (shadow). A: fcs bad.
     - 100 from A with the session flag, a cancel from 100, then 100 from B's
       copy through hold with the session flag and without the gap flag.

Ordering rules
--------------

These rules are proposed for the interface specification. The message model
and the pipeline model pass with them.

Serial compare and decisions

* Sequences compare as serial numbers at the profile's width. A distance of
  exactly half the space compares as behind.
* A packet [s, s+c) of the current session goes direct when s <= E < s + c,
  the channel has no pending winner, no packet or cancel record of the channel
  is inside hfh_msg, and no session switch is draining. E becomes s + c and the
  leading E - s messages are skipped.
* A packet with s + c <= E that overlaps the pending winner's [d, s+c) is kept
  as its shadow. This applies both to a copy arriving on a line and to a held
  copy when hold offers it. Any other packet with s + c <= E is dropped.
* Every other packet of the current session is held.

Pending winner and cancel

* A packet admitted to hfh_msg with its frame check still open is the pending
  winner. A packet admitted from hold after its check passed is not.
* The winner record keeps d (E before admission), s + c, the line, and the gap
  and session flags that its first message carried.
* A good check frees the shadows. A bad check appends a cancel record behind
  the winner's messages, sets E to d, restores the gap and session flags, and
  turns every shadow whose check is open or good into a held packet. Held
  packets are offered lowest sequence first, so the oldest promoted copy is
  tried first and the others follow as duplicates or as replacements.
* A cancel record carries d and the number of messages that the lane sent for
  the winner. The receiver discards exactly those messages. The winner's
  s + c is never used, because its count may be corrupted.
* A frame check for a copy that was dropped is ignored.
* The first packet after a reset has d = s and takes shadows like any winner.
  Its bad check with a shadow leaves E where it is and starts a promotion: the
  former shadows are held, every other packet is held, and the first offer of a
  held packet whose check passed is delivered from its first message with the
  session flag. When the last promoted shadow fails, the channel has no state.
* A heartbeat or end-of-session packet beyond E is always held as a packet
  without messages. It never moves E by itself. The span it skips is a range
  like any other, and the held packet is discarded when it is offered at or
  behind E.
* A first packet after a reset that cannot go direct is held. It starts a
  promotion with E at its end, and its grant from hold is decided as the first
  packet, with the session flag.

Ranges

* The ranges of a channel are the holes between E and the held packets of the
  current session. A range ends at the first sequence of a held packet and
  starts at E or at the end of a held packet. A failed packet is freed at once,
  so its fields never bound a range.
* A range is tentative until any held packet beyond it passes its frame check,
  and then it is real. When a held packet fails, its span joins the ranges on
  either side. A range with no held packet beyond it is withdrawn.
* Only a real range is declared, requested or released. Only the head range
  (starting at E) is released, and not while the channel has a pending winner.
  A release sets E to the range end and flags the next message as a gap.
* Hold offers a packet only when no range lies before it.

Sessions

* A packet of the previous session is dropped and counted.
* A packet of a session seen neither as current nor as previous is held. The
  session state does not change until a held packet of that session passes its
  frame check. If it fails, it is freed and nothing else changes.
* On that good check the previous session becomes the current one's, the new
  session becomes current, the old ranges are released, and held packets of
  any other session with a passed check are freed. The old session's held
  packets drain in order. An old packet beyond E is released only when its
  check has passed and no lower old packet is held, and it carries the gap
  flag.
* While the old session drains, every packet of the new session is held.
* When no old packet is held, no winner is pending and hfh_msg holds nothing of
  the channel, E takes the first sequence of the lowest held new-session packet
  whose check has passed, once no held new-session packet below it still has
  an open check. Its first message carries the session flag.

Arbiter pipeline

* The decide stage sees every write of the previous cycle through a bypass: E,
  the pending winner record and the flags, whether written by a header, a
  frame check, a hold grant or a range release.
* Line events of one channel in the same cycle are decided A before B, and
  each sees the result of the one before it. Hold offers and range releases
  take cycles with no line event.
* A frame check may reach the decide stage in the cycle after its own header.
* The count of packets inside hfh_msg is the arbiter's admission count minus
  hfh_msg's departure count. The departure count may be read one cycle late,
  because that only holds a packet that could have gone direct.

Open points
-----------

* A new session can lose its leading messages without a flag. If the first
  line loses the first packet of the new session and the other line lags, the
  switch happens on a later packet and the late copy is dropped as behind E.
* The switch releases the old session's open ranges at once, even when the
  lagging line would still fill them.
* A direct packet waits for the previous packet of the channel to leave
  hfh_msg, even on the same lane, where order is already kept. Under output
  backpressure this moves packets through hold. Allowing same-lane admission
  is safe for order but is not modeled.
