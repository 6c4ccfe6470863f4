Sequence arbiter (hfh_arb)
==========================

The arbiter decides every header record of the four lines against its channel's
sequence state and sends one decision per header to the lane of the header's line. It
also resolves frame checks against the pending winners, sends the check results to the
lanes and to hfh_hold, answers the offers and range releases of hfh_hold, and runs
channel resets. The decision latency is 2 cycles for every line, and up to four headers
and four frame checks are taken in every cycle.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_arb``
     - The instances below and their connections, no logic of its own.
   * - ``hfh_arb_stage1``
     - Slot 0 sharing, stage 1 registers, frame-check match, record handles and the
       admission queue pushes.
   * - ``hfh_arb_fields``
     - Stage 0 profile lookup, sequence mask, s + c, own-check detection, session compares
       between the cycle's headers, and the recovery-line filter bit.
   * - ``hfh_arb_forward``
     - Stage 0 serial compares and channel compares, registered, and the pick of each
       header's E from them at the start of stage 1.
   * - ``hfh_arb_cmp``
     - One serial-number compare of a candidate E against a header's s and s + c.
   * - ``hfh_arb_decide``
     - Stage 1 base state of each header's channel, and the four headers in line order.
   * - ``hfh_arb_decide_hdr``
     - The decision of one header on the state left by the earlier headers of its channel.
   * - ``hfh_arb_state``
     - Channel reset, lane-done counts, stage 0 E and restore reads, status, session and
       E reads, wake-ups, and the instances below.
   * - ``hfh_arb_wb``
     - Header write stage: the stage 1 writes to the channel state, applied one cycle
       later, the session compares that depend on them, the stage 1 reads and the phase
       read for a lost-shadow report.
   * - ``hfh_arb_table``
     - Channel state registers and their next state (diversions, frame checks,
       new-session checks, lane counts, channel clear).
   * - ``hfh_arb_rec``
     - Pending-winner records, one per line.
   * - ``hfh_arb_out``
     - Stage 2 decision, grant, check result and counter event registers, and the
       rebuilt-packet outputs.
   * - ``hfh_arb_res``
     - Ready handles, the kept packets whose check is open, ``arb_res``, new-session
       checks, shadow counts and the shadow mark of every handle.
   * - ``hfh_arb_admit``
     - Admission queues of the lanes, diversions and follows, and the write slot that
       applies them.
   * - ``hfh_arb_epoch``
     - Diversion epoch per channel, read for the stage 1 headers.

State
-----

Every channel keeps its state in flops:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - The channel has state. Cleared by any reset and by a failed first packet.
   * - E
     - 64
     - Next expected sequence, within the profile's width.
   * - session slots
     - 3 x 80
     - Current, previous, and a new session waiting for its first good check.
   * - current, previous
     - 2 + 2 + 1
     - Slot numbers of the current and previous session, and whether a previous one exists.
   * - phase, waiting slot
     - 3 + 2
     - Step of a session switch (normal, waiting, draining), a promotion bit above it
       (see `Promotion`_), and the slot of the waiting session.
   * - gap pending
     - 1
     - E moved without a delivery (a range release), so the next delivered message
       carries the gap flag.
   * - start pending
     - 1
     - A first packet after a reset was diverted at its first message while a switch
       waited or drained, so the next delivered message carries the session flag
       instead of the gap flag.
   * - packets in lanes
     - 8
     - Direct decisions and grants (lanes 0 to 5) minus ``msg_done`` events.
   * - lane
     - 3
     - Lane of the channel's last direct packet.

A waiting session is written into the free slot, and the switch only moves the current
and previous pointers, so no session value is copied.

Pending winners are kept per line, not per channel. A line has at most one packet whose
frame check is open, because the receiver sends a packet's frame check before or with the
next header of that line. The record holds the channel, the tag, the store handle, d,
s + c, the restore value of E, the timestamp and the saved gap-pending and start-pending bits,
and whether
the packet is direct on the line's lane, released from hold, or the channel's first
packet. A channel has a pending winner when a record names it. A frame check is matched
by its line and tag. A packet released from hold with its check open takes the record of
the line it came on.

Every kept packet (any action but ``DISCARD``) of a line whose check is open also has a
kept record in ``hfh_arb_res``: tag, handle, channel, whether it is a new-session packet
or a shadow, and for a shadow its winner's line and handle. Its check is sent on
``arb_res`` by handle.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - 0
     - t
     - Slot 0 select, profile lookup, sequence mask, s + c, own-check detection, session
       compares between the cycle's headers, 64-bit serial compares, forwarding select.
   * - 1
     - t + 1
     - Frame checks, then headers in line order A, B, R, recovery. Records are written at
       the end of the cycle, the channel state one cycle later.
   * - 2
     - t + 2
     - Decisions, grants, check results and counter events leave registered.

Stage 0 compares each header's s and s + c with every value its E can have by the time
it is decided: the stored E, the restore value of the channel's pending winner, the ends of
the four headers in stage 1, and the ends of the earlier headers of its own cycle. Each
compare reduces its operands with carry-save adders to one sum, whose carries are formed
by a Kogge-Stone network, and takes the sign at bit 8w - 1 of the difference. This is the
same as shifting both operands so the width's top bit sits at bit 63.

Every stage 0 compare result is registered, together with the channel compares between
the stage 0 headers and the headers then in stage 1. At the start of stage 1 the E of
each header's channel is picked from them with the registered decisions of the cycle
before, so the late stage 1 decisions only reach flops. Stage 1 then selects among
precomputed results: the forwarded E, the restore value (a bad check of this cycle), or
the end of an earlier header of the same cycle. The overlap of a copy with the pending
winner needs no compare of its own, because the winner's d is the E its header was
decided on, so the compare that picked that E is reused.

A first packet after a reset is the exception, because its d is its own s. Stage 0
therefore also compares each header's s + c with the s of the four headers in stage 1 and
with the s of the earlier headers of its own cycle, and registers only these end
compares. A copy decided in the first packet's cycle takes the compare with the s of that
earlier header. A copy decided in the next cycle takes the compare with the s of the
stage 1 header that wrote the record, picked like the restore compare. From the cycle
after that the record is stored, and its restore value, which is s, is an ordinary
stage 0 candidate. The overlap is then exact in every cycle.

Stage 1 decides the headers in line order. A header starts from the state left by the
last earlier header of its channel, or from the stored state with the frame checks and
new-session checks of the cycle applied. The channel compares between the headers of a
cycle are made in stage 0, so this select is early and a link of the chain is one
decision and one select.

