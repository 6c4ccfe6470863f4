Hold ordering (hfh_hold)
========================

hfh_hold keeps the packets that cannot go direct and gives them back to the arbiter in
sequence order. The unit wrapper holds the page store (``hfh_hold_store``, described in
``doc/hold_store.rst``) and the ordering part, which owns the handles, the per-channel
segments, the check state of every kept packet, the shadows, the packets of a new
session and the ranges. The arbiter keeps E, the sessions and the pending winners. Hold
reads E through a read port and never writes it. Every change of E that hold needs, such
as a range release, is asked of the arbiter on the candidate port.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_hold``
     - Unit wrapper: the store and the ordering modules, instances and connections only.
   * - ``hfh_hold_handles``
     - Handle free list, one ready handle per source, frees sent to the store, store
       failures per handle.
   * - ``hfh_hold_slots``
     - One register per source for its packet whose check is open or not yet placed.
   * - ``hfh_hold_requests``
     - Placements and frees of the source registers and the admission queues, one of each
       per cycle.
   * - ``hfh_hold_admit``
     - Admission queues, 4 direct packets per source that wait for their lane's report,
       and the withheld ready handles.
   * - ``hfh_hold_slot_offer``
     - Offer of a source register's held packet at or before E, its fields and withdrawal.
   * - ``hfh_hold_place``
     - Placement queue, the merge of hold lane diversions into it, the shadow table and
       the session store, the start offer beside the source register offers, wake-ups,
       the channels withheld for a former shadow.
   * - ``hfh_hold_chan``
     - The placement and wake pipeline of the channels.
   * - ``hfh_hold_segs``
     - The four segments of every channel and the head each channel offers. Bounds and
       handles sit in a register file of one row per channel.
   * - ``hfh_hold_update``
     - Stage 3 of that pipeline: placement, merge, channel reset and ranges of one channel.
   * - ``hfh_hold_parked``
     - Stage 3 of that pipeline for the parked runs of one channel: place among the runs,
       row update and the links around an inserted packet.
   * - ``hfh_hold_events``
     - Range events one per cycle, the link writes of a merge, packets dropped at placement.
   * - ``hfh_hold_offer``
     - Descriptor and link RAMs, candidates to the arbiter and their grants, head pops.
   * - ``hfh_hold_walk``
     - Channel-reset walk of the segments, freeing every packet.
   * - ``hfh_hold_shadow``
     - Shadows whose check passed while their winner is pending (4 entries).
   * - ``hfh_hold_release``
     - Hold lane releases in packet order: store reads, lane decisions, check results.
   * - ``hfh_hold_session``
     - New-session packets in per-channel lists, the drain of the old session, the start
       offer and the placement of the started session.
   * - ``hfh_hold_busy``
     - ``hold_chan_busy``, from every place a kept packet can be.
   * - ``hfh_hold_free``
     - One handle free per cycle from every source of frees, forced releases, counter
       events, reports of shadows the store could not keep.

Handles
-------

Every packet that the arbiter does not discard is stored under a handle, direct packets
included. The 1,024 handles sit in a free list, a FIFO in an ``hfh_ram_1r1w`` with a
counter of handles never given out since the reset, so no search is needed. Hold keeps
one handle ready for each of the five sources (A, B, R, recovery, fix). The arbiter puts
the ready handle of a source on its decision, and hold takes it when it sees that
decision with an action other than ``DISCARD``. One source is refilled per cycle, lowest
first, so a source's next handle is ready two cycles after a take at the earliest. A
source with no ready handle gets no ``HOLD``, ``SHADOW`` or ``DIRECT`` decision. Reset and
``clear`` make handles 0 to 4 the ready handles of sources 0 to 4, so every source has one
in the first cycle after either ends.

A handle returns to the free list only after three things: hold asked the store to free
it (``st_free`` accepted), the store reported it written (``st_done``), and the hold lane
took the last beat of every release of it. The store keys its writers and its reader by
handle, so a handle bound again earlier would be confused with the old packet.

Hold frees a handle in these cases:

* a direct packet whose lane admitted every message (``msg_admit_divert`` 0), at the
  admission report;
* a held packet or a shadow whose frame check failed;
* a packet released on the hold lane, after its admission report, its check and its
  last beat;
* a shadow whose pending winner passed its check;
* a head packet that the arbiter answers with ``DISCARD``;
* a packet whose range was already filled by held packets (a duplicate of held data);
* a packet that would need a sixty-first parked run of its channel, or that reaches
  beyond the run above it (see `Segments and ranges`_);
* a packet that the store could not keep (``st_done_ok`` 0), at its placement or, when the
  report came after it was placed, at the head of its segment;
* every held packet of a channel at its channel reset, including its parked runs,
  new-session packets and placements that were queued before the reset;
* every new-session packet of a channel whose start offer is answered ``DISCARD`` or
  ``SHADOW``.

Source registers
----------------

A held packet waits in the register of its source until its frame check is good, and only
then is placed in its channel's segments. A source has at most one packet with an open
check, because a line's frame check comes no later than its next header. A direct packet
stays in its register until both its check and its admission report have come, since a
diverted packet becomes a held packet whose first undelivered message is
``msg_admit_index``.

