Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who
worked concrete cases through it. A second set of cases came from a later reading of the
plan and the requirements. Each fault below held for the plan. The last column names the
test or run that covers it. Where that test does not exist yet, because the unit it needs
is not built, the table says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 35 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1. A lagging line's copy of the old session flips the session back, so E falls back and messages repeat.
     - Data corruption
     - Keep current and previous session, drop previous-session packets, switch only on a session not seen before.
     - ``arb_session_lag`` (unit), ``top_session_lagging``. The hold part (old ranges drained first): ``arb_session_hold`` (unit), ``hold_session_switch`` (unit), ``top_wrap_session_gap``, ``top_session_third_wait``, ``top_session_third_started``, ``top_session_all_channels``. Requests built while the old session drains: ``top_session_drain_request``.
   * - R2. A winner fails while its shadow is still arriving, so the range opens needlessly and the shadow leaks hold space.
     - Wrong output, then hold exhaustion
     - Promote the oldest shadow whose check is open or good, the next if it fails, free the rest.
     - ``hold_shadow_promote`` (hfh_hold unit test) and the designer test ``hold_smoke``. At the top, ``top_shadow_still_arriving``, ``top_shadow_bad_winner`` and ``top_shadow_good_early``. ``top_late_bad_fcs`` covers a bad winner without a shadow.
   * - R3. A cancel of a partly skipped winner retracts good messages.
     - Wrong output, duplicates
     - The pending winner keeps d = E at admission. Cancel [d, s+c) and roll back to d.
     - ``arb_partial_cancel`` (unit), ``top_partial_skip_cancel``.
   * - R4. A channel reset stalls every line and loses a cancel.
     - Data corruption
     - A channel reset leaves TREADY alone, lets in-flight packets finish and resolve, drops new traffic, then clears.
     - ``arb_chan_reset`` (unit), ``top_reset_traffic``, ``top_reset_apb_access``, ``syn_chan_clear`` and ``fix_chan_clear`` (units). With packets held and a reply in flight: ``top_held_resets``, ``top_chan_reset_inflight``, ``top_dp_reset_request``.
   * - R5. A finished block takes a slot again for its late parity.
     - Target missed
     - Keep the last finished block per channel and discard its positions and older ones.
     - ``syn_late_parity`` (unit), ``syn_stress_1`` to ``syn_stress_6`` (designer tests with four slots in use), ``top_fec_late_parity``.
   * - R6. A direct packet overtakes its channel's hold release.
     - Wrong output (order)
     - Count each channel's packets inside the message unit and send nothing of that channel direct on another lane while it is non-zero.
     - The count and lane rule are built (``arb_decide``, ``top_pending_hold``). The hold release cases: ``top_race_release``, ``top_race_release_backpressure``, ``top_latency_hold_return``. A packet decided direct before its channel's diversion took effect: ``top_divert_follow``.
   * - R7. A corrupted copy changes state before its frame check and silences the channel.
     - Hang
     - State opened by a packet is undone by its bad check, rollback uses the saved d, and the radio FEC header has a CRC and the venue fields.
     - ``arb_corrupt`` (unit), ``rx_radio`` (unit), ``top_corrupt_fields``, ``top_fec_suspect`` (bad R copies kept as suspects).
   * - R8. The 12-cycle target is missed when two lines carry different first copies through one direct path.
     - Target missed
     - One direct lane per source, interleaved beat by beat, whole-message admission per lane.
     - ``top_unique_first_copies``, ``make latency``.
   * - R9. Two cascaded byte shifters leave no slack in the 12 cycles.
     - Target missed
     - The receiver passes raw beats with the payload offset, and the message unit shifts once.
     - ``top_vlan_offsets``, ``msg_offsets`` (unit), ``make latency``.
   * - R10. One header decision per cycle queues simultaneous headers.
     - Target missed
     - All line headers of a cycle are decided in parallel with a fixed latency, in line order for one channel.
     - ``arb_same_cycle`` (unit), ``top_same_cycle_headers``.
   * - R11. A second block freezing while the rebuild datapath is busy waits.
     - Target missed
     - None to the datapath, whose size the requirements fix. See S6 below.
     - ``fec_first_beat_four`` and ``fec_first_beat_worst`` (``make fec-figures``), ``fix_smoke_fec_burst``.
   * - R12. Radio parity frames exceed 1,518 bytes.
     - Data corruption
     - Radio frames up to 1,536 bytes, a 16-byte FEC header, no VLAN tag or IP options on R.
     - ``rx_radio`` (unit), ``top_radio_max``, ``syn_smoke`` and ``syn_stress_*`` (1,536-byte parity frames on R).
   * - R13. The slow path takes 32 to 64 cycles per column.
     - Target missed
     - Two columns interleaved per solver lane, four positions per cycle in Chien and Forney.
     - ``kes_era_slow_path`` (``make fec-figures``), ``kes_e0_t8``, ``kes_e14_t1`` (units), ``kes_smoke``.
   * - R14. R headers pull the position tracker back behind A and B.
     - Target missed
     - An R header sets the tracker only when it is invalid or behind.
     - ``syn_ab_lead``, ``syn_ab_lead_blocks`` (units), ``top_fec_radio_lead``. See S5 below.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 35 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1. A bad frame whose session field is corrupted switches the session, and the restore of E alone leaves the good session as the previous one, so the channel falls silent.
     - Hang
     - A session switch is undone when the switching packet's check fails (sessions and E). With the hold store, the first packet of an unseen session is held until its check is good.
     - ``arb_corrupt`` (unit), ``top_corrupt_fields``, ``top_review_corrupt_session``, ``top_ce1_session_cancel``. The held form: ``top_corrupt_hold``.
   * - S2. A failed frame's count opens a false range whose end lies far ahead, and releasing it drops good packets.
     - Data loss
     - A failed frame's s + c is never used. A range end comes from a later packet with a good check.
     - ``arb_corrupt`` (unit), ``top_corrupt_fields``, ``top_review_corrupt_count``. hfh_hold forms ranges only from packets whose check passed (``hold_bad_held`` unit test). At the top with ranges: ``top_corrupt_hold``.
   * - S3. Withdrawing a tentative range when its opener fails leaves a real gap with no owner.
     - Hang
     - A range is tied to every held packet beyond it, any good check makes it real, and it is withdrawn only when none remains.
     - Protocol model ``ordering.m``. hfh_hold reports a range only once a held packet beyond it passed its check, so no range is withdrawn (``hold_open_check``, ``hold_bad_held`` unit tests). At the top: ``top_tentative_fail``.
   * - S4. A datapath reset cuts a message or request frame in the middle.
     - Data corruption
     - The block stops admitting packets, finishes every open message and frame, and only then clears and lowers TREADY.
     - ``msg_quiesce`` (unit), ``csr_dp_reset`` (unit), ``top_reset_traffic``.
   * - S5. When the radio leads, A and B copies of packets it lost never enter the syndromes.
     - Target missed (FEC)
     - Keep the first and end sequence of each known position of a live block, and place an A or B packet behind the tracker where it meets a neighbour's boundary.
     - ``syn_radio_lead`` (unit), ``syn_stress_*``.
   * - S6. A second block waits about 237 cycles for its first rebuilt beat against 64.
     - Target missed
     - A newly frozen block interrupts the rebuild at a word boundary, with a rebuild buffer, word index and CRC state per slot.
     - ``fix_preempt`` (unit), ``fec_first_beat_four`` (``make fec-figures``).