The header writes of stage 1 (E, gap pending, valid, session slots, pointers and phase,
lane and lane count) are registered with their channels and applied to the 64 channels
one cycle later from registered one-hot enables, in line order. Every read of the channel
state (the stage 0 E read, the stage 1 reads, ``arb_exp_value``, status, the session read
and the channel reset's drain check) sees the state with these writes applied, and the
frame checks, new-session checks and diversions of a cycle are applied after them, so
nothing seen at the ports changes. A header's session is compared with its channel's
three slots in stage 0, and with the sessions of the headers then in stage 1, whose slot
writes the stage 0 read cannot see yet. Stage 1 takes the compare of the last writer of
each slot.

The reads are arranged so that no late select drives a 64-entry mux:

* Stage 1 reads the stored fields (valid, gap pending, pointers, phase and lane) through a
  one-hot channel select registered in stage 0. Every bit is the OR reduction of its
  column over the channels, written as a reduction so that it maps to a tree, because
  ``hfh_arb_wb`` is mapped without ABC's restructuring. The header writes still in the
  write registers are applied after the read, through channel matches between the stage
  0 headers and the stage 1 headers, also registered in stage 0. The result equals the
  read of the state with the writes applied.
* The lane count is not read as a number. Each channel compares its count with 0 and with
  255 - u for u = 0 to 4 before the select, and stage 1 reads these flags. The number u of
  direct writes of the cycle before then picks busy (the count plus u is not 0 modulo 256)
  and full (the count plus u is 255), with no adder after the read.
* Slot 0 is given to a rebuilt header or a hold candidate late in the cycle, after
  ``quiesce``. Line 0 therefore reads E and the restore value for the channels of its
  line header, of the rebuilt header and of the hold candidate, and the slot 0 takes
  (``fix_hdr_ready``, ``hold_cand_ready``) pick one of the three after the reads.

Latency and timing seen at the ports
------------------------------------

.. list-table::
   :header-rows: 1

   * - Event in cycle t
     - Effect
   * - ``rx_hdr_valid``
     - ``arb_dec_valid`` on the line's lane in cycle t + 2.
   * - ``rx_fc_valid``, header already decided
     - ``arb_chk_valid`` (direct packet) and ``arb_res_valid`` (kept packet) in cycle t + 2.
   * - ``rx_fc_valid`` with its own header in the same cycle
     - ``arb_chk_valid`` and ``arb_res_valid`` in cycle t + 3, one cycle after the
       decision.
   * - ``hold_cand_valid`` and ``hold_cand_ready``
     - ``arb_grant_valid`` in cycle t + 2.
   * - ``fix_hdr_valid`` and ``fix_hdr_ready``
     - ``fix_dec_valid`` in t + 2, ``fix_chk_valid`` (direct) and ``arb_res_valid[4]``
       (kept) in t + 3.
   * - ``msg_done_valid``
     - Seen by headers of cycle t and later.
   * - ``msg_admit_valid`` with ``msg_admit_divert``
     - E written at the end of cycle t + 2 at the earliest (see `Diversions`_).
   * - ``hold_exp_channel``
     - ``arb_exp_value`` in t + 1, the E before the writes of cycle t.
   * - ``hold_shadow_lost_valid``
     - Applied in stage 1 of cycle t + 1, before that cycle's frame checks. ``arb_wake``
       of the channel in t + 2 when it names a promoted shadow.
   * - E, a record or a lane count written at the end of cycle t
     - ``arb_wake`` of the channel in t + 1. A channel reset also raises it together
       with ``arb_chan_clear_valid``, whether or not anything changed.
   * - ``chan_rst_valid``
     - Headers of cycle t and later are dropped. ``chan_rst_busy`` is high from t + 1.
   * - ``stat_channel``
     - ``stat_expect`` and ``stat_state`` in cycle t + 1, showing the state written by
       headers up to cycle t - 2.
   * - ``clear``
     - Headers, candidates, checks and lost-shadow reports of cycles t - 1 and t are
       lost with every state.

A channel reset completes in the first cycle in which its channel has no record, no kept
packet with an open check and no packet in the lanes, judged on the state before that
cycle's writes. The state is cleared at the end of that cycle, ``arb_chan_clear_valid``
pulses in the next cycle and ``chan_rst_busy`` falls with it. Headers of that next cycle
see the cleared channel. Every ``arb_res`` of the channel therefore leaves before
``arb_chan_clear_valid``.

Decisions
---------

The rules are those of the interface specification ("Ordering and delivery" and
"Ordering with the hold store"). A data packet of the current session is decided as
follows, after the session rules below.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - s + c <= E, overlaps the pending winner's [d, s + c) (a packet direct, released
       from hold, or the first packet after a reset)
     - ``SHADOW``, with the winner's handle on ``arb_dec_winner``.
   * - s + c <= E otherwise
     - ``DISCARD``, ``DUPLICATE``.
   * - s <= E < s + c, no winner, no packet of the channel in another lane, fewer than
       255 packets of the channel in the lanes
     - ``DIRECT`` on the line's lane, skip E - s, d = E, E becomes s + c. The first
       message carries the session flag when start is pending (see `Diversions`_), and
       the gap flag when gap is pending and start is not.
   * - any other
     - ``HOLD``, sequence s, skip 0.

Every action but ``DISCARD`` needs the source's ready handle (``hold_hdl_valid`` high in
the decision's stage 1 cycle, and no kept decision of that source leaving stage 2 in that
cycle) and, for a line, no kept packet of the line with its check still open. Without
them the packet is discarded and counted ``HOLD_DROP``. The handle is registered with the
decision and equals ``hold_hdl_handle`` of the decision cycle, because hold changes a
ready handle only after a take.

We decided the following cases that the interface specification leaves open.

* A frame check that arrives with its own header is applied right after that header and
  before the next line's header. The lane gets the result one cycle after the decision.
* Frame checks are applied before the headers of their cycle. A copy decided in the
  cycle its winner's check is applied sees no pending winner, so a ``SHADOW`` decision
  always leaves before its winner's ``arb_res``.
* A copy that overlaps [s, s + c) of a pending first packet is its ``SHADOW`` like the
  copy of any other data winner, and a copy wholly below s is a ``DUPLICATE``, in the
  cycle of the first packet's decision as in any later one. A bad check of the first
  packet with shadows starts a promotion (see `Promotion`_) instead of returning the
  channel to no state. The checker asserts for every line ``SHADOW`` decision that its
  s + c lies after d of its channel's pending record (``a_shadow_after_d``).
* A heartbeat or end-of-session packet of the current session whose s is beyond E is
  always held with count 0 (sequence s, skip 0), whatever hold keeps and whatever is in
  the lanes. It never moves E and never takes a record. The span [E, s) is then a range
  of hold like any other, and the held packet is answered ``DISCARD`` when hold offers it
  at or behind E. Without a ready handle it changes nothing. On a channel without state,
  in another session, while a switch drains, during a promotion, or with s at or behind
  E, it changes nothing either.
* A header whose line still has an open record or kept packet (the receiver broke its
  order) is discarded and counted as ``HOLD_DROP``.
* The first packet after a reset records d = s and is direct when nothing is in the way.
  A bad check without shadows returns the channel to no state, its session phase
  included, so the next packet is again a first packet with the session flag. If it
  cannot go direct (a pending winner, a packet of the channel in another lane, its
  cancel record included, no free record on its line, or the lane count at its limit),
  it is held and starts a promotion (see `Promotion`_). Only without a ready handle is
  it discarded as ``HOLD_DROP``.
* Every direct decision needs no pending winner, no packet of the channel in another
  lane, fewer than 255 packets of the channel in the lanes and a free record on its line.
  The lane count is read in stage 1 and never wraps.
* ``SESSION`` counts a header of a new session held while no switch is in progress,
  including one whose own check fails with it and waits that are dropped later. The first
  packet after a reset is not a switch. Headers of a resetting channel count ``CHAN_RESET_DROP`` only for data,
  heartbeat and end-of-session kinds, and headers during ``quiesce`` count nothing.
* ``DUPLICATE`` also counts every shadow once, in the cycle the later of its winner's good
  check and its own good check is applied. A shadow whose winner or own check fails is
  never counted. A ``DISCARD`` grant of an offer with messages counts too. The per-cycle
  field saturates at 7.
* A sequence width outside 1 to 8 bytes is taken as 8 bytes.

Sessions
--------