A lane that lags, for example behind a packet of many one-byte messages, can report after
its line's next kept decision. The direct packet then moves from the register to its
source's admission queue (4 entries), with its check known because a line's check comes
before its next header. Reports go to the oldest queued packet of the source first, and a
queued packet is placed or freed as it would be from the register, ahead of the
registers. A direct packet whose report has come but whose placement or free still waits
behind the queue at the next kept decision moves to the queue as well, with its report.

We have no bound on how many reports a lane can owe. Lane 4 waits for buffer space
instead of diverting (see the message unit's lane buffer), so under output backpressure its
reports can be late without limit, and for lanes 0 to 3 no bound has been worked out. Hold
therefore withholds the ready handle of a source whose queue could take a fifth packet:

* ``hold_hdl_valid`` of the source is low in every cycle that follows a cycle ending with
  4 packets in its queue and a direct packet in its register that is neither placed nor
  freed.
* The arbiter then keeps nothing of the source. A line header is discarded and counted
  ``HOLD_DROP``, and the channel's next kept packets bound a range over it as over any
  other loss. A rebuilt packet waits, because ``fix_hdr_ready`` is low while
  ``hold_hdl_valid[4]`` is low.
* The handle is offered again in the cycle after the queue drops below 4 entries or the
  register's packet is placed or freed.

The withheld state only rises in the cycle after a kept decision of the source, so
``hold_hdl_valid`` still falls only after a take. A queue never holds a fifth packet, and ``hfh_hold_chk``
asserts this (``a_admit_room``) and that no handle is taken while withheld
(``a_take_withheld``).

A packet that its lane diverts whole behind an earlier diversion of the channel
(``msg_admit_follow``) is reported with its skip as index, so hold treats it as any
diversion and does not take the follow bit. It starts where the earlier diverted packet
ends, so the two join in one segment with no range between them.

A register must be free again when its source's next kept decision comes. A settled
held packet moves to a 4-entry placement queue a cycle after its check, and an offer of
it that the offer engine has not yet taken is withdrawn. An offer already taken keeps
the register until its grant. The previous packet's check must therefore come at least
8 cycles before the next decision. The receivers give at least 12 cycles at line rate,
because a header is decided no earlier than the sixth beat of its frame.
``hfh_hold_chk`` asserts the rule (``a_slot_free``).

A held packet whose first sequence is at or before E is offered from its register with
its check still open. This is how a channel that catches up returns to the direct lanes.
Released this way, it is the channel's pending winner, and hold sends its check result
to the hold lane when ``arb_res`` reports it.

A shadow in a source register is freed when its winner passes and becomes a held packet
when its winner fails (``arb_res`` of the winner's handle). A shadow whose own check
passes while its winner is still pending moves to the shadow table, which frees it when
the winner passes and hands it to the placement queue when the winner fails. The table
has 4 entries. A good shadow that finds it full goes to the placement queue at once. It
is then a held packet at or below E, so its offers are answered ``SHADOW`` until the
winner's check wakes the channel, and the next offer is discarded or released.

A shadow of the first packet after a reset is handled as any shadow. When that packet
fails, the arbiter does not restore E and starts a promotion (``doc/arb.rst``,
"Promotion"), so the former shadows become held packets at or behind E, are placed with no
range before them and are offered lowest first. The arbiter grants the first such offer
whose check passed as the channel's first packet, with the session flag, and answers
every other candidate of the channel ``HOLD`` until then. A heartbeat or end-of-session
winner has no handle, so a copy that overlaps its span comes as a ``HOLD`` decision, not
as a shadow, and is placed behind E. Its offers are answered ``HOLD`` until the
heartbeat's check wakes the channel, and then ``DISCARD`` or as any offer.

A former shadow (a shadow made a held packet by its winner's bad check) whose own check
has passed is lower than every other packet of its channel that the arbiter has not yet
granted, but it needs a few cycles to reach its segment. A wake-up in that time (a lane
count or E change) would otherwise let a higher head of the channel be offered and
granted as the first packet of a promotion. The same holds for a first packet that the
arbiter holds because it cannot go direct (``arb_dec_first``), so hold treats such a packet
as a former shadow, here and for the shadow report below. Hold therefore withholds the
channel:

* The channel is withheld while such a packet is in a source register with its check
  passed, in the shadow table with its winner failed, in the placement queue, or in the
  placement pipeline. A shadow placed from a full shadow table counts as well.
* A withheld channel starts no head offer, no range release and no source register offer.
  A start offer is not withheld.
* A head offer already started is dropped before its candidate reaches the port when the
  channel is withheld in the cycle its descriptor is loaded, which includes a good check
  of such a packet in that cycle. The head stays and is offered again after the placement.

A check that comes after the candidate of a head has been put on the port can still meet
that candidate at the arbiter. No offer of the channel is started from the cycle after
the check (``arb_res``) until the packet is placed, and its placement offers it ahead of
the higher head, to which it is then joined or below which it is ranked.
A ``HOLD`` decision with the new-session flag (``arb_dec_flags[1]``) marks a packet of a
new session. It is never offered from its register. The register also notes whether the
decision came after the start grant of its channel's switch. Once its check passes, the
packet goes to the session store, or to the placement queue when it belongs to a session
that has started (see `Sessions`_).

Segments and ranges
-------------------

A channel keeps up to four segments of placed packets of its current session. A segment
is a run of packets with no hole between them, linked in sequence order through a link
RAM, with its first sequence, its end, its head and tail handles and its rank.
A packet is placed by comparing its first undelivered sequence and its end against the
bounds of the four segments. It extends a segment at its tail, starts a new segment, or
reaches one or more higher segments. In the last case the higher segments merge with
the packet into one, and a lower segment that the packet touches joins them too. The
merge writes one link for each joint (up to four, one per cycle). A packet that spans a
whole segment stays in front of that segment's packets, which are discarded when offered
behind E after it.

The placement pipeline has four stages: pick and index add, E read, the serial compares
(31 in parallel, each a single subtract), and the update. A channel has at most one
operation in the pipeline, and an operation is a placement, a wake-up (E, the pending
winner or the lane count changed) or a channel reset. Every operation recomputes the
channel's ranges and whether its head may be offered.

The first sequences, ends, head and tail handles of a channel's four segments form one
592-bit row of the bounds register file (``u_chan.u_segs.u_bounds``, 64 rows). Stage 3
writes the row of its channel. Stage 1 reads the row of its own channel, together with
the channel's valid bits, ranks and range flags, which stay in flops, so stage 2
compares from the macro output and stage 3 updates from flops. No forwarding is needed,
because a channel never has a second operation in the pipeline and the offer engine
never takes the head of a channel that is in it (``hfh_hold_chk`` asserts both). The
release asks are read in stage 3, since the gap unit can set one at any time.

A head taken by the offer engine does not write the row. The channel's head handle and
head first sequence are kept per channel for the offer engine, and a per-segment flag
marks the head segment once a pop has moved it, so stage 1 takes its head and first
sequence from those flops instead of the row until the next stage 3 write. The tail
handle and the slot of the head segment are kept per channel as well, so a pop finds out
from its own channel's flops whether it took the segment's last packet. A head range
release ends at the head first sequence, because a channel that asks one does not offer
its head and so has had no pop since its last update.

The ranges are the holes between E and the segments. The range of a segment runs from E,
or from the end of the segment below when that is beyond E, to the segment's first
sequence. It is kept in the range slot of its segment for as long as both exist.
Because every placed packet has passed its check, a new range is reported with
``HFH_RNG_OPEN`` and at once with ``HFH_RNG_REAL``. A packet whose check fails is freed
from its source register and never bounds a range. Events leave one per cycle, and the
pipeline waits while an operation's events are sent.

A heartbeat or end-of-session packet that the arbiter holds is kept with count 0, as an
empty packet ``[s, s)``. It bounds a range like any held packet. After that range is
released (E becomes s, with the gap flag), hold offers it and the arbiter answers
``DISCARD``, so nothing of it reaches the hold lane. The arbiter must put count 0 on the
decision of a held end-of-session packet, whose count field carries ``EOS_VAL``.

A channel's four ranges are always its four lowest holes. Packets that would need a
further range are parked, and every parked packet lies beyond the end of the channel's
highest segment. The parked packets of a channel form up to 60 parked runs
(``HFH_PARK_RUNS``), each a chain of packets with no hole between them, kept in sequence
order. The holes between the highest segment and the first run, and between runs, bound
no range, so the gap unit never sees them. A channel thus keeps its received packets
across up to 64 holes beyond E. That is the most FEC can fill with four blocks in flight
of up to 16 erasures each, however the holes fall among the open blocks of the channel.

The runs of a channel sit in one row of the parked table (``u_chan.u_park``, 64 rows of
60 entries), each entry with its first sequence, end, head and tail handles (148 bits),
and the row with the channel's sequence width, 8,883 bits in all. Under
``HFH_ASAP7_MACROS``, ``hfh_ram_1r1w`` builds the table from 139 ``fakeregfile_64x64``
macros side by side. The number of runs per channel is kept in flops. Stage 1 reads the
row beside the bounds row, stage 2 compares the packet with every entry, and stage 3
writes the row back from a registered copy. The compares are the four the segments use
(s against first, end against s, e against first, end against e), 240 in parallel, so
stage 2 gets no deeper. Their result reaches the segment update as one bit, whether the
packet reaches the first run, so the path into the channel state is unchanged.

Because the runs are sorted and disjoint, the runs that start at or below a packet are a
prefix of the row. Stage 3 takes the run below and the run above the packet one-hot from
the edges of that prefix, and the shift of an insert or a cut from the prefix itself, so
the size of the table adds only OR levels and no count of the runs.

Stage 2 also registers the channel's parked flag and run count, and whether stage 3 may
start a walk (a channel reset, or a shadow placed while the table is full). Stage 3 waits
for ``walk_ready`` on that flag alone, even when the update then starts no walk. The
pipeline stall, which gates the operation pick and through ``entry_valid`` the offer
engine's pick, therefore comes from stage 3 registers and not from the segment update or
the parked table.

Placement works as follows:

* A packet that finds no free segment and touches none takes the slot of the highest
  segment when it lies below that segment or at or behind E. The highest segment is
  inserted as the first run, and the packet becomes a segment with its rank among the
  others. The slot's range is closed, and when the packet needs a range it is opened
  again for the packet, so its timers start afresh. That case is a new parked hole (see
  below).
* A packet above the highest segment goes to the parked table instead. So does a packet
  that would start a new segment while it reaches the first run, which can happen in the
  few cycles between a segment leaving and the first run being placed again.
* In the table, the compares give the packet's place between the runs. A packet that
  lies inside a run is freed as a duplicate. One that starts inside or at the end of the
  run below extends it, one that reaches the run above is put in front of it, and one that
  does both joins the two runs. Any other packet becomes a new run in its place, which is
  a new parked hole.
* A new parked hole sends ``rng_force_*`` with ``rng_force_keep`` set. The gap unit
  releases the channel's oldest real range, unless that range waits for FEC, is requested
  or is marked by an FEC failure, and then it releases nothing. A range still in its skew
  window on a channel that waits for no FEC, or the lower part of a range that a packet
  split, is released. No force is sent while a segment lies at or behind E, because that
  segment leaves its slot without any release.

Every insert writes the two links around the packet (the tail of the run below to the
packet, the packet to the head of the run above), so all parked packets of a channel form
one chain in the link RAM from the head of the first run to the tail of the last. A
channel reset links that chain behind the lowest segment's tail, or walks it alone in
slot 0, and the walk frees every parked packet. A run that is placed in a segment leaves a stale link
from its tail, which is overwritten when the segment grows and is never followed past the
segment's tail.

After every other operation of the channel (a placement into the segments, a wake-up or a
reset), after every pop of its head and after every run that found room, the first run
is placed again as one packet from its head to its tail. Its bounds and handles come from
entry 0 of the row read in stage 1. When it finds room it leaves the table and the other
entries move down, and when it does not, it stays and sends no force. Only the first run
is ever tried: every other run lies beyond it, so when the first finds no slot and
touches no segment, no other run can. The next placement of a run is picked a cycle
ahead from the flops, after the placement queue and before wake-ups.

Because every parked packet lies beyond the highest segment, a release of the head range,
forced or timed, moves E to a segment's first sequence and never past a parked packet.
Each parked hole becomes a range when the first run is placed, after a range below it has
closed, and its skew window and timers start then. This includes the range of a segment
that was moved to the table and is placed again, so its timers restart, because the gap
unit keeps no state for a hole that has no range slot.

When FEC rebuilds the block, each rebuilt packet fills a range or a parked hole and is
placed or parked like any held packet, so every message is delivered without the gap flag
and without a request. When FEC fails for such a block, the four ranges are requested or
released as any range, and the parked holes follow four at a time as the ranges below them
close, each with its own skew window and timers. A parked hole that becomes a range more
than 512 cycles after the failure report waits for FEC again while a block of the channel
is in flight (see the gap unit note).

A packet is still dropped, raises ``hold_drop_event`` and counts ``HOLD_DROP`` in these
cases:

* it would be a sixty-first run of its channel;
* it reaches beyond the end of the run above it, which only happens when copies on two
  lines cut the messages differently;
* a shadow or former shadow at or behind E must take the highest segment's slot while the
  table is full, and the highest segment is dropped instead. A walk frees its packets, and
  ``hold_drop_event`` rises once for the segment, whatever its number of packets.

When the store reports that a kept packet found no free page (``st_done_ok`` 0), the
packet is dropped and reported on ``rng_force_*`` with ``rng_force_keep`` low, so the gap
unit releases the channel's head range. That packet also counts ``HOLD_OVERFLOW``, which
hfh_top adds to the arbiter's ``HOLD_DROP`` count. Such a packet is dropped when it is
placed, or when it reaches the head of its segment if it was placed before the report. A
head dropped this way is followed by a read of the next packet's descriptor, and the
segment then starts at that packet's first undelivered sequence, so no message of the
next packet is skipped by the forced release.

A shadow that the store could not keep is reported to the arbiter on
``hold_shadow_lost_valid`` with its handle and channel, so that the arbiter does not count
it as a shadow of its winner (``doc/arb.rst``, "Promotion"). Here a shadow is a packet that
hold took with a ``SHADOW`` decision or whose offer was answered ``SHADOW``, and a former
shadow is one that its winner's bad check made a held packet, or a held first packet
(``arb_dec_first``). A promotion waits for the grant of such a packet, so its loss must be
reported, or the channel would wait for ever with every later packet held behind it. Each
is reported at most once, at the first of these points:

* The store reports the packet failed (``st_done`` with ``st_done_ok`` 0, at least 3
  cycles after its last beat, see ``doc/hold_store.rst``) while it is a shadow or former
  shadow in its source register or in the shadow table and is not marked for freeing (by
  its own bad check, its winner's good check or a channel reset). The report comes in
  the next cycle, so it can meet the winner's check on ``arb_res`` in the same cycle or
  follow it.
* An offer of the packet is answered ``SHADOW`` after the store reported it failed. The
  report comes in the cycle after the grant.
* The packet is dropped for a store failure at its placement or at the head of its
  segment, and it went to the placement queue as a shadow or former shadow or its last
  offer was answered ``SHADOW``. The report comes in the cycle after the drop, which for
  a head is the cycle after its descriptor is loaded.

At most one report goes out per cycle. The first kind always goes out at once, a report
of the offer engine waits for it, and one of a placement waits for both. The offer
engine starts no candidate while its report waits, and stage 3 of the placement pipeline
holds a dropping placement while its report waits. A shadow freed by its own bad check,
by its winner's good check or by a channel reset before any of these points is never
reported, and neither is one dropped as a copy of held data.

Apart from ending the withholding of its channel, the report changes nothing in hold.
The packet keeps its handle, it stays in its source
register until its own check has come on ``arb_res``, and it is freed as before: by its
own bad check, by its winner's good check, or when it is dropped at its placement or at
the head, which also counts ``HOLD_OVERFLOW`` and asks the head range released.

With a short sequence field, a channel that holds behind a range for long could fall half
the sequence space behind its held packets, and the arbiter's serial compare would then
take later good copies for old ones. Hold forces a release well before that:

* A placement whose packet ends a quarter of the sequence space or more ahead of E is
  reported on ``rng_force_*``. With end e and a w-byte field this is
  (e - E) mod 2^(8w) from 2^(8w-2) to 2^(8w-1) - 1. The width comes from the packet's
  decision (``arb_dec_seqw``, where 0 and values above 8 mean 8), which is the width the
  arbiter compares at, so no port is added. A packet dropped at placement counts too.
* The force goes out with the last range event of the placement, so the gap unit has seen
  any range that the placement made real. Every range of hold is real in the cycle after
  it opens, so there is no tentative head range to wait for.
* The gap unit releases the channel's oldest real range (``HFH_REL_OVERFLOW``), and hold
  releases it and every range below it as for any ``gap_rel``. Each release counts
  ``RANGES_RELEASED``. ``HOLD_OVERFLOW`` is not counted, because no packet is lost.
* Every later placement that is still that far ahead forces again, so several ranges go
  one after the other while packets keep arriving.

For a 1-byte field the force starts at 64 messages ahead. E then stays less than half the
space behind every held packet as long as the channel advances by less than a quarter of
the space while one forced release goes through. A single packet that spans more than a
quarter of the space is not covered.

The difference e - E is formed in stage 2 of the placement pipeline beside the serial
compares, from the same operands, and only two of its bits are kept, selected by the
width. It is one more 64-bit subtract of the same depth as those compares, so stage 2 gets
no deeper, and stage 3 only adds an OR into the force.

Offers and releases
-------------------

One candidate is in flight at a time. A source register offer goes first, then channels
in round-robin order, each with either its head packet (no range before it) or a release
of its head range (asked by the gap unit and real). The arbiter answers two cycles after
the transfer:

* ``DIRECT``: the packet is released on the hold lane and leaves its segment. For a range
  release, E is now the range end.
* ``SHADOW``: the packet overlaps the pending winner. A source register packet becomes a
  shadow. A head stays at the head and is offered again after the next wake-up.
  The register sees the grant one cycle after ``arb_grant_valid``, which is also the
  earliest cycle of the winner's ``arb_res``. A result of the winner in that cycle settles
  the shadow at once, so it is freed after a good check and held after a bad one.
* ``DISCARD``: the packet lies behind E and is freed.
* ``HOLD``: not now. The channel is offered again after its next wake-up. A head stays
  locked from its offer to the segment update after the answer, so a wake-up in that time
  waits and runs after it. A source register packet is offered again at once when a
  wake-up found it at or before E while its offer was out.

A release starts the store reader (``st_rel``), sends the lane decision when the store
reports the first beat accepted (``st_rel_first``), and sends the packet's check result
after its decision, as the arbiter does on the line lanes. For a packet whose check
passed before the grant the good result follows in the next cycle. For a packet released
with its check open it follows ``arb_res``, and a check that arrives in the cycle of the
grant goes with the release, good or bad. The next decision on the hold lane waits for
that result. Up to 8 releases are in flight, and no candidate is offered while the
release queue is full.

Two structures shorten the path from the release queue through placement to the offer
engine's descriptor read:

* A channel that enters the placement pipeline is not offered in the same cycle. Its
  number is known late, so the offer engine finds the first two eligible channels in
  round-robin order from flops, and the entering channel only chooses between them.
* The oldest record of the release queue, which placement and the frees read when the
  release is finished, is a copy in flops. It is loaded with the record that the read
  pointer moves to, as the writes of that cycle leave it.

A ``gap_rel`` marks its range and every range below it. Hold then releases the head
range, drains the segment above it, and goes on until the marked range is released. Each
release counts ``RANGES_RELEASED``.

Sessions
--------

New-session packets wait in the session store, apart from the segments, so they bound no
range. The store keeps every packet whose check passed for as many channels as switch at
once, up to the 1,024 handles, and never frees one for want of room. Its packet fields sit
in a 1,024-entry RAM by handle. The waiting packets of a channel form a list through a
link RAM, and the channel keeps the head, the tail and the head's first sequence in flops.
A packet below the head is put in front and any other one at the tail, so the head is
always the lowest packet and the start offer needs no search. Pushes are registered once
before this compare.

A switch of a channel runs as follows:

* Drain. The first packet listed for the channel marks it as draining and wakes it. A
  draining channel asks the release of its head range at every operation, as if the gap
  unit had asked it, so the old session's ranges are released and its held packets are
  offered in order.
* Start. Channels are tried round robin. Once ``hold_chan_busy`` of a channel is low, and
  nothing of a session started before is left to place, hold reads the head of its list
  and offers it with ``hold_cand_start`` and ``hold_cand_good`` set. The offer waits while
  a new-session packet of the channel below the head is still in a source register,
  whether its check is open or it is on its way to the store, and is withdrawn when the
  head changes. A new-session packet of the channel whose first sequence is not yet known
  counts as below. While the offer is out, packets of its channel are not taken into the
  store, so the offered packet stays the head until the grant. ``DIRECT`` releases the
  head and marks the channel started. ``HOLD`` is retried after the channel's next
  ``arb_wake``, or at once when an ``arb_wake`` of the channel came between the offer and
  the answer, because that wake may be the one the arbiter waits for. ``DISCARD`` or ``SHADOW`` frees the whole list.
* Placement. At the start grant the rest of the list is handed to a walk, which sends its
  packets to the placement queue, one every three cycles. New-session packets of the
  channel that were decided before the grant and pass their check later go to the
  placement queue as well. The channel stays started until the walk is done and no such
  packet is left in a source register. ``hold_chan_busy`` is high while it is started.

After the start grant the arbiter is back to normal, so a header of a third session is
held with the new-session flag as the first packet of the next switch. Its packet is
listed, not placed with the started session, and the list is free for it at once because
the started session's packets left it at the grant. Its switch drains like any other, so
the started session's held packets are offered in order, and it cannot start before every
packet of the started session is placed. A channel reset hands the list to a walk that
frees it, and appends it to a walk of the channel that is still pending. Walks are served
one at a time, lowest channel first.

``hold_chan_busy`` is high for a channel with a packet in a source register (not a direct
packet and not a new-session one), the placement queue, the placement pipeline, a
segment, its parked runs, the shadow table, the candidate port, or the release queue before its hold lane
decision, and while the channel is started. A ``HOLD`` decision without the new-session
flag raises it in the next cycle.

Resets
------

A channel reset (``arb_chan_clear``) comes from the arbiter once none of the channel's
packets is in a lane. Hold then marks the channel's open held packets and shadows bad, so
their registers free them, frees its shadows and its session packets, marks its queued
placements so they are freed instead of placed, and runs a channel reset operation that
closes every range of the channel and walks its segments to free each packet. The reset
operation waits for a placement of the channel already in the pipeline, so nothing of the
channel is left behind. A datapath ``clear`` returns every handle, segment, range, shadow,
session list and queue to reset in one cycle.

Ports
-----

Sources are numbered A 0, B 1, R 2, recovery 3, fix 4, and five-source buses put source
g at bit g or at ``[g*W +: W]``. The ports that go straight to the store (``src_beat_*``,
``fix_beat_ready``, ``hold_beat_*``, ``sus_*``, ``hold_free_words``) are listed in
``doc/hold_store.rst``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk`` ``rst_n`` ``clear``
     - in
     - 1, 1, 1
     - Clock, asynchronous reset, datapath clear.
   * - ``arb_dec_valid`` ``arb_dec_action`` ``arb_dec_handle``
     - in
     - 4, 4 x 2, 4 x 10
     - Line decisions. An action other than ``DISCARD`` takes the line's ready handle.
   * - ``arb_dec_channel`` ``arb_dec_seq`` ``arb_dec_skip`` ``arb_dec_count``
       ``arb_dec_plen`` ``arb_dec_poff`` ``arb_dec_moff`` ``arb_dec_lenfmt``
       ``arb_dec_seqw`` ``arb_dec_time`` ``arb_dec_flags``
     - in
     - as the lane decision bus
     - Kept with the handle. For ``HOLD`` and ``SHADOW`` the skip is 0 and the sequence is s.
       ``arb_dec_flags[1]`` with ``HOLD`` marks a packet of a new session.
   * - ``arb_dec_winner``
     - in
     - 4 x 10
     - For ``SHADOW``, the handle of the pending winner.
   * - ``arb_dec_first``
     - in
     - 4
     - With ``HOLD``, the packet is the first packet after a reset of a channel without
       state, which starts a promotion.
   * - ``fix_dec_*``
     - in
     - as ``arb_dec_*``, one source
     - Decision for a rebuilt packet (source 4).
   * - ``arb_res_valid`` ``arb_res_bad`` ``arb_res_handle``
     - in
     - 5, 5, 5 x 10
     - The frame check of a kept packet, by source, never before its decision.
   * - ``hold_hdl_valid`` ``hold_hdl_handle``
     - out
     - 5, 5 x 10
     - Ready handle of each source.
   * - ``hold_cand_valid`` ``hold_cand_ready``
     - out, in
     - 1, 1
     - Candidate to the arbiter. The fields hold while ``valid`` waits for ``ready``.
   * - ``hold_cand_release``
     - out
     - 1
     - 1: release the head range, which ends at ``hold_cand_seq``. 0: offer a packet.
   * - ``hold_cand_channel`` ``hold_cand_handle``
     - out
     - 6, 10
     - Channel, and the handle of the offered packet.
   * - ``hold_cand_seq`` ``hold_cand_count`` ``hold_cand_index``
     - out
     - 64, 16, 16
     - First undelivered sequence, messages from it to the packet end, and the index in
       the packet of the first undelivered message.
   * - ``hold_cand_good`` ``hold_cand_start`` ``hold_cand_recovered``
     - out
     - 1, 1, 1
     - Check passed, first packet of a new session (``hold_cand_good`` is then 1), the
       packet came on the recovery line or from hfh_fix.
   * - ``arb_grant_valid`` ``arb_grant_action`` ``arb_grant_handle``
     - in
     - 1, 2, 10
     - Answer to the candidate, two cycles after its transfer.
   * - ``arb_grant_seq`` ``arb_grant_skip`` ``arb_grant_flags`` ``arb_grant_winner``
     - in
     - 64, 16, 3, 10
     - For ``DIRECT``, the lane decision's sequence, skip (counted from message 0 of the
       packet) and flags. For ``SHADOW``, the winner's handle.
   * - ``hold_exp_channel`` / ``arb_exp_value``
     - out / in
     - 6 / 64
     - E of a channel, one cycle later.
   * - ``arb_wake``
     - in
     - 64
     - The channel's E, pending winner or lane count changed.
   * - ``arb_chan_clear_valid`` ``arb_chan_clear_channel``
     - in
     - 1, 6
     - Channel reset done. Hold frees the channel's packets and closes its ranges.
   * - ``hold_chan_busy``
     - out
     - 64
     - The channel has a kept packet of its current session in hold (see `Sessions`_).
   * - ``msg_admit_valid`` ``msg_admit_divert`` ``msg_admit_index`` ``msg_admit_channel``
     - in
     - 6, 6, 6 x 16, 6 x 6
     - Admission reports of the lanes. Lanes 0 to 4 report direct packets of the sources,
       lane 5 the hold lane releases.
   * - ``hold_dec_*`` ``hold_chk_*``
     - out
     - as the lane buses
     - Decision and check result of the hold lane of hfh_msg.
   * - ``rng_*`` ``rng_force_*`` ``gap_rel_*``
     - out, out, in
     - see ``doc/microarchitecture.rst``
     - Ranges to hfh_gap and releases from it. ``gap_rel_ready`` is always high.
       ``rng_force_keep`` marks a force for a parked packet.
   * - ``hold_drop_event``
     - out
     - 1
     - A packet dropped because its channel's parked table has no room for it. hfh_top adds
       it to ``HOLD_DROP``.
   * - ``hold_shadow_lost_valid`` ``hold_shadow_lost_handle`` ``hold_shadow_lost_channel``
     - out
     - 1, 10, 6
     - A shadow or former shadow that the store could not keep, once per packet (see
       `Segments and ranges`_).
   * - ``hold_event``
     - out
     - ``HFH_FX_EV_N`` x 3
     - ``HOLD_OVERFLOW`` and ``RANGES_RELEASED`` for ``fx_event``.

The parameter ``CHANNELS`` (64) sets how many channels keep segments, for formal runs.

Timing
------

``make unit-timing UNIT=hfh_hold`` maps the unit with its store to 540,264 cells
(223,136 um^2, of which 301 macros take 155,252 um^2, 139 of them the parked table).
The worst setup slack is +204.9 ps and the TNS 0.0 ps at the slow corner before placement,
so the 2.78 ns clock is met before wiring. Synthesis took 1,260 s and timing 190 s on a
loaded machine.

The worst path, 66 cells deep, runs from the session store's push channel register
(``u_place/u_session/push_channel_q``) through placement into the offer engine's start
and the read enable of the link RAM (``u_offer/u_link``). It passes through no logic of
the channel pipeline or the parked table.

Status
------

hfh_hold builds, passes the designer smoke tests below and is wired into hfh_top. Every
ordering rule of the interface specification that falls to hold is built. The session
store and the drain are tested only against arbiter models in testbenches (the smoke
test's and that of the unit testbench), which keep no sessions of their own.

The withheld channels, the highest segment taken by a packet at or behind E and the
shadow report are driven by the top-level cases ``promote_wake_higher``,
``promote_fifth_segment`` and ``promote_store_full``. ``promote_fifth_segment`` and
``promote_wake_higher`` pass. Only offers that have not started are withheld, and an offer
of a higher packet that is already on the candidate port when the former shadow's check
passes is answered ``HOLD`` by the arbiter (``doc/arb.rst``, "Promotion"). In
``promote_store_full`` the shadow reports leave hold and end the promotions of their
channels, and a copy that arrives after its first packet failed without a shadow is held
as a first packet, dropped by the full store and reported, so its channel starts again at
its next packet. ``hold_first_held_wake`` drives the withholding for such a packet whose
check passes. No test yet drives a head that was answered ``SHADOW`` and
whose store failure is reported after that answer, nor a shadow that drops the highest
segment beside a full parked table, so those two paths have not run. Such a drop counts
``HOLD_DROP`` once for the segment, not once per packet, so the counter can be low.

The parked runs are driven by the unit tests ``hold_fifth_park``, ``hold_fifth_wait`` (a
second run behind a hole of its own), ``hold_promote_fifth`` and ``hold_span_random`` (one-byte
sequences with many holes), and by the top-level cases ``fifth_hole_plain``,
``fifth_hole_fec``, ``five_ranges``, ``promote_fifth_segment``, ``fec_seven_holes`` and
``fec_seven_holes_server`` (seven holes in one block, all rebuilt, nothing dropped),
``fec_holes_two_blocks`` (six holes in each of two blocks in flight),
``fec_holes_requested_range`` (a requested range kept while a later block parks packets) and
``fec_holes_fail_parked`` (a failed block with six holes, each requested once). The unit
test ``hold_park_runs`` fills the 60 runs of one channel, drops a sixty-first, joins two
runs with one packet and then fills every hole. No directed test sends a packet that
reaches past the run above it, and we have not checked whether the random tests reach it.

Verification
------------

The checker ``dv/checkers/hfh_hold_chk.sv`` is bound to ``hfh_hold``. It asserts that a
take uses the source's ready handle and never one that is withheld, that no handle is
taken while live or freed twice, that live, ready and free handles add up to 1,024 (a
withheld handle counts as ready), that a source register is free or holds a direct packet
at the next kept decision, that an admission queue never takes a fifth packet, that
releases name live handles, that a shadow report names a live handle (``a_lost_live``),
that the candidate holds its fields until taken and only one waits for its grant, that range
events fit the reported state of their slot, that no range starts beyond its end, that
no packet is offered beyond an open range of its channel, that a start offer has a passed
check and is no range release, that a ``HOLD`` decision without the new-session flag and
a placed segment make the channel busy in the next cycle, and that a hold lane check
result follows its decision and comes before the next one. For the segment table it
asserts that a head is taken only from a locked channel with no operation in the
placement pipeline, that the bounds row written in a cycle is never the one read, and
that no channel both offers its head and asks its head range released.

The checker is bound in every run that builds hfh_hold: the unit testbench in
``dv/unit/hold`` (``doc/hold_gap_verification.rst``), the top-level cases, and the smoke
tests below.

``make test TESTS="hold_smoke hold_smoke_random"`` runs the designer smoke tests in
``dv/unit/hold_smoke``, with a small arbiter, gap and hold-lane model in the testbench.
They are not the unit testbench of hfh_hold (``dv/unit/hold``). ``hold_smoke`` is directed
(table below). ``hold_smoke_random`` runs eight channels of 40 packets on two lines with
15 % drops, 5 % bad checks and both lines carrying the same packets, every copy held. It
checks that no hold lane decision of a channel starts below the end of the one before,
that every channel drains to the end of its feed, and that every handle returns. The
seed is ``+seed`` (11 in the make target). Seeds 3, 5, 8, 77, 99, 1234, 4242 and 31337
also passed when run by hand.

.. list-table::
   :header-rows: 1

   * - Step
     - Covers
   * - 1
     - Two held packets placed out of order beyond E, a gap release, release on the hold
       lane in sequence order.
   * - 2
     - A held packet whose check fails leaves no range and no handle behind.
   * - 3
     - A packet at E offered with its check open, its decision and then its check result
       on the hold lane.
   * - 4
     - A fifth range parks the packet and forces a release, and the parked packet is
       placed once the release made room.
   * - 5
     - A channel reset closes every range and returns every handle.
   * - 6
     - Two segments joined by the packet between them (two link writes), a second copy of
       held data freed, one release that drains the joined segment in order.
   * - 7
     - A direct packet diverted by its lane at message 2, offered again and released on
       the hold lane with skip 2.
   * - 8
     - A shadow whose check passes while its winner is pending, kept in the shadow table
       and released on the hold lane after the winner fails.
   * - 9
     - A held heartbeat beyond E bounds a range, the release moves E to its s, and it is
       then offered and discarded without a hold lane decision.
   * - 10
     - A packet that spans one segment and reaches the next merges both, and one release
       delivers it while the spanned packets are discarded.
   * - 11
     - A head answered ``SHADOW`` stays at the head and is released after a wake-up.
   * - 12
     - Four good shadows fill the shadow table, a fifth is placed and answered ``SHADOW``,
       and the winner's good check frees all five.
   * - 13
     - A session switch: the old range is released and its packet delivered, then the
       lower of two new-session packets is offered with ``hold_cand_start`` and the
       other follows.

The test ends by checking that every handle is back (1,019 free and 5 ready). A head
dropped because the store could not keep it is not covered by the smoke tests, because
the smoke testbench cannot fill the store.