Later cases
-----------

These faults were found in the built design by reasoning, by the pipeline model or by a
new unit test, and the rules were changed before the RTL. Each was worked through the
interface specification again before the fix.

.. list-table::
   :header-rows: 1
   :widths: 30 10 35 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1. The first packet after a reset wins on A and fails its check after its messages went out. B's copy was dropped as a duplicate, so the channel restarted at a later packet and the messages of that packet were lost.
     - Data loss
     - Every pending winner takes shadows. A failed first packet with a shadow starts a promotion, which grants the lowest shadow whose check passed as the first packet, with the session flag and no gap flag.
     - ``arb_promote``, ``arb_promote_next``, ``arb_first_shadow`` (unit), ``hold_first_promote``, ``top_first_shadow_chan_reset``, ``top_first_shadow_dp_reset``.
   * - L2. A heartbeat moves E, the copy of its skipped span arrives, and the heartbeat fails. The copy had been dropped, so the span was requested and released with the gap flag.
     - Data loss
     - A copy of a pending heartbeat's span is held behind E and decided again after the heartbeat's check.
     - ``arb_beat_span``, ``hold_beat_copy`` (unit), ``top_heartbeat_shadow``.
   * - L3. A first packet after a reset is diverted at its first message. The held rest was delivered without the session flag.
     - Wrong output
     - The diversion starts a promotion, so the rest is granted as the first packet.
     - ``top_first_packet_divert``, ``arb_random_3``.
   * - L4. A line heartbeat beyond E moves E while a packet of the channel is in a line lane, and that lane's diversion moves E back. The span opened again as a range that no packet was missing from, with a needless request and a gap flag.
     - Wrong output
     - A heartbeat beyond E is held while a packet of its channel is in the lane of line A, B, R or recovery.
     - Pipeline model ``arb_pipe.m`` (counterexample CE4 without the rule), ``arb_beat_lane``, ``arb_divert_gap`` (unit), ``top_heartbeat_lane_divert``.
   * - L5. Three lines add maximum-size copies at line rate, the engine falls behind and a ring is overrun during an add. The words already added stayed in the slot while the position was erased.
     - Invariant broken (a position enters the syndromes once)
     - An add begins only when it and every running add can finish before their lines reach them, and a record that would be overrun before its add starts is dropped whole.
     - ``syn_overrun``, ``syn_overrun_mid`` (unit), assertion ``a_whole_copy``.
   * - L6. The first packet after a reset cannot go direct because the failed first packet's cancel record still waits in its lane. B's good copy was dropped, and the next packet restarted the channel with the session flag.
     - Data loss
     - A first packet that cannot go direct is held and starts a promotion, so it is granted as the first packet once the lane is clear.
     - ``arb_first_held`` (unit), ``top_first_failed_copy_held``.
   * - L7. A heartbeat or end-of-session packet beyond E moved E at once, so the slower line's copies of the skipped messages were dropped as duplicates.
     - Data loss
     - A heartbeat or end-of-session packet beyond E is always held with count 0, and the span before it is a range like any other.
     - ``arb_beat_beyond`` (unit), ``top_heartbeat_beyond_e``.
   * - L8. A packet that needed a fifth range of its channel was freed uncounted, and its forced release could take a range that FEC was about to rebuild.
     - Data loss
     - The packet is parked in one of its channel's 60 parked runs and placed again when the channel has room for another range. The forced release spares a range that waits for FEC or a reply, and a packet that would be a sixty-first run counts ``HOLD_DROP``.
     - ``hold_fifth_park``, ``hold_fifth_wait`` (unit), ``top_fifth_hole_plain``, ``top_fifth_hole_fec``.
   * - L9. Many one-message packets behind a stalled output filled the lane's 32-entry done-token queue, and the 16-beat input queue then dropped a beat.
     - Data loss
     - A direct packet reserves its done token at load. A packet that finds 31 tokens waiting is diverted from its first message and finishes without a token.
     - ``top_lane_small_stall``, ``top_lane_small_stall_ab``, assertion ``a_input_drop``.
   * - L10. A slow-path column with n - k - e odd was released with a wrong correction, so a suspect radio packet went out with its corrupted bytes.
     - Wrong output
     - The solver runs one iteration per syndrome left after the erasures and fails a column when 2L > n - k - e.
     - ``kes_odd_fail``, ``kes_odd_correct`` (unit), ``top_fec_slow_suspect_odd``.
   * - L11. A wake that came while a session start offer waited for its answer was lost, so the new session's packets stayed held.
     - Stall
     - Hold retries the offer after a ``HOLD`` answer when a wake came in between.
     - ``hold_session_wake`` (unit), ``top_session_drain_wake``.
   * - L12. A datapath reset cleared the block while a delivered packet's frame check was open, so a failed packet's messages were never cancelled.
     - Wrong output
     - The clear waits for every receiver to finish its frame and for every lane to send its cancel records.
     - ``msg_quiesce_check`` (unit), ``top_dp_reset_open_check``.
   * - L13. The stale window ignored ``STALE_TIMEOUT`` writes, a sequence width field outside 1 to 8 gave different widths in the receiver and the arbiter, and a late finish report moved a channel's finished-block record back.
     - Wrong output
     - A ``STALE_TIMEOUT`` write restarts every window, a width outside 1 to 8 is 8 everywhere, and an older finish report leaves the record alone.
     - ``csr_stale_write``, ``rx_seq_width``, ``rx_seq_width_r``, ``syn_older_finish`` (unit), ``top_stale_timeout_write``, ``top_seq_width_wide``, ``top_fec_finished_order``.
   * - L14. L3 again, while a session switch waits or drains: the diversion cannot start a promotion, and the held rest went out without the session flag.
     - Wrong output
     - The session flag stays pending for the channel's next delivered message.
     - ``top_first_divert_session_chan``, ``top_first_divert_session_dp``.
   * - L15. A promoted shadow passed its check a few cycles before hold placed it, and a wake in between let hold offer a higher held packet, which was granted as the first packet. The shadow's messages were lost without a gap flag.
     - Data loss
     - Hold withholds a channel's head offers and range releases while a former shadow whose check passed is on its way to its segment. The arbiter answers ``HOLD`` to an offer decided in the cycle of a promoted shadow's good check, or of the bad check that starts a promotion, or in the next cycle, and to the candidate still waiting on the port then.
     - ``hold_promote_wake``, ``hold_promote_wake_stall``, ``arb_promote_stale`` (unit), ``top_promote_wake_higher``, ``top_promote_wake_radio``.
   * - L16. A failed first packet's shadow needed a fifth segment of its channel in hold and was lost, so the channel restarted at the next held packet.
     - Data loss
     - A packet at or behind E takes the slot of the channel's highest segment, which is parked, or dropped with ``HOLD_DROP`` beside a full parked table. A parked run sends no forced release while a segment lies at or behind E.
     - ``hold_promote_fifth`` (unit), ``top_promote_fifth_segment``.
   * - L17. With the store full, a shadow found no free page, but the arbiter still promoted it and answered every range release ``HOLD``, so the promotion never ended and the channel's pages were never freed.
     - Stall
     - Hold reports a shadow it could not keep on ``hold_shadow_lost_*`` with its handle and channel, and the arbiter no longer counts it. A report that matches no entry is taken as the loss of an untracked shadow of its channel. A first packet held as a promotion is marked on its decision (``arb_dec_first``), and hold reports and withholds it as a former shadow, so its loss returns the channel to no state.
     - ``hold_shadow_lost``, ``arb_lost_first``, ``arb_lost_promoted``, ``arb_lost_two``, ``arb_lost_meet``, ``arb_lost_ordinary``, ``arb_lost_untracked`` (unit), ``top_shadow_store_full_winner``, ``top_promote_store_full_two``, ``top_promote_lost_same_line``, ``top_promote_store_full``.
   * - L18. A held copy offered from its source register was answered ``SHADOW`` in the cycle its winner's check result reached hold, and the register then waited for a result that had already gone, so its page leaked.
     - Resource leak
     - A ``SHADOW`` grant that meets its winner's result in the cycle it reaches the register settles the shadow at once. The arbiter's checker asserts that no result of the named winner comes in the grant cycle.
     - ``top_shadow_offer_leak_check``, ``top_shadow_offer_leak_sweep``, ``top_shadow_offer_leak_skew``, assertion ``a_grant_shadow_before_res``.
   * - L19. The holes of two open FEC blocks of one channel passed its four ranges and 16 parked runs, so hold dropped received packets that FEC then completed, and their messages were requested or released with the gap flag.
     - Data loss
     - A channel keeps 60 parked runs, so received packets are kept across 64 holes beyond E, the most that FEC of the four blocks in flight can fill.
     - ``hold_park_runs`` (unit), ``top_fec_holes_open_blocks``, ``top_fec_holes_open_blocks_server``, ``top_fec_holes_four_blocks``, ``top_fec_holes_two_channels``.
   * - L20. While a channel waited for the grant of a held first packet or a promoted shadow, a packet of a new session was dropped as ``OLD_SESSION``, and that session's next message went out without the gap flag.
     - Data loss
     - The channel's phase keeps the session switch step beside a promotion bit, so a packet of another session is decided as if the first packet had gone direct, and a new session starts after the first packet's grant.
     - ``arb_promote_session_shadow``, ``arb_promote_session_held``, ``arb_promote_session_divert`` (unit), ``top_first_divert_new_session``, ``top_first_held_new_session``, ``top_promote_new_session``, ``top_promote_old_session``.
   * - L21. A promotion did not count a good shadow answered ``SHADOW`` to an offer, so when another shadow was lost the promotion ended and the kept copy's messages were lost without the gap flag.
     - Data loss
     - The arbiter marks each handle answered ``SHADOW`` and counts every good shadow of a promotion once, whatever brought it.
     - ``arb_promote_offered``, ``arb_lost_offered`` (unit), ``top_promote_offer_shadow_lost``.