A session switch runs in the three steps of the microarchitecture ("Sessions and held
channels"). We keep the step in the channel's phase.

* Normal. A data header of a session that is neither current nor previous is held with
  the new-session flag (``arb_dec_flags[1]``), its session is written into the free slot
  and the phase becomes waiting. With its own check good in the same cycle, or for a
  rebuilt packet, the switch is made at once.
* Waiting. Headers of the waiting session are held with the flag. A header of a third
  session is dropped and counted ``OLD_SESSION``. The first good check of a new-session
  packet (a kept packet's check in stage 1, or its own check with its header) makes the
  waiting session current and the old one previous, and the phase becomes draining. When
  the check of the last open new-session packet fails, the phase returns to normal.
* Draining. E still counts the old session. Headers of the new (current) session are
  held with the flag. Old-session headers, and headers of any other session, are dropped
  and counted ``OLD_SESSION`` until the start grant, because no slot is free. Hold's
  offers and releases are decided against E as usual. An offer with
  ``hold_cand_start`` is granted ``DIRECT`` when no winner is pending and no packet of the
  channel is in any lane, with sequence ``hold_cand_seq``, skip ``hold_cand_index`` and
  the session flag, and E becomes ``hold_cand_seq + hold_cand_count``. The phase returns
  to normal. Otherwise it is answered ``HOLD``, and ``DISCARD`` when no switch drains. While the phase is draining, ``sess_rd_session``
  returns the previous (old) session, so a request for an old-session range carries the
  session of that range.

Promotion
---------

A promotion makes a held packet of the channel the first packet after a reset. It starts
in three cases:

* A bad check of the first packet after a reset while it has a shadow: a shadow of its
  record whose check passed, or a kept shadow whose check is open and does not fail in
  the same cycle, and in both cases not reported lost (see `Lost shadows`_). The shadows become held packets in hold (``arb_res`` bad of the
  winner's handle, as for any winner).
* A leading diversion of the first packet after a reset at its first message
  (``msg_admit_index`` equal to its skip), applied while the phase is normal. E is
  written to s as for any diversion.
* A data header of a channel without state that cannot go direct and has a ready
  handle. It is decided ``HOLD``, sequence s, skip 0, without the new-session flag. The
  header writes the channel's state as a first packet does (valid, its session in slot
  0, E = s + c) with the phase promotion, so the packet lies behind E and hold offers it
  with no range before it. Its kept record is marked promoted, and tentative while its
  check is open, so its failure returns the channel to no state. The decision carries
  ``arb_dec_first``, so hold reports the packet on ``hold_shadow_lost_*`` when the store
  cannot keep it, which also returns the channel to no state (see `Lost shadows`_).

The channel keeps its state and its session slots, the promotion bit is set and gap
pending is cleared. A switch that waits or drains keeps its step. A bad check does not
restore E, so every shadow lies at or behind E and hold offers it with no range before
it. During a promotion:

.. list-table::
   :header-rows: 1

   * - Header or candidate
     - Answer
   * - Offer with messages and ``hold_cand_good`` 1, no winner pending, no packet of the
       channel in any lane, no promoted shadow with its check open, and not a stale offer
       (below)
     - ``DIRECT`` on the hold lane: grant sequence ``hold_cand_seq``, skip
       ``hold_cand_index``, flags {recovered, 1, 0}. E becomes ``hold_cand_seq +
       hold_cand_count`` and the promotion bit is cleared. No record is taken.
   * - Any other offer, and any range release
     - ``HOLD``. An offer with ``hold_cand_start`` is answered ``HOLD`` while a switch
       drains and ``DISCARD`` otherwise.
   * - Data header (line or rebuilt) of the current session, no switch draining
     - ``HOLD``, sequence s, skip 0, or ``DISCARD`` and ``HOLD_DROP`` without a handle.
   * - Any other data header
     - As in `Sessions`_ for the switch step of the channel.
   * - Heartbeat or end-of-session packet
     - ``DISCARD``, no change.

A packet of another session is therefore decided as if the first packet had gone direct.
A new session is held with the new-session flag and its switch waits and drains under
the promotion, and the previous session and a third one are dropped as ``OLD_SESSION``.
The grant leaves the switch step as it is, so the granted packet is delivered first
with the session flag, and the start offer of the new session follows once its switch
has drained. Hold lists the new-session packets apart from its segments and offers none
of them while the promoted packet is held, because the channel is busy in hold until
then. A promotion that ends without a grant ends the switch with it.

Hold offers its lowest packet first, so the lowest promoted shadow is granted. A
promoted shadow whose check is still open holds the grant back until its check, because
it may be lower than the packet offered. When the check is good hold places the packet,
which offers the channel again. When it fails, ``arb_wake`` of the channel rises in the
next cycle.

At the bad check the promoted shadows are tentative, unless the winner has a good shadow
that is not tracked by handle (see `Lost shadows`_). Then none is tentative and the
promotion ends only with a grant. When the last tentative promoted shadow of a channel
fails its check or is reported lost, no shadow is left: the channel returns to no state
in the cycle this is applied, the next data packet from any line is again a first packet,
and the packets that hold still keeps for the channel are answered ``DISCARD`` when
offered. A promoted shadow whose check passes stays tentative in its line's entry. When
that entry is taken, and when the check of a held first packet passes, the tentative marks
of the channel are cleared.

A promoted shadow whose check passed is placed by hold a few cycles later. Hold withholds
every offer and range release of the channel from the cycle in which ``arb_res`` brings
that check, or the winner's bad check that starts the promotion, until the packet is
placed (``doc/hold.rst``), so the lowest packet is still offered first. The arbiter has
no sequence of an unplaced shadow, and a held packet of the channel may start below the
shadow, so it cannot rank the offers itself. An offer that hold made before it saw the
check can still reach the arbiter, though, and such a stale offer may lie above the
shadow. These offers of the channel are therefore answered ``HOLD`` during a promotion:

* an offer decided in the stage 1 cycle of a promoted shadow's good check, or of a bad
  check that starts a promotion;
* an offer decided in the next cycle;
* the candidate that waits on the port (``hold_cand_valid`` high) in that next cycle,
  whenever it is transferred.

Hold places the shadow after that and offers the channel again, with the shadow first.

A channel reset and ``clear`` end a promotion like any other state.

Lost shadows
~~~~~~~~~~~~

Hold reports on ``hold_shadow_lost_valid`` a shadow that it could not keep, for example
because the store had no free page, with its handle and channel. The report is registered
on entry and applied in stage 1 of the next cycle. On entry its handle is compared with
the handles that the kept packets and the entries hold in that next cycle, and only the
matches are registered, so the lookup in stage 1 has no handle compare. Within a stage 1
cycle the report comes first, before the frame checks and then the headers and candidate
in slot order. The arbiter looks the handle up among the kept packets whose check is open
and that are shadows, promoted shadows or a held first packet, and among the good-shadow
entries:

* Every source (lines A, B, R and recovery, and slot 0 for a rebuilt packet or an offer)
  has one entry. It takes the handle of a shadow of that source whose check passed while
  its winner was pending: a kept shadow whose check is applied, a line shadow decided
  with its own good check, a rebuilt shadow, or an offer answered ``SHADOW`` with
  ``hold_cand_good`` 1. An entry that is taken at the start of the cycle is not
  overwritten, and such a shadow is untracked.
* The entry is freed when its winner's check is applied, except when that check starts a
  promotion and the winner has no untracked good shadow. It then becomes a promoted entry
  of the channel, as does a promoted shadow whose check passes during the promotion when
  its line's entry is free.
* A promoted entry is freed when it is reported lost, when the tentative marks of its
  channel are cleared, and at the end of the first cycle in which its channel's phase,
  with the header writes of the cycle before applied, is not promotion. ``clear`` frees
  every entry.

A matched report has this effect:

.. list-table::
   :header-rows: 1

   * - Reported shadow
     - Effect
   * - Check open, winner pending
     - It is no longer a shadow of its winner. Its check still goes out on ``arb_res``
       but counts nothing, and its winner's bad check does not promote it.
   * - Check passed, winner pending (an entry)
     - The winner's count of good shadows drops by one for every entry that holds the
       handle, so the shadow is neither promoted nor counted ``DUPLICATE``. An offer
       answered ``SHADOW`` counts again a shadow that is already counted, and then two
       entries can hold its handle.
   * - Promoted or held first packet, check open, or promoted entry
     - Applied as a bad check of a promoted shadow (see above). It no longer holds back a
       grant, and ``arb_wake`` of its channel rises in the next cycle.

A report that matches neither a kept shadow nor an entry is taken as the loss of an
untracked good shadow of its channel (``hold_shadow_lost_channel``):

* When a winner of the channel is pending and has more good shadows than its entries
  hold, its count drops by one, so the lost shadow is neither promoted nor counted
  ``DUPLICATE``. Its count of line and rebuilt shadows (below) drops in the same way. A
  first packet whose good shadows were all lost this way returns the channel to no state
  at its bad check.
* When the channel is in promotion and no winner of it is pending, the report is applied
  as the loss of a promoted shadow. While the promotion counts more than one good shadow
  (below), the count drops by one and nothing else changes. Otherwise the count is
  cleared, and with no promoted shadow of the channel open and no promoted entry of it,
  the channel returns to no state. A held first packet whose check has passed is in no
  entry, so its loss ends its promotion this way. With a promoted shadow open or in an
  entry, the open ones become tentative, so the failure or loss of the last one ends the
  promotion. ``arb_wake`` of the channel rises in the next cycle in every case.
* Otherwise it changes nothing.

A promotion that starts with an untracked good shadow keeps no entry. It counts instead
the good shadows of its winner, up to 7, each packet once, that were not reported lost.
Line shadows, rebuilt shadows, offers answered ``SHADOW`` with ``hold_cand_good`` 1 and
the shadows that pass with the winner's bad check are all counted. The channel cannot tell
which untracked shadow a report names, but while the count is above one another one is
left, so the loss of one leaves the promotion to the others.

Hold can offer a shadow that is already counted, because a good shadow that finds hold's
shadow table full is placed and offered, and a head answered ``SHADOW`` is offered again
after every wake-up. Every handle therefore has a mark, written when a line or rebuilt
packet takes the handle (set for ``SHADOW``, cleared for any other kept action) and set
when an offer of it is answered ``SHADOW``. An offer counts towards the promotion only
when its handle is not marked. The 1,024 marks are flops. Their writes are registered
and applied one cycle later, so the stage 1 decisions load a few flops and not every mark,
and the read in stage 1 with the registered candidate handle takes the waiting writes
through a bypass.

A promoted packet whose check passes without taking its line's entry (a held first
packet, a shadow that is not tentative, or one whose line's entry is taken) clears the
tentative marks and frees the channel's promoted entries. It then joins the count, together with
those entries, so the promotion still ends only when none of them is left. A tentative
promoted shadow that fails while the count is above zero does not end the promotion
either. The count is cleared in every cycle in which the channel's phase, with the header
writes of the cycle before applied, is not promotion.

Because the report comes first, a report that meets the shadow's own check leaves that
check counting nothing, one that meets its winner's check keeps the shadow from being
promoted or counted, and a candidate decided in the same cycle sees the channel after the
report.

The report's terms are kept ahead of the stage 1 decisions:

* The channel is decoded on entry and matched with the header writes that
  ``hfh_arb_wb`` will hold in the next cycle, the same way as the stage 1 reads. The
  promotion test of an untracked loss is then an OR reduction of registered phase bits
  under a registered select, corrected by the write registers.
* A loss that ends a promotion reaches the decisions as one bit per stage 1 header. Every
  channel that the drop can name (each entry's and the report's own) is compared with the
  four header channels, and with the channels of the packets that would keep the
  promotion alive, in parallel. The headers therefore never wait for the select of the
  dropped channel.

Request unit ports
------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``req_chan_open``
     - in
     - 64
     - Channels with an outstanding request, sampled in stage 0.
   * - ``rec_unsolicited``
     - in
     - 1
     - ``CTRL.REC_UNSOLICITED``. While low, a recovery-line data packet of a channel
       whose ``req_chan_open`` bit is low is discarded and counted.
   * - ``arb_fx_event``
     - out
     - ``HFH_FX_EV_N`` x 3
     - ``REPLIES_UNMATCHED``, one for each recovery-line packet the filter discards, in
       the cycle of its decision.

The filter applies after the channel reset check and before every sequence rule. A
filtered packet gets a ``DISCARD`` decision, changes no state and counts nothing on
``arb_event``. Heartbeats and end-of-session packets are not filtered.

Rebuilt packets
---------------

A rebuilt header from hfh_fix (``fix_hdr_*``) takes slot 0 of stage 0 in a cycle with no
line header, so it goes through the same compares, forwarding and stage 1 rules as a line
header. Its lane is the fix lane (4), it needs no pending-winner record because its CRC
has passed, and its recovered flag is set. ``fix_hdr_ready`` is high only when no line
header enters stage 0, no quiesce or clear is active, ``hold_hdl_valid[4]`` is high, no
rebuilt header is in stage 1 and no kept fix decision leaves stage 2, so a rebuilt packet
is never dropped for want of a handle. The decision leaves on ``fix_dec_*`` two cycles
after the transfer. A direct packet gets ``fix_chk_valid`` with ``fix_chk_bad`` 0 one
cycle later, and every kept one gets ``arb_res_valid[4]`` with bad 0 in that cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fix_hdr_valid`` ``fix_hdr_ready`` ``fix_hdr_kind`` ``fix_hdr_channel``
       ``fix_hdr_session`` ``fix_hdr_seq`` ``fix_hdr_count`` ``fix_hdr_plen``
       ``fix_hdr_time``
     - in, out, in
     - as in ``doc/microarchitecture.rst``
     - Rebuilt packet header.
   * - ``fix_dec_*`` (with ``fix_dec_handle`` and ``fix_dec_winner``)
     - out
     - as ``arb_dec_*``, one lane
     - Decision for the fix lane, two cycles after the transfer.
   * - ``fix_chk_*``
     - out
     - as ``arb_chk_*``, one lane
     - Good check of a direct rebuilt packet, one cycle after its decision.

Hold ports
----------

These ports join the arbiter to hfh_hold. Sources are numbered A 0, B 1, R 2, recovery
3 and fix 4, and a five-source bus puts source g at ``[g*W +: W]``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``arb_dec_handle``
     - out
     - 4 x 10
     - Store handle of a line packet whose action is not ``DISCARD``.
   * - ``arb_dec_winner``
     - out
     - 4 x 10
     - The pending winner's handle for ``SHADOW``.
   * - ``arb_dec_first``
     - out
     - 4
     - With ``HOLD``, a first packet after a reset held because it could not go direct.
   * - ``fix_dec_winner``
     - out
     - 10
     - The pending winner's handle for a rebuilt packet kept as ``SHADOW``.
   * - ``hold_hdl_valid`` ``hold_hdl_handle``
     - in
     - 5, 5 x 10
     - Ready handle per source.
   * - ``arb_res_valid`` ``arb_res_bad`` ``arb_res_handle``
     - out
     - 5, 5, 5 x 10
     - Frame check of every kept packet, by source and handle, after its decision.
   * - ``hold_cand_valid`` ``hold_cand_ready``
     - in, out
     - 1, 1
     - Offer or range release. Ready only in a cycle that slot 0 gives to it.
   * - ``hold_cand_release`` ``hold_cand_channel`` ``hold_cand_handle`` ``hold_cand_seq``
       ``hold_cand_count`` ``hold_cand_index`` ``hold_cand_good`` ``hold_cand_start``
       ``hold_cand_recovered``
     - in
     - 1, 6, 10, 64, 16, 16, 1, 1, 1
     - As in ``doc/hold.rst``. A release has count 0.
   * - ``arb_grant_valid`` ``arb_grant_action`` ``arb_grant_handle`` ``arb_grant_seq``
       ``arb_grant_skip`` ``arb_grant_flags`` ``arb_grant_winner``
     - out
     - 1, 2, 10, 64, 16, 3, 10
     - Answer two cycles after the transfer, with the candidate's handle.
   * - ``hold_exp_channel`` / ``arb_exp_value``
     - in / out
     - 6 / 64
     - E read, one cycle.
   * - ``arb_wake``
     - out
     - 64
     - E, the pending winner or the lane count of the channel was written at the end of
       the cycle before, or its last diversion in flight left (see `Diversions`_).
   * - ``hold_chan_busy``
     - in
     - 64
     - Hold keeps a current-session packet of the channel. Not read by the arbiter.
   * - ``hold_shadow_lost_valid`` ``hold_shadow_lost_handle`` ``hold_shadow_lost_channel``
     - in
     - 1, 10, 6
     - Hold gave up a shadow it could not keep, by handle and channel, at most one per
       cycle (see `Lost shadows`_).
   * - ``msg_admit_valid`` ``msg_admit_divert`` ``msg_admit_index`` ``msg_admit_channel``
       ``msg_admit_follow``
     - in
     - 6, 6, 6 x 16, 6 x 6, 6
     - Admission reports of lanes 0 to 5.
   * - ``arb_dec_epoch``
     - out
     - 4
     - Diversion epoch of the decision's channel, with ``arb_dec_valid``.

Candidates share slot 0 with rebuilt headers. When both wait in a free cycle, the rebuilt
header goes first, and the candidate goes first in the next free cycle in which both
wait, so neither can starve the other. A candidate of a channel without state or in
channel reset is answered ``DISCARD``. A candidate of a channel in promotion is answered
as in `Promotion`_. Any other candidate of a channel with a diversion or
follow in flight (see `Diversions`_) is answered ``HOLD``, because the diversion can still
move E back. Hold offers it again after the ``arb_wake`` that the last one raises when it
leaves. Otherwise, with E the channel's E as a line header would see it:

.. list-table::
   :header-rows: 1

   * - Candidate
     - Answer
   * - Release, E before the range end, no winner, no packet of the channel in lanes 0 to 3
     - ``DIRECT``. E becomes the range end and gap pending is set. Grant sequence is the
       range end, skip 0.
   * - Release, E before the range end, with a winner pending or a packet of the channel in
       lanes 0 to 3
     - ``HOLD``.
   * - Release, range end at or behind E
     - ``DISCARD``.
   * - Offer without messages (held heartbeat), s beyond E
     - ``HOLD``. E is not moved.
   * - Offer without messages, s at or behind E
     - ``DISCARD``.
   * - Offer with ``hold_cand_start``
     - See `Sessions`_.
   * - Offer behind E, overlapping the pending data winner, ``hold_cand_good`` 1 or its
       check still open
     - ``SHADOW`` with ``arb_grant_winner``.
   * - Offer behind E otherwise
     - ``DISCARD``, ``DUPLICATE``.
   * - Offer with seq <= E < seq + count, no winner, no packet of the channel in lanes 0
       to 4, fewer than 255 packets in the lanes, and ``hold_cand_good`` 1 while start is
       pending
     - ``DIRECT`` on the hold lane: grant sequence E, skip ``hold_cand_index`` + E - seq,
       flags {recovered, start pending, gap pending and not start pending}. E becomes
       seq + count.
   * - Any other offer
     - ``HOLD``.

A packet of the channel in lanes 0 to 3 means a lane count above zero while the
channel's last direct packet went to one of those lanes, read in stage 1 as for a line
header. Such a packet can still be diverted, and a release granted before that would be
undone by the diversion's E write. The released span would then open again as a range and
be requested and released a second time.

A direct grant of an offer with ``hold_cand_good`` 0 makes the packet the channel's
pending winner on the record of the line it came on, found by handle among the lines'
kept packets. This needs its check to be still open when the candidate is decided, which
is the case when its ``rx_fc_valid`` comes after the transfer cycle. When the check came
in the transfer cycle or earlier, or no kept packet has the handle, the offer is answered
``HOLD``, so hold places the packet and offers it again with good 1. The record's check
then resolves the winner like any other: a good check clears it, a bad one restores E and
the gap-pending bit. Its result goes out on ``arb_res`` only, and hold sends the hold
lane's check result.

The same holds for a shadow. An offer with ``hold_cand_good`` 0 that overlaps the pending
winner is answered ``SHADOW`` only while its check is open in a line's kept record and not
applied in the decision's stage 1 cycle, and that kept record then remembers the winner.
Otherwise it is answered ``HOLD``, because the arbiter no longer knows its check result,
and the ``DUPLICATE`` count needs it.

An offer is decided after the frame checks of its stage 1 cycle, like a line header, so a
``SHADOW`` grant never names a winner whose check was applied in that cycle or earlier.
The winner's ``arb_res`` comes in the cycle after the grant at the earliest.

Grants count nothing except ``DUPLICATE`` for an offer with messages answered
``DISCARD``. A direct grant of an offer puts a packet of the channel in lane 5, and
``msg_done`` of lane 5 takes it out.

``arb_exp_value`` in cycle t + 1 is the E of channel ``hold_exp_channel`` before the
writes of cycle t. A write at the end of t raises ``arb_wake`` in t + 1, so hold reads
again. Reading after the writes would put the 64-way read behind the stage 1 next-state
logic.

Diversions
----------

Every direct packet is queued on its lane (16 entries per lane, lanes 0 to 5) with its s,
its channel, and its line and tag when it is its line's pending winner. For a hold lane
packet s is ``hold_cand_seq - hold_cand_index``. A report takes the oldest unreported
entry of its lane. Entries retire in report order, and an entry retires in the cycle of
its own report when nothing older of the lane is waiting. A report with
``msg_admit_divert`` 0 only retires its entry.

A report with ``msg_admit_divert`` 1 and ``msg_admit_follow`` 0 is a leading diversion.
When it retires, E' = s + ``msg_admit_index`` is worked out at the profile's width, and the
diversion waits for the write slot. A lane keeps one waiting diversion, so its later
entries retire behind it. A diversion is due from the second cycle after its report, or
from the cycle after it retires when it retires later. A due diversion is blocked in a
cycle in which a header or candidate of its channel is in stage 0 or stage 1 (a line
header counts even while ``quiesce`` drops it), or a frame check (of any tag) is in
stage 1 on a line whose pending-winner record names the channel.
The check of a held packet has no record and does not block it. In every cycle the slot
applies the diversion of the lowest lane that is due and not blocked, so a busy channel
delays only the diversions of its own lane. A report in cycle t is therefore applied at
the end of cycle t + 2 at the earliest. An applied diversion meets no other writer of E
except the clear of a channel reset (see below), no stage 0 compare needs E', and every
header of the channel is decided either before the write or after it.

An applied diversion writes E' into E and sets gap pending to the gap flag of the
diverted packet's own decision when ``msg_admit_index`` equals the packet's skip (the
lane delivered none of its messages), and clears it otherwise. The held rest continues
exactly where the lane stopped, so it carries the gap flag only when the packet's first
message was to carry it. The diversion of the first packet after a reset at its first
message also starts a promotion (see `Promotion`_) when it is applied while the phase is
normal, so the rest carries the session flag. Applied while a switch waits or drains, it
keeps the phase and sets start pending instead. The channel's next direct decision, a
line packet or an offer, then carries the session flag and no gap flag, and clears it.
An offer is granted with it only once its check passed, and a line packet saves it in
its record, so a bad check restores it with E. A header that gives the channel state
clears it, and so do a channel reset, ``clear`` and the end of a promotion.
No heartbeat moves E, so E' is never written under a heartbeat's move. When the diverted
packet is the channel's pending winner, its record's end moves to E' too, so a later bad check cancels only what the lane delivered. A diversion is ignored,
and writes nothing, when the packet's own check failed with its header or when its
record's bad check is applied before the write.

The lane may send ``msg_done`` of the diverted packet before E' is written, but never
before the packet's admission report, and we rely on that: the lane count covers the
packet until its report, and the diversion count from the report on. To keep other
lanes from delivering the channel's next messages with the old E, a header or candidate
in stage 1 in cycle t treats its channel as having a packet in the lane of its last
direct packet while a diversion or follow of the channel is in flight: reported in t, or
reported earlier and not yet retired or applied before t. It can then go ``DIRECT`` only
on that lane, where it follows the diversion, and a ``hold_cand_start`` offer is not
granted. When the last diversion or follow of a channel in flight retires or leaves the
write slot at the end of cycle t, ``arb_wake`` of the channel rises in t + 1, so hold offers
again a packet that was answered ``HOLD`` meanwhile.

Epochs
~~~~~~

Each channel has a diversion epoch bit (``hfh_arb_epoch``). A lane marks a channel with
the epoch of a packet it diverts and diverts whole every later direct packet of the
channel with the same epoch (microarchitecture, "Diversions"). The rules on our side are:

* ``arb_dec_epoch[l]`` is sent with every lane 0 to 3 decision, whatever its action. It is
  the epoch of the decision's channel in the decision's stage 1 cycle, and 0 when
  ``arb_chan_clear_valid`` names the channel in that cycle.
* The epoch toggles at the end of the cycle in which a leading diversion of the channel
  writes E. Toggles therefore happen at most once per cycle and never in a cycle with a
  header of the channel in stage 1, so a decision made before a diversion's write carries
  the old epoch and every later one the new epoch.
* An ignored diversion does not toggle. The lane has marked the channel anyway, so the
  next direct packet of the channel on that lane with the same epoch is diverted whole,
  and we apply it as a leading diversion (see `Follows`_), whose write then toggles. Had
  the ignored diversion toggled, a packet decided before that toggle would follow and
  move E back at its own write, while a packet decided between the two would carry the
  new epoch, run normally and overtake it.
* ``clear`` clears every epoch. A channel reset clears its channel's epoch in the cycle of
  ``arb_chan_clear_valid``.

Follows
~~~~~~~

A report with ``msg_admit_follow`` 1 carries the packet's skip as index. It is a follow
when the packet was decided before the write of an earlier leading diversion of its
channel that was reported on the same lane and not ignored. A follow writes no E and does
not toggle. When its packet is still the channel's pending winner, it passes the write
slot and moves the record's end to s + index. This is judged in every cycle until the
follow retires: it needs the slot in a cycle in which its packet's record is open (a good
check applied in that cycle still counts, a bad one does not), and otherwise retires
without it.

Any other follow report is applied as a leading diversion with its skip as index, so E
goes back to where the packet started. This covers a lane mark that outlives its epoch
(the channel diverts on lane 1, then on lane 0, and the epoch is back at lane 1's mark)
and a follow of an ignored diversion. Without the E write such a packet's messages would
be lost, because the lane delivered none of them and hold offers them behind E.

When a leading diversion writes E and a record on any line holds another pending winner
of the channel, that packet was decided after the diverted one and before the write. It is
a packet that follows the diversion on its lane. Its record is
marked, and a bad check of a marked record restores neither E nor the gap-pending bit. E
must stay at E' because hold still keeps the rest of the diverted packet. The lane and
hold still get the bad result.

A diversion or follow of a channel whose ``arb_chan_clear_valid`` comes before its write
slot is dropped, with no E write and no toggle. The cycle in which the channel's reset
completes does not block the slot. A diversion applied in that cycle changes nothing that
remains, because the reset's clear at the end of the cycle overrides its E write and the
epoch clear with ``arb_chan_clear_valid`` undoes its toggle. It has left the write slot,
so its ``arb_wake`` rises together with the reset's, and no later wake follows.

Status
------

The hold ports, the diversion rules, the shadows of every pending winner, the held first
packet and the promotion above are built. These limits are known:

* A promotion that ends because its held first packet or its last tentative shadow
  fails, or because that packet or shadow is reported lost, returns the channel to no state, and the
  data packets that were held during the promotion are then answered ``DISCARD`` when
  offered. A good packet held behind the failed one is therefore lost, and the next packet
  is a first packet with the session flag. The same holds for the packets of a new
  session that were held under the promotion, whose start offer is answered ``DISCARD``.
* A promotion with untracked good shadows counts at most 7 of them (see `Lost
  shadows`_). With more than 7, the loss of 7 ends the promotion while others are still
  kept, and their messages are lost without a gap flag.
* A ``SHADOW`` can lie past its winner's recorded end when a diversion of an earlier
  packet has moved E below a follow winner's d and the copy is more than half the
  sequence space behind E (one-byte sequences of the formal harness, step 10 of an
  earlier ``bmc`` run). The checker asserts only the lower bound (``a_shadow_after_d``).

Verification
------------

The unit testbench (``dv/unit/arb``) drives the four lines, the rebuilt headers and the
hold side against a reference model in SystemVerilog (``arb_ref_pkg``). The hold side
gives each source a new handle two cycles after a take, drives ``hold_chan_busy`` from
the packets it keeps, offers candidates and range releases in directed tests, and in the
random tests offers every channel's lowest kept packet or the release of the range before
it, round robin, and starts a drained switch. A model of the message unit reports the
admission of every direct packet (a diversion where a test asks for one) and sends
``msg_done`` after a random delay once the packet's check result has arrived. Lanes 0 to
3 mark a channel when they divert one of its packets and divert whole, with
``msg_admit_follow``, every later direct packet of the channel with the same epoch, until
they load a decision of the channel with the other epoch. Lanes 4 and 5 never divert.
Reports are planned a cycle ahead, because stage 1 sees a report in its own cycle. Every
decision with its handle, winner and epoch, check result, ``arb_res``, grant, counter
event, channel clear and ``arb_wake`` is compared in its cycle, and ``arb_exp_value`` and
``sess_rd_session`` one cycle after a random channel is given. The directed tests also compare hand-written values.
The tests of ``dv/unit/arb_fix`` run on the same testbench and model
(``doc/arb_fix_verification.rst``). The assertions in ``dv/checkers/hfh_arb_chk.sv`` are
bound in every run. Among them, ``arb_event`` must be zero in the cycle after a cycle with
``clear`` high, because the headers lost with the clear count nothing.

For the hold ports the checker asserts that every kept decision carries its source's
ready handle, that every ``arb_res`` names the source's last kept packet and comes after
its decision and before the source's next kept decision, that a candidate holds its
fields until it is taken, that every transfer gets one grant two cycles later with its
handle, that no ``arb_res`` of the winner comes with a ``SHADOW`` grant
(``a_grant_shadow_before_res``), that a hold lane packet finds its channel in no other
lane, that a lane's admission queue never overflows and is never read empty, and that a
channel's lane count never wraps from 255 to 0.

For diversions it asserts that a report names the channel of its queue entry, that a
follow is a diversion and that lanes 4 and 5 never divert, that an E write or toggle never
meets a header or check of its channel in flight, that every E write toggles, and that a
packet decided before the E write of a diversion of its channel from its own lane is
reported as a follow (``a_follow_order``), which is the ordering the epochs exist for.
It also asserts that a range release is never granted while a diversion or follow of its
channel is in flight (``a_release_divert``) or a packet of the channel is in lanes 0 to 3
(``a_release_lane``).
A heartbeat, an end-of-session packet or an offer without messages never moves E
(``a_beat_no_advance``). A line packet is discarded as ``HOLD_DROP`` only in a decision
whose source had no ready handle or still kept a packet with its check open
(``a_drop_no_handle``), so a first packet that cannot go direct is always held. A grant
with the session flag is ``DIRECT`` and answers an offer whose check passed
(``a_session_grant_good``), which covers the start of a switched session and the end of
a promotion. No decision or grant carries both the session and the gap flag
(``a_session_no_gap``, ``a_grant_session_no_gap``).

The hold side never hands out a handle that a kept packet still has. When a source has
none free it lowers ``hold_hdl_valid``, and the model expects ``DISCARD`` and
``HOLD_DROP``. A range release for a channel with a diversion in flight is asked without
the random wait, so the random tests meet that case.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``arb_decide``
     - Every decision kind on one channel: direct, duplicate, held beyond E and released
       with the gap flag, held behind a pending winner and behind a packet in another lane,
       a held duplicate discarded at its offer, a held session switch and its start,
       heartbeats and end of session, recovery flag, ``CHAN_STATE`` packet count saturating
       at 7.
   * - ``arb_same_cycle``
     - Headers of several lines in one cycle for one and for different channels (direct,
       shadow, held), back-to-back cycles through the stage 1 forwarding, a second header
       of one line without a handle, a bad check in the cycle of the next header of the
       same line and of another line, a copy of a pending first packet kept as its shadow.
   * - ``arb_check_meet``
     - A frame check and a header of the same channel in one cycle, a header while its
       line's record is open.
   * - ``arb_partial_cancel``
     - A winner [100, 110) admitted at E = 105 fails: cancel [105, 110), E back to 105.
   * - ``arb_session_lag``
     - Held switches with a lagging line's previous-session copies dropped, and a held
       switch whose only packet fails.
   * - ``arb_corrupt``
     - Bad checks with corrupted session, count and sequence leave no state.
   * - ``arb_wrap``
     - Sequence wrap at 1-byte and 2-byte widths, releases far ahead of E.
   * - ``arb_heartbeat``
     - Heartbeats beyond E with good, bad and same-cycle checks, held with count 0 and
       moving no E, and a copy of the skipped span that fills the range.
   * - ``arb_chan_reset``
     - Channel reset with a direct packet whose check fails after the request, a header in
       the first cycle after the reset ends, and a reset that waits for a held packet's
       check with an offer of the resetting channel.
   * - ``arb_quiesce``
     - Quiesce, datapath clear and hardware reset in mid-traffic.
   * - ``arb_rec_filter``
     - Recovery-line data with and without a request open and with unsolicited replies
       allowed, a heartbeat that is not filtered, and the session read port.
   * - ``arb_cand_offer``
     - Offers answered ``HOLD``, ``DIRECT``, ``DISCARD`` and ``SHADOW``, a shadow freed by
       its winner's good check and one held again after its winner fails, line copies kept
       as shadows.
   * - ``arb_range_release``
     - Range releases moving E to the range end with the gap flag, ``HOLD`` while a winner
       is pending, ``DISCARD`` of a range already filled.
   * - ``arb_cand_open_check``
     - A held packet offered with its check open becomes the pending winner on the hold
       lane, with a good and with a bad check on ``arb_res``.
   * - ``arb_divert``
     - Diversions by ``msg_admit``: E back to s + index, the winner's end moved so a bad
       check cancels only what was admitted, a diverted in-order copy with a skip, the rest
       offered and released with its skip.
   * - ``arb_divert_follow``
     - A diversion followed on its lane by one and by three direct packets of its channel
       (one with a skip): E back to the diversion, the followers held from their skip and
       offered in order, the next packet with the other epoch.
   * - ``arb_follow_cancel``
     - A follower that is the pending winner fails after the diversion wrote E: cancel
       [105, 105), E stays at the diversion.
   * - ``arb_divert_ignored``
     - Leading diversions ignored because the winner fails while the diversion waits and
       because its own check failed with its header, the next packet with the other epoch,
       and a packet decided between the failure and the toggle that the lane follows and
       the arbiter takes as leading.
   * - ``arb_divert_reset``
     - A channel reset after a diversion (epoch and lane marks cleared), and one that
       completes while a diversion waits for its slot.
   * - ``arb_divert_busy``
     - While a diversion waits for its slot after its lane is done, a packet of the channel
       on another line is held and one on the same line follows.
   * - ``arb_divert_heartbeat``
     - A heartbeat beyond E while a diversion of its channel waits is held with count 0,
       the rest is granted without the gap flag, the span up to the heartbeat is released
       as a range and the held heartbeat's offer is discarded.
   * - ``arb_divert_gap``
     - A heartbeat beyond E while the channel's packet is in lane A is held, and a packet
       diverted at its first message keeps its decision's gap flag on the rest.
   * - ``arb_promote``
     - A first packet after a reset fails with a shadow, which is promoted and granted as
       the first packet with the session flag. A new session's packet that arrives during
       the promotion starts after it.
   * - ``arb_first_shadow``
     - Copies of a pending first packet kept as shadows and freed at its good check with
       ``DUPLICATE`` at the later good check, and a copy wholly below the first packet
       decided in the next cycle.
   * - ``arb_promote_next``
     - Promoted shadows that fail before their grant give way to the next, and the channel
       returns to no state when the last tentative one fails.
   * - ``arb_promote_stale``
     - An offer above a promoted shadow, decided in the cycle of the shadow's good check or
       of the bad check that starts the promotion, in the next cycle, or held on the port
       through a quiesce, is answered ``HOLD``, and the shadow is granted first.
   * - ``arb_lost_untracked``
     - Good shadows outside the entries reported lost by channel, before their first
       packet's bad check (no promotion) and after it (the promotion ends).
   * - ``arb_lost_untracked_two``
     - Two good B shadows of a failed first packet, the second outside the entries. Either
       one is reported lost after the promotion starts, and the other is still granted as
       the first packet.
   * - ``arb_promote_session_shadow``, ``arb_promote_session_held``,
       ``arb_promote_session_divert``
     - Data headers of a new session, of a third session and of the previous session while
       the channel waits for a promoted shadow, for a held first packet, and for the rest of
       a first packet diverted at its first message. The new session is held, commits, and
       starts after the first packet's grant.
   * - ``arb_promote_offered``
     - A promotion whose only surviving good shadow came from an offer answered ``SHADOW``
       after both line shadows are reported lost. The offered copy is granted as the first
       packet.
   * - ``arb_lost_offered``
     - A held packet answered ``SHADOW`` to an offer and a good B shadow outside the
       entries. The B shadow is reported lost after the promotion starts, and the offered
       packet is still granted as the first packet. A B shadow offered twice counts once,
       so its loss ends the promotion.
   * - ``arb_beat_span``
     - Copies of the span skipped by a held heartbeat, line and rebuilt, that fill the
       range, and a copy whose own check fails replaced by a later one.
   * - ``arb_beat_lane``
     - Heartbeat and end-of-session packets beyond E held whether or not a packet of the
       channel is in a line lane.
   * - ``arb_first_held``
     - A first packet that cannot go direct while a cancel record waits, held and granted
       as the first packet, a second held packet granted after it as an ordinary offer,
       and a rebuilt first packet held the same way.
   * - ``arb_beat_beyond``
     - Heartbeat and end-of-session packets beyond E with no copy (the range released with
       the gap flag), beyond E while a winner is pending, and a held one whose check fails.
   * - ``arb_release_divert``
     - A release and a held heartbeat's offer answered ``HOLD`` while a packet of the
       channel is in lane A, and a release, a held heartbeat and a held packet answered
       ``HOLD`` while a diversion waits for the slot after its lane is done.
   * - ``arb_session_read``
     - ``sess_rd_session`` returns the old session from the commit until the start grant.
   * - ``arb_fix_alternate``
     - A rebuilt header and a candidate waiting in the same free cycles take turns.
   * - ``arb_session_hold``
     - A held switch: wait, third session dropped, old session still direct, commit on the
       first good check, drain of the old range and packet, start, the rest of the new
       session in order; a waiting session whose packets all fail.
   * - ``arb_heartbeat_hold``
     - Heartbeats and end-of-session packets held with count 0 while the channel holds
       packets, their ranges released and their offers discarded.
   * - ``arb_no_handle``
     - Sources without a ready handle get ``DISCARD`` and ``HOLD_DROP``, a heartbeat
       without one changes nothing, a rebuilt header waits for its handle.
   * - ``arb_lane_limit``
     - A channel with 255 packets in the lanes holds the next one, which goes once the
       lanes drain.
   * - ``arb_random_1`` to ``arb_random_3``
     - Twelve channels of mixed widths on four lines with drops, skew, duplicates, replays,
       bad checks with corrupted fields and session changes, with the hold side releasing
       what is held.
   * - ``arb_random_reset``
     - The same with channel resets and quiesce windows.
   * - ``arb_random_skew``
     - The same with every line leading some packets and long lane stalls.

Each random test also fails when no range release met a diversion of its channel in
flight.

``make test TESTS=arb_smoke`` runs the designer smoke test in ``dv/unit/arb_smoke``, with
small hold and message unit models in the testbench. It is not the unit testbench of
hfh_arb. It checks, on one channel with an 8-byte sequence: a held packet offered and
granted, range releases (moving E, and a stale one discarded), offers behind E and with
a skip from message index, an open-check offer that becomes the winner and fails, an
open-check offer whose check came with its decision (held), a source without a handle
(``HOLD_DROP``), a diversion moving E to s + index, a rebuilt header and a candidate
waiting together and the candidate held while the rebuilt packet is in the fix lane, a
line copy and an offer kept as shadows and the duplicate count at the winner's good
check, held heartbeat and end of session with count 0, an offer without messages moving
E, a held session switch with a third session and old-session copies dropped and the
start offer, a waiting session dropped by its failed check, a diverted winner whose bad
check cancels [d, s + index), the 256th packet in the lanes held, a channel reset
that waits for a held packet's check, and lost shadow reports of a first packet's shadow
(open, passed, promoted with its check passed, promoted with its check open), after
which the channel returns to no state. It does not cover several channels, same-cycle
headers, quiesce, clear, or diversions of hold lane packets.

The module parameter ``CHANNELS`` (64) sets how many channels keep state. It is meant
for formal runs at a small size, where channel numbers must stay below it. With
``FORMAL`` defined the checker leaves out its X checks, and every other property is one
boolean expression per clock.

``make formal`` is described in `Formal verification`_.

Formal verification
-------------------

We check the arbiter formally in ``formal/arb/fv_top.sv``, a harness with two lines (A and
B), ``CHANNELS`` = 2, one-byte sequences and counts of 0 to 3. ``make formal`` runs two
tasks of ``formal/arb/arb.sby`` and then ``scripts/formal_report.py`` on their logs:

* ``prove`` runs ``abc pdr`` on the assertions of the ``unbounded`` set in the script and
  must prove each of them for every depth. It stops after 900 s.
* ``bmc`` runs ``abc bmc3 -a`` to depth 16 (steps 0 to 15) on every other assertion, with
  the ``unbounded`` set taken as assumptions. The covers are compiled as assertions of
  their negation (``HFH_COVER_AS_ASSERT``), so the step at which such an output first
  fails is the step at which its cover is first reached. The harness may give a freed
  handle to another packet and offer it sooner than hold can, so ``a_env_offer_once`` of
  the bound checker is taken as an assumption in this task. Simulation asserts it against
  the real hold unit.

The report prints every failing assertion, every undecided one of ``prove`` and every
cover with its first step. It fails on any of these, on a run that stops short of its
depth, on a log line it does not recognize, and on a cover that is missing or not
reached, unless ``formal/arb/cover_misses.txt`` lists the cover with its reason. The
script flattens the design and turns undefined values into free inputs (``setundef
-anyseq``) before the AIG is written, so an out-of-range read can take any value.

Harness
~~~~~~~

The inputs are free except for these assumptions, which restate what the receivers, the
message unit and hfh_hold guarantee:

* Receivers send data, heartbeat and end-of-session headers, a data header has a count
  above 0, a line's header comes only with or after the frame check of its previous
  packet, and a frame check belongs to the line's open packet.
* Lanes 0 and 1 report their direct packets in order (four outstanding), divert any of
  them at a message they were to deliver, mark a channel at a leading diversion and
  divert whole, as a follow, every later packet of the channel with the marked epoch. A
  lane drops the mark when it loads a decision of the channel with the other epoch,
  whatever the action (``DISCARD``, ``HOLD`` and ``SHADOW`` included), and at a channel
  clear. A lane sends ``msg_done`` only for a packet it holds and not before its
  admission report, and holds at most two packets of a channel.
* Hold keeps up to two held or shadow packets per line with their check results. It
  offers any of them whose last offer has been answered, with ``hold_cand_good`` from its
  check and ``hold_cand_start`` only for a new-session packet whose check passed, or a
  range release of either channel with any end. A candidate holds its fields until it is
  taken. A line's handle changes after each take, and one that a kept packet still has is
  withheld. ``hold_chan_busy`` is set for a channel with a kept current-session packet and
  may also be set at any time. Lane 5 reports and finishes its packets in order.
* ``clear``, ``quiesce`` and channel resets (one at a time) are free.

Lines R and recovery, rebuilt headers, offers of the rest of a diverted packet
(``hold_cand_index`` is always 0), recovered offers, lost shadow reports
(``hold_shadow_lost_valid`` is tied low, because the harness keeps every shadow it takes)
and sequence widths above one byte are not driven.

Properties
~~~~~~~~~~

The assertions are those of ``hfh_arb_chk`` (its X checks are left out with ``FORMAL``)
and of ``dv/checkers/hfh_arb_prop_chk.sv``. The second checker is bound into hfh_arb in
the unit build and in every top-level build as well. It asserts the harness assumptions
as concurrent properties, so every simulation checks that the real receivers, message
unit and hold unit give what the proof assumes. The assumptions on the sizes of the
harness (kinds, counts, queue depths) have no twin.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Assumption of the harness it restates
   * - ``a_env_data_count``
     - A data header has a count above 0.
   * - ``a_env_header_after_check``
     - A line's header comes with or after the frame check of its previous packet.
   * - ``a_env_check_open``
     - A frame check carries the tag of the line's open packet.
   * - ``a_env_done_after_report``
     - A lane's ``msg_done`` comes with or after the admission report of its packet.
   * - ``a_env_divert_index``
     - A diversion's index lies in [skip, count) of its packet, a follow's index is its skip.
   * - ``a_env_follow_mark``
     - A lane follows exactly the packets of a channel it still marks, with the marked
       epoch.
   * - ``a_env_offer_once``
     - Hold offers a packet again only after the answer to its last offer.
   * - ``a_env_reset_idle``
     - A channel reset is requested only while none runs.

``a_env_header_after_check`` and ``a_env_check_open`` are compiled only with ``FORMAL``.
The unit test ``arb_check_meet`` sends a header while its line's record is open, which the
arbiter discards as ``HOLD_DROP``, and both fire there. The order is a guarantee of
hfh_rx, so its simulation check belongs at the receiver's outputs, and the harness does not
cover the ``HOLD_DROP`` of a header that breaks it. ``a_env_offer_once`` was added after
the formal runs below and is checked in simulation only so far. The other assumptions
already had a concurrent twin in ``hfh_arb_chk`` (``a_done_known_packet``,
``a_admit_known_packet``, ``a_cand_hold``).

Covers
~~~~~~

The covers are written in ``hfh_arb_prop_chk``. Each simulation prints how often each
was hit.

.. list-table::
   :header-rows: 1

   * - Cover
     - Event
     - First step
   * - ``c_shadow``
     - A line copy decided ``SHADOW``.
     - 4
   * - ``c_shadow_winner_bad``
     - A winner's bad check while a shadow of it is held.
     - 6
   * - ``c_partial_cancel``
     - A bad check of a winner with d > s (a direct packet with a skip).
     - 7
   * - ``c_range_real``
     - A good check of a packet held beyond E, so its range becomes real.
     - 5
   * - ``c_divert``
     - A leading diversion writes E.
     - 7
   * - ``c_follow``
     - A follow report.
     - 7
   * - ``c_release_divert``
     - A range release in stage 1 while a diversion of its channel is in flight.
     - 5
   * - ``c_offer_direct``
     - A ``DIRECT`` grant of an offer.
     - 8
   * - ``c_release_direct``
     - A ``DIRECT`` grant of a range release.
     - 7
   * - ``c_session_commit``
     - A good check of a held new-session packet, which switches the session.
     - 5
   * - ``c_session_start``
     - A ``DIRECT`` grant of an offer with ``hold_cand_start``.
     - 9
   * - ``c_promote``
     - A ``DIRECT`` grant of an offer with the session flag and without
       ``hold_cand_start``, a promoted shadow of a failed first packet.
     - 9
   * - ``c_promote_next``
     - A promotion grant after a shadow of the same failed first packet failed.
     - 10
   * - ``c_first_held``
     - A first packet after a reset that cannot go direct, held as a promotion.
     - 3
   * - ``c_beat_held``
     - A heartbeat or end-of-session packet beyond E held with count 0.
     - 4

The first steps are those of the ``bmc`` task of ``make formal`` (see `Results`_), in
which every cover was reached by step 10. ``c_promote_next`` moved from step 9 to 10 with
the arbiter's answer of ``HOLD`` to stale offers in a promotion. No cover is listed as a miss.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - CPU time
   * - ``prove`` (``abc pdr``)
     - 44 of 44 assertions proven unbounded.
     - 4.5 min
   * - ``bmc`` (``abc bmc3 -a``, depth 16), ``a_env_offer_once`` assumed
     - 45 of 45 assertions hold in steps 0 to 15, all 15 covers reached.
     - 31.1 min

These are the two tasks of ``make formal`` on the harness with the lanes' mark rule, run on
eight cores shared with several simulation builds. On this RTL, in ``.ci/run``, the same
counts held and ``make formal`` took 1,900 s of wall time beside the other steps. The CPU time is the process time sby reports, and
it grows with the load on the machine. Steps 14 and 15 alone take about half of the
``bmc`` time. An earlier run with ``a_env_offer_once`` asserted failed it at step 14,
because the harness offered a packet again with a handle it had reused, so it is an
assumption of the bounded run.

The ``unbounded`` set was found by a run of every assertion (task ``all``, ``make
formal-prove``), stopped after 28 minutes with 45 of 79 proven. In a second run on a
corrected harness 44 of them were proven within 5 minutes, and ``a_done_known_packet`` of
lane 1 was not proven within 9 minutes, so it stays bounded. These assertions, with
``a_shadow_after_d`` and ``a_stage1_channel`` added since, are checked to depth 16 only:

* lane ownership and counts: ``a_one_lane`` between lanes 0, 1 and 5,
  ``a_one_lane_hold`` and ``a_release_lane`` of lanes 0 and 1, ``a_count_no_wrap``;
* admission queues of lanes 0, 1 and 5: ``a_admit_channel``, ``a_admit_known_packet``,
  ``a_admit_room``, ``a_follow_order``, and ``a_done_known_packet`` of lanes 1 and 5;
* decision and check counts: ``a_dec_count`` of lines A and B, ``a_chk_after_direct`` of
  line A;
* ``a_reset_fall_idle``;
* the lane assertions of ``hfh_arb_prop_chk``: ``a_env_done_after_report``,
  ``a_env_divert_index``, ``a_env_follow_mark``.

No strengthening invariant was written. Most of these need one that ties a counter of the
checker to a counter of the harness or of the design, and the checker's counters are 8
and 16 bits wide, which pdr does not find by itself in this time.

The checker with the lanes' current mark rule ran in every arbiter unit test and in the
top-level cases ``divert_mark_other_epoch``, ``divert_follow``, ``first_packet_divert``,
``first_divert_session_chan``, ``lane_small_stall``, ``lane_small_stall_ab``,
``release_divert_race``, ``heartbeat_lane_divert``, ``random_soak`` and
``hold_soak_stall``, and none of its assertions fired. The rest of the top-level cases
were not run with it. In an earlier ``make
test`` with the rule before, ``make coverage`` counted ``c_promote`` 18 times and
``c_promote_next`` once. Earlier, on the arbiter before
the promotion change, the checker ran in every unit
test of ``dv/unit/arb`` and in the top-level
cases ``shadow_bad_winner``, ``partial_skip_cancel``, ``release_divert_race``,
``divert_follow``, ``tentative_fail``, ``session_lagging``, ``basic_ab`` and
``chan_reset_inflight`` (the top build still had the two receiver-order assertions). None
of its assertions fired, except the two receiver-order ones in ``arb_check_meet`` described
above. ``c_release_divert`` was hit by
``arb_release_divert``, ``arb_random_2``, ``arb_random_3``, ``arb_random_reset`` and the
top case ``release_divert_race``, and ``c_partial_cancel`` by ``arb_partial_cancel``,
``arb_random_3`` and the top case ``partial_skip_cancel``.

Each added step of ``bmc`` about doubles its time. The CPU times above were measured
while the machine ran several other builds. ``make formal-cover`` runs the covers in
``mode cover`` with smtbmc and writes a trace of each. It reached the same covers at the
same steps up to step 7 in 6.7 minutes, and is too slow for depth 16.
