Hold and gap unit testbenches
=============================

``hfh_gap`` and ``hfh_hold`` each have a unit testbench written from the interface
specification, ``doc/gap.rst``, ``doc/hold.rst`` and ``doc/hold_store.rst``, without reading
the RTL. Both are module-based SystemVerilog run on Verilator with the bound checkers of the
units (``hfh_gap_chk``, ``hfh_hold_chk``, ``hfh_hold_store_chk`` and the FIFO, RAM and
skid checkers) and assertions on. Every test writes its verdict to ``build/results`` and
runs in ``make test``. A test fails on any reference mismatch, on an assertion, on a
watchdog and when it checked nothing.

Gap unit testbench
------------------

The testbench in ``dv/unit/gap`` plays the hold unit on ``rng_*`` and ``rng_force_*``,
drives ``fec_busy`` and ``fec_fail_*``, and takes requests and releases with random
backpressure on both ports. As the hold unit, it closes a released range and every open
range below it (by the serial compare at the channel's sequence width) 1 to 12 cycles after
the release transfers.

The reference keeps every one of the 256 slots with its state, bounds, the cycle it became
real, its age, its requests and its last request transfer. It does not predict the cycle of
a decision. It checks every offer against a window instead:

* the earliest cycle, from the timer that allows the offer (``SKEW_WINDOW`` from the
  ``HFH_RNG_REAL`` event, ``FEC_WAIT`` on top for a FEC-waiting range, ``REQ_RETRY`` from
  the last transfer, ``HOLD_TIMEOUT`` and ``GAP_TIMEOUT`` for a timeout release),
* the latest cycle, each timer taken V + 260 cycles after its start, plus the documented
  3 cycles to ``gap_req_valid`` and 2 cycles to ``gap_rel_valid``,
* the retry flag, ``RETRY_LIMIT`` (with 0 releasing at the declaration), the release
  reason, and the request bounds, masked to the profile's sequence width and cut to 65,535.

A slot that waits behind other slots gets one cycle of extra time for every cycle that a
port shows another slot, and 8 cycles for every transfer or withdrawal of another slot,
because the unit serves pending slots in turn. A force is checked against the channel's
oldest real range and must show within 8 cycles plus that extra time. A request or release
of a slot after its ``HFH_RNG_CLOSE`` cycle, or of a tentative, free or released slot, is an
error. A waiting release may fall only when its range closes.

Where the specification leaves the outcome open the reference accepts both. The FEC wait
is optional for a range whose channel changed ``fec_busy`` after it became real or had a
FEC failure after it or within 520 cycles before it. ``gap_fec_mark`` checks the marking
of ranges by a failure report exactly. A force may or may not see events of its channel
from the two cycles before it.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``gap_skew_request``
     - First request inside the skew window bounds, retries up to the limit, release with
       ``HFH_REL_RETRIES``, a one-byte sequence wrapping, a span cut to 65,535.
   * - ``gap_retry_zero``
     - ``RETRY_LIMIT`` 0 releases at the declaration without a request.
   * - ``gap_fec_wait``
     - FEC wait on a FEC channel with ``fec_busy`` high, none on an idle FEC channel or a
       busy channel without ``FEC_EN``.
   * - ``gap_fec_fail``
     - A failure report ends a running FEC wait and makes a range still in skew skip it, and
       a range made real 600 cycles later waits again.
   * - ``gap_fec_mark``
     - A FEC failure report in the cycle of one range's ``HFH_RNG_REAL``, with a second range
       real before it and a third one cycle after it, on a busy FEC channel with a
       3,000-cycle skew window. The first two are requested at their declaration, and the
       third waits for ``FEC_WAIT``.
   * - ``gap_timeouts``
     - ``GAP_TIMEOUT`` during the FEC wait, ``HOLD_TIMEOUT`` shorter than the skew window
       (release at the declaration), ``HOLD_TIMEOUT`` while requested.
   * - ``gap_force``
     - Force of the oldest real range when it is neither the lowest slot nor the lowest
       range, force with only a tentative range, force while the oldest range is released
       and not closed, a third force two cycles after that range closes, and a second force
       while the release port is held.
   * - ``gap_force_span``
     - Forces as hold sends them for a far placement, at 1-, 2- and 8-byte widths with ranges
       that wrap the field. A force in the cycle of a younger range's ``HFH_RNG_REAL``
       releases the older one, and a second force the range across the wrap. A force with
       a tentative head range releases the real range above it, and the head is closed with
       it. A force in the cycle of the channel's first ``HFH_RNG_REAL`` releases that range.
       A force with only a tentative range changes nothing, and the range is requested once
       it is real. Request counts masked to the width and cut to 65,535.
   * - ``gap_close``
     - A waiting request and a waiting release withdrawn by ``HFH_RNG_CLOSE``, the slot
       opened again in the next cycle with fresh timers, tentative and skew ranges closed.
   * - ``gap_update``
     - ``HFH_RNG_UPDATE`` of tentative and real ranges, ``HFH_RNG_REAL`` of a real range,
       an update while the request waits at the port, a two-byte sequence wrapping.
   * - ``gap_backpressure``
     - Requests taken 5 % of cycles and releases 30 %, retry timing from the transfer.
   * - ``gap_many``
     - All 256 slots real within 512 cycles, every slot requested twice and released.
   * - ``gap_clear``, ``gap_reset``
     - ``clear`` (16 cycles) and ``rst_n`` with requests and releases waiting, no offer
       during either, and an event in the first cycle after.
   * - ``gap_random_1`` to ``gap_random_3``
     - 8, 64 and 16 channels, random settings, events, forces, failures and ``fec_busy``
       changes for 150,000 cycles, the third with heavy backpressure.
   * - ``gap_random_reset``
     - As above with datapath clears and hardware resets in mid-traffic.

Hold unit testbench
-------------------

The testbench in ``dv/unit/hold`` drives ``hfh_hold`` on every documented port except the
suspect rows and source 4. It contains a model of the arbiter side that follows the
ordering rules of the interface specification:

* the line decision (direct, shadow of the pending winner, discard behind E, hold
  otherwise) with the source's ready handle, and its beats every other cycle. A line
  follows its packet with 14 idle cycles (10 in the admission tests), so a frame check comes
  at least 8 cycles before the line's next decision. A direct packet may queue behind
  packets of its channel in its own line's lane,
* a source without a ready handle, whose header is discarded as the arbiter does and
  counted as lost (``HOLD_DROP``),
* frame checks two cycles after the last beat, and lane admission reports three cycles
  after a direct decision (later where a test asks), with an optional diversion at a
  given message,
* the diversion epoch of each channel and the lanes' marks, so a direct packet decided
  after a diversion report and before its E write is reported as a follow diversion from
  its skip. The E write can be delayed by a set number of cycles, and candidates of the
  channel are answered ``HOLD`` until it is done,
* E, the pending winner with its d, cancels on a bad winner check, promotion of shadows
  whose check is open or good on a bad winner check, the gap flag after a range release,
  ``arb_wake`` on every change of E, pending winner or lane count, and ``arb_exp_value``,
* the first packet of a channel, where a test asks for one. It carries the session flag,
  and when it fails with shadows E stays at its end and the channel is promoted, as in the
  arbiter notes (Promotion): every candidate is answered ``HOLD`` until a passed offer
  comes with no promoted shadow still open, which is granted ``DIRECT`` from its own
  sequence with the session flag, and E becomes its end. A promoted shadow that fails or
  is reported lost leaves the promotion, and with none left the channel has no state. Its
  next line packet is then a first packet from its own first message, and a held packet
  still offered is answered ``DISCARD``,
* shadows that the store cannot keep. A test can fill the store until no line finds a
  page, and every shadow decided after that must be reported on
  ``hold_shadow_lost_valid``. The model then no longer counts the reported handle as a
  shadow of its winner, as in the arbiter notes (Promotion),
* a heartbeat winner, where a test moves E to a heartbeat's sequence and later applies its
  check. A copy of its span [d, s) is decided ``HOLD`` behind E, candidates that overlap the
  span are answered ``HOLD`` while the heartbeat is pending, and a bad check returns E and
  the gap flag to their earlier values,
* the answer to every candidate two cycles after it transfers, from the same rules.
  An offer with ``hold_cand_good`` 0 whose check arrived in its transfer cycle or earlier
  is answered ``HOLD``, as the arbiter does,
* the hold lane, which pairs each decision with its released beats and reports its
  admission, with random ``hold_beat_ready``,
* a gap unit that releases a real range a set time after it became real. In the span tests
  and the fifth-segment tests it also answers each ``rng_force`` 5 cycles later with a
  release of the channel's oldest range that was real by the force cycle, unless that range
  was released already. ``hold_fifth_wait`` leaves every force unanswered, as the gap unit
  does for a range that waits for FEC,
* where a test asks, the pending winner's handle on ``arb_dec_winner`` of every line decision
  of its channel, not only on ``SHADOW``, because the field is free for the other actions,
* two timing locks. The wake lock holds the last hold lane beat of a packet of one channel,
  and the channel's next offer (a start offer, or one whose check has passed) until both
  wait, then takes the offer and the beat 0 or 1 cycles later, so the
  ``arb_wake`` of the lane count comes between the offer and its ``HOLD`` answer or with it.
  The offer lock holds the offer that the model will answer ``SHADOW`` until it transfers a
  set number of cycles (from -2 to 3) after the decision of a given line packet.

Every channel has a sequence width of 1 to 8 bytes and a field value for reference
sequence 0. The reference counts sequences without wrapping and the ports carry the field,
masked to the width. Sequences read from the ports (candidates, ranges, hold lane
decisions and cancel ends) are taken as the reference sequence nearest to E, or to the
offered packet's s, by the serial compare.

The arbiter model applies the frame checks of every line before the decisions of the same
cycle, as hfh_arb does, so a copy is never decided ``SHADOW`` in the cycle that its
winner's check arrives. It also keeps the sessions of each channel:

* a packet of an unseen session is decided ``HOLD`` with the new-session flag
  (``arb_dec_flags[1]``), a packet of a third session while one waits is discarded, and a
  packet of the previous session is discarded,
* the first good check of a waiting session commits the switch, and the channel drains
  while E still counts the old session,
* a start offer (``hold_cand_start``) is granted ``DIRECT`` with the session flag when no
  winner is pending and no packet of the channel is in a lane, and E becomes the packet
  end,
* a packet of a third session decided after the start grant waits for a switch of its
  own, which drains the started session first.

The reference derives the ranges of a channel from E and the held packets whose check
passed, and checks:

* every candidate against its packet (first undelivered sequence, count, index, check
  state, recovered flag), that no packet is offered beyond E or ahead of a lower held
  packet, and that a release names the head range,
* every hold lane decision against the grant and every released beat against the beats
  written for that handle, and every hold lane check result against the packet,
* the ranges reported on ``rng_*`` against the reference ranges at quiet points,
* the delivered sequence of every channel, which must rise without repeats and may jump
  only with the gap flag,
* at every line decision, the admission queue rule of ``doc/hold.rst``: with 5 direct
  packets of the source waiting for their admission report and the newest of them in the
  source register, ``hold_hdl_valid`` of the source must be low, and otherwise high.
  Within 4 cycles of an admission report of the source either value is accepted. No more
  than 5 direct packets of a source may wait,
* at every placement of a held packet whose check passed, the span rule of
  ``doc/hold.rst``: a force is expected when the packet's end lies a quarter of the
  sequence space or more, and less than half, ahead of E. The directed span tests compare
  the forces seen with those expected, and check at every force that each reference range of
  the channel was already reported real,
* in the admission and span tests, that every message skipped by a gap flag had no good
  kept copy whose check passed 30 cycles or more before the release,
* that a held packet is freed only as ``doc/hold.rst`` lists. A copy whose messages beyond
  E are all held already may be freed at its placement or kept, because the other copy can
  leave its segment before that placement, and both outcomes are accepted. A packet
  that touches none of the channel's four segments is parked and placed later, or dropped
  when the channel already has a parked packet. The directed tests compare the outcome
  exactly, and in ``hold_span_random`` the reference accepts either,
* that a held packet with undelivered messages is never freed, and at the end of every
  test that no range is open, ``hold_free_words`` is 8,192, and a sweep of direct packets
  on the four lines is handed every handle but the one kept ready for source 4,
* that every hold lane decision is followed by exactly one check result before the next
  decision, good for a packet whose check passed before its grant,
* that a start offer names the lowest new-session packet whose check has passed, with no
  lower new-session packet still open, and comes only while no old packet is held,
* that during a promotion no packet is offered beyond E, and the granted one is not above a
  held packet whose check passed more than 8 cycles before. No offer may lie above a
  former shadow whose check passed, except one that transfers in the cycle of that check
  or the next, because it was on the port when hold took the check. The model answers
  such an offer ``HOLD``,
* that every ``hold_shadow_lost_valid`` names a shadow decided while the store was full,
  comes once per packet, not more than 2 cycles after the packet's own bad check or its
  winner's good check, and before its winner's check when the shadow ended 40 cycles or
  more before it. The reported handle must not be a ready handle of any source until
  the packet's own check,
* that ``hold_chan_busy`` is high three cycles after a ``HOLD`` decision without the
  new-session flag while the packet is still kept, and equals the reference at every
  quiet point: a held packet with its check open or messages beyond E, a shadow of a
  pending winner, or a release not yet decided on the hold lane.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``hold_gap_release``
     - Two held packets beyond a lost one, the gap release, release in order with one gap
       flag, ``RANGES_RELEASED``.
   * - ``hold_fill``
     - A late copy on the other line fills the range, no gap flag.
   * - ``hold_bad_held``
     - A held packet that fails frees its span, which joins the range below.
   * - ``hold_open_check``
     - A packet held behind an open winner offered with its check open, released on the
       hold lane with its check result after, once good and once bad.
   * - ``hold_five_ranges``
     - Four ranges and a fifth packet, which is parked. ``rng_force`` releases the oldest
       range, the parked packet is placed and delivered, and no drop is counted.
   * - ``hold_fifth_park``
     - A sends 3, 5, 7, 9 and 11 with 2 never sent. 11 is parked, the force releases the
       range of 2, and once B sends 4 to 12 every message from 3 is delivered with one gap
       flag and no drop.
   * - ``hold_fifth_wait``
     - The same with the force unanswered. 11 stays parked, 13 needs a fifth segment too and
       is dropped with one drop event on ``hold_event`` or ``hold_drop_event``, B's 4 joins two segments and 11 is
       placed. R's 2 and B's 13 then fill the holes, so every message is delivered without
       a gap flag.
   * - ``hold_session_wake``
     - Six channels at E = 3 with 3, 4 and 6 on A, then four packets of a new session. The
       switch releases the range of 5 and 6 leaves on the hold lane. The start offer is
       answered ``HOLD`` with the wake of the lane count between the offer and the answer
       or with the answer, and the session must still start.
   * - ``hold_offer_wake``
     - Four channels where a held packet at E is offered with its check passed while the
       channel's previous packet is on the hold lane, answered ``HOLD`` with the wake between
       the offer and the answer or with it, and must still be delivered.
   * - ``hold_shadow_offer_leak``
     - Twelve channels where A's and B's copies of 5 are held behind 4 in the recovery lane,
       with A or B sending first. One is released with its check open, and the other,
       offered from its source register, is answered ``SHADOW`` from 2 cycles before to 3
       cycles after the decision of R's duplicate 3-4, whose ``DISCARD`` names the pending
       winner. ``HOLD_FREE`` must be back at 8,192 after each channel.
   * - ``hold_shadow_promote``
     - A bad winner whose shadow is still arriving, the shadow promoted and delivered.
   * - ``hold_shadow_good_early``
     - A shadow whose check passed before its winner failed, kept and delivered.
   * - ``hold_divert``
     - A direct packet diverted at message 2 and released from hold with skip 2.
   * - ``hold_chan_reset``
     - ``arb_chan_clear`` frees the held packets and closes the ranges of the channel.
   * - ``hold_clear``
     - A 16-cycle datapath clear with packets held, ranges open and a hold lane release
       under backpressure, no output during the clear, and new packets right after it.
   * - ``hold_random_1``, ``hold_random_2``
     - 8 channels on two lines and 16 channels on three lines with losses and bad checks,
       the second with hold lane and candidate backpressure.
   * - ``hold_shadow_head``
     - A head offered while the winner that covers it is open is answered ``SHADOW`` and
       stays. The winner fails, a late copy fills the hole below, the head is delivered.
   * - ``hold_span``
     - A packet that spans a whole segment, placed after and before the spanned packet,
       and one that spans two segments. No drop and no force.
   * - ``hold_shadow_full``
     - Five good shadows of one open winner, one more than the shadow table holds. A bad
       winner delivers all five, a good one frees them.
   * - ``hold_chan_reset_open``
     - Channel reset with a good held packet, an open range and a held packet still
       arriving, whose check comes after the reset.
   * - ``hold_reset``
     - A 5-cycle hardware reset with packets held, ranges open and a release under
       backpressure, then new packets from the first cycle after it.
   * - ``hold_session_switch``
     - A switch with an old held packet beyond a range: the range is released, the old
       packet delivered, then the lower of two new-session packets starts the session and
       the other follows. A late copy of the old session is discarded.
   * - ``hold_session_fail``
     - A failed new-session packet is forgotten, a third session is discarded while the
       next one waits, and that one switches with nothing old held.
   * - ``hold_rank_order``
     - Four single-message segments of one channel placed in four arrival orders, every
       range event checked as it comes, and head releases one at a time in sequence order.
   * - ``hold_follow``
     - Two direct packets of one line diverted back to back. The second is decided after
       the first one's report and before its E write, which comes 30 cycles after the
       report, so it is a follow diversion held from its skip (1). Both leave on the hold
       lane in order with no gap flag. A second pair has a bad check on the follow packet,
       which hold frees, and a later copy fills its place.
   * - ``hold_session_many``
     - All 64 channels wait for a switch at once while the hold lane is stalled, 16 of them
       with a second, lower new-session packet and one with 12 more. No new-session packet
       is freed, and every channel starts with its lowest packet once the lane runs.
   * - ``hold_session_third``
     - A third-session packet decided while a packet of the started session still has its
       check open. It waits for its own switch and starts after the started session has
       drained.
   * - ``hold_open_check_grant``
     - A held packet offered with its check open transfers two cycles before its bad check,
       so its ``DIRECT`` grant and ``arb_res`` come in the same cycle. The hold lane check
       result must be bad, and a later copy fills the range.
   * - ``hold_random_follow``
     - 4 channels on two lines with losses, bad checks and a diversion in 30 % of direct
       packets, each E write 40 cycles after its report, and the hold lane ready 60 % of
       cycles. Direct packets decided in that window become follow diversions.
   * - ``hold_admit_queue``
     - Eight short direct packets back to back on one line, reported 400 cycles late. Five
       wait (four queued and one in the register), the sixth to eighth find no ready
       handle and are lost. Copies on another line are held while the lane lags and fill the
       hole with no gap flag. On a second channel nothing refills the lost packets, and a
       later packet is held beyond a range over them, released with one gap flag.
   * - ``hold_admit_lines``
     - All four lines at once with late reports of 150 to 330 cycles, nine packets each,
       a diversion inside the queue (later packets of its channel follow it) and a bad
       check on a queued packet. Every lost packet is sent again on another line, and every
       channel is delivered with no gap flag.
   * - ``hold_admit_random``, ``hold_admit_random_8``
     - 6 channels on three lines with losses, bad checks, diversions in 10 % of direct
       packets, admission reports 3 to 402 cycles late and the hold lane ready 70 % of
       cycles, with seeds 44 and 8.
   * - ``hold_span_force_1``, ``hold_span_force_2``, ``hold_span_force_8``
     - One channel with a 1-, 2- or 8-byte sequence field that wraps 20 messages above the
       first E. A packet whose end is one below a quarter of the space ahead of E forces
       nothing, and one exactly a quarter ahead forces the release of the range below it.
       A far packet above two ranges whose younger one is the head releases both. A second
       far packet forces again. A far packet placed while the packet bounding the head range
       is still arriving releases the range up to it. A far packet alone forces the release
       of the range that its placement opened.
   * - ``hold_span_random``
     - 4 channels with 1-byte sequence fields on two lines with 25 % losses and 5 % bad checks,
       ranges released by the gap model only after 6,000 cycles, so held spans reach a
       quarter of the space and forces release them. The gap model answers every force.
       The number of forces is printed but not compared with the reference, because E can
       move between a check and the placement that follows it.
   * - ``hold_first_promote``
     - A first packet fails with one shadow that passed and one still open. Both are held at
       or behind E with no range, the lower one is granted with the session flag once its
       check passes, the other is freed, and a packet held during the promotion follows. Then a
       single shadow granted from behind E.
   * - ``hold_beat_copy``
     - A copy of a heartbeat's span held behind E, offered and answered ``HOLD`` while the
       heartbeat is pending, then delivered after a bad heartbeat check and discarded after
       a good one, with the gap flag on the next message.
   * - ``hold_store_drop``
     - Held packets of one channel fill the store to 7 free pages. The head of another
       channel then finds no page and is dropped with ``HOLD_OVERFLOW`` and a forced
       release, and the next packet, which overlaps the dropped one, is delivered from its
       own first sequence after one gap flag.
   * - ``hold_shadow_lost``
     - Held packets of one channel fill the store until a probe packet on any line finds no
       page. A first packet then fails with one lost shadow and with three lost shadows
       whose store reports can meet, and the channel's next packet is a first packet. An
       ordinary winner passes or fails after its shadow is reported, and a lost shadow fails
       its own check. A shadow freed by its winner's good check while it still arrives is
       never reported, and a shadow promoted while it still arrives is reported and ends
       the promotion with no state.
   * - ``hold_promote_wake``
     - A first packet [1, 9) fails while its copy still arrives and seq 9 is held at E. The
       failed packet's admission report wakes the channel from 8 cycles before to 7 cycles
       after the copy's good check, so a wake-up can be in the placement pipeline when the
       check comes. The copy must be granted as the first packet before seq 9.
   * - ``hold_promote_wake_stall``
     - As ``hold_promote_wake`` with the candidate port ready in half of the cycles, as the
       arbiter takes no candidate in a cycle with a line event.
   * - ``hold_first_held_wake``
     - A first packet [1, 9) fails with no shadow while its cancel waits in lane A, so B's
       later copy is held as the first packet of a promotion (``arb_dec_first``), and seq 9
       from R is placed before the copy passes. The lane's report wakes the channel from 8
       cycles before to 7 cycles after the copy's good check. The copy must be granted
       first.
   * - ``hold_promote_fifth``
     - A first packet fails while its channel holds four runs beyond E, on two channels
       beside a parked run, with its shadow passed before or still arriving. The shadow is
       granted first, and copies of the holes follow with no gap flag.

``hold_admit_random`` also passed with seeds 1, 2, 3, 5, 13, 77, 99 and 123, and
``hold_span_random`` with seed 7, when run by hand.

Top-level cases
---------------

With ``rtl/hold/hfh_hold.v`` in the top file list, the top-level testbench
(``doc/testbench.rst``) runs the hold, gap and request cases of ``dv/tests/cases`` under
the rules of "Ordering with the hold store". The checker does not predict release cycles.
It binds every output message to the frame that carried it and checks the outcome against
what had arrived and what had been sent (``doc/verification.rst``, "Rules with the hold
store"). For sessions it also follows the switch in header and check order: wait for the
first good check of the new session, drain the old one, then start at the lowest held
new-session packet whose check passed. A packet of the previous session, and a packet of a
third session that arrives while a new one waits, must never be delivered. A heartbeat or
end of session decided while the channel holds packets excuses no early release.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Covers
   * - ``shadow_bad_winner``
     - B trails A by less than a frame, so B's copy is A's shadow. A's winner fails after its
       messages went out, the cancel record follows and the shadow leaves on the hold lane.
   * - ``shadow_still_arriving``
     - The winner fails while its shadow is still arriving, so the shadow is promoted with
       its check open. Where the shadow fails too, R's later copy fills the range.
   * - ``shadow_good_early``
     - A shadow whose good check comes while its longer winner is pending is kept and
       released when the winner fails.
   * - ``wrap_session_gap``
     - A range open across the wrap of a 1-byte sequence and across a session change of an
       8-byte one, with B lagging into the new session.
   * - ``session_third_wait``
     - B's copy of a new session's first packet fails while A's copy is still arriving, and
       B's next packet is of a third session. That packet is dropped, A's copy starts the
       session, and B's failed copy alone leaves the channel unchanged.
   * - ``heartbeat_held``
     - Heartbeats and an end of session beyond E while the channel holds packets, the end
       of session just before a session change, and a heartbeat with nothing held that
       moves E at once.
   * - ``race_release``, ``race_release_backpressure``
     - A held release in the lanes while the channel's next packets arrive direct, without
       and with sink backpressure and stalls.
   * - ``corrupt_hold``
     - Corrupted session, count and sequence fields with bad checks while the channel holds
       packets behind a range.
   * - ``tentative_fail``
     - The packet that opened a tentative range fails while a good later packet is held.
   * - ``hold_overflow``
     - A 110,000-cycle sink stall with maximum-size packets fills the store.
   * - ``range_timeout``, ``five_ranges``
     - Release by ``GAP_TIMEOUT``, and a fifth range on one channel forcing a release.
   * - ``held_resets``
     - Channel, datapath and hardware resets with packets held, a transfer on every line and
       APB in the first cycle after the datapath and hardware resets.
   * - ``chan_reset_inflight``
     - A channel reset while a reply is being delivered and the FEC rebuild of the same
       range is in progress.
   * - ``latency_hold_return``
     - A channel leaves hold and returns to the direct lane, with the 12-cycle latency
       measured on every direct packet (``make latency``).
   * - ``reply_late_copy``, ``reply_after_fec``
     - A reply that arrives after B's late copy, or after a FEC rebuild, filled the range is
       a late duplicate.
   * - ``retry_exhaust``, ``rate_limit``, ``req_backpressure``, ``dp_reset_request``,
       ``hw_reset_request``
     - Retries up to ``RETRY_LIMIT`` and the release after them, ``REQ_RATE`` under a loss
       burst on eight channels, ``m_req_tready`` high one cycle in ten, and a datapath and
       a hardware reset during a request frame. tshark checks every captured request
       frame.
   * - ``request_latency``
     - Requests of four channels declared close together with ``m_req`` always ready and
       ``REQ_RATE`` shorter than a frame, measured against 32 cycles by
       ``make request-latency``.
   * - ``hold_soak``, ``hold_soak_stall``
     - Random shadows, bad checks, losses, requests with lost answers, heartbeats and
       session changes with backpressure, ending with ``HOLD_FREE`` at 0x2000. The second
       adds corrupted fields, skews of both signs, doubled answers and sink stalls.
   * - ``counters_hold``, ``stale_irq``
     - Every counter read back against the checker's bounds, and stale detection with its
       interrupt.

Not covered
-----------

At the top level:

* The exact cycle of a release, a request or a retry. The checker compares each with the
  earliest cycle at which it is allowed, and a release that comes late is seen only as a
  held packet never delivered by the end of the run.
* Whether a channel holds packets when a heartbeat arrives is judged from the output, so
  a channel that holds only shadows or packets freed later is taken as not holding.
* A good copy lost because a 1- or 2-byte sequence fell half the sequence space behind E
  is excused as the specification's serial compare, not flagged.

In the unit testbenches:

* The suspect row ports and the fix source (source 4) of ``hfh_hold``. The store's own
  smoke test covers them.
* Sequence wrap in hold beyond the span tests. The arbiter model compares sequences
  without wrapping, which is exact while every sequence lies within half the space of E,
  and the other tests run with 8-byte sequences.
* The admission queue of the fix source, and a span force from a packet that is dropped at
  placement (a fifth range or a store failure) or from a diverted packet.
* Diversion E writes at other delays than those of ``hold_follow`` (30 cycles) and
  ``hold_random_follow`` (40 cycles). The plusarg ``+write_delay`` of
  ``hold_random_follow`` sets another delay, which make does not run.
* Whether a packet that the store could not keep was placed before its store report.
  ``hold_store_drop`` checks only the outcome at the ports, which is the same either way.
* A channel without state, except after a failed first packet. The hold testbench's
  model starts a channel with E set and marks its first packet only where a test asks. A
  channel without state whose next packet cannot go direct is modelled, but no test
  drives it.
* A shadow that the store cannot keep while it is offered and answered ``SHADOW``, or one
  dropped at its placement after its winner failed. ``hold_shadow_lost`` fills the store
  only before the shadows are decided.
* Whether ``hfh_arb`` answers ``HOLD`` to an offer that meets a promoted shadow's good
  check, as the model does. Hold cannot withdraw an offer already on the port.
* Heartbeats on the lines. The model moves E for a heartbeat by a test's call, as the
  arbiter did before a heartbeat beyond E was always held, so ``hold_beat_copy`` drives a
  case the arbiter no longer makes, and a heartbeat held with count 0 is not driven at the
  hold unit.
* Where the FEC exception of a forced release for a fifth segment is decided. The gap
  testbench has no test of it, because the split between hold and gap is not stated at
  their ports. ``hold_fifth_wait`` only leaves the force unanswered.
* Which event counts the drop of a second packet that needs a fifth segment.
  ``hold_fifth_wait`` accepts any ``hold_event`` count but ``RANGES_RELEASED``, and
  counts the drop on ``hold_drop_event`` too.
* Exact cycle counts. Both testbenches check documented windows only.
* The gap unit's scan cancellation and its request bounds re-read after an update are
  seen only through the port windows.
