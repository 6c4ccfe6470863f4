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
     - ``arb_session_lag`` (unit), ``top_session_lagging``. The hold part (old ranges drained first) is not built yet.
   * - R2. A winner fails while its shadow is still arriving, so the range opens needlessly and the shadow leaks hold space.
     - Wrong output, then hold exhaustion
     - Promote the oldest shadow whose check is open or good, the next if it fails, free the rest.
     - Not built yet (hold store). Planned tests are in the verification plan. ``top_late_bad_fcs`` covers the bad winner without hold.
   * - R3. A cancel of a partly skipped winner retracts good messages.
     - Wrong output, duplicates
     - The pending winner keeps d = E at admission. Cancel [d, s+c) and roll back to d.
     - ``arb_partial_cancel`` (unit), ``top_partial_skip_cancel``.
   * - R4. A channel reset stalls every line and loses a cancel.
     - Data corruption
     - A channel reset leaves TREADY alone, lets in-flight packets finish and resolve, drops new traffic, then clears.
     - ``arb_chan_reset`` (unit), ``top_reset_traffic``, ``top_reset_apb_access``. Rebuild and reply in flight are not built yet.
   * - R5. A finished block takes a slot again for its late parity.
     - Target missed
     - Keep the last finished block per channel and discard its positions and older ones.
     - Not built yet (FEC).
   * - R6. A direct packet overtakes its channel's hold release.
     - Wrong output (order)
     - Count each channel's packets inside the message unit and send nothing of that channel direct on another lane while it is non-zero.
     - The count and lane rule are built (``arb_decide``, ``top_pending_hold``). The hold release case is not built yet.
   * - R7. A corrupted copy changes state before its frame check and silences the channel.
     - Hang
     - State opened by a packet is undone by its bad check, rollback uses the saved d, and the radio FEC header has a CRC and the venue fields.
     - ``arb_corrupt`` (unit), ``rx_radio`` (unit), ``top_corrupt_fields``.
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
     - Not built yet (FEC).
   * - R12. Radio parity frames exceed 1,518 bytes.
     - Data corruption
     - Radio frames up to 1,536 bytes, a 16-byte FEC header, no VLAN tag or IP options on R.
     - ``rx_radio`` (unit), ``top_radio_max``.
   * - R13. The slow path takes 32 to 64 cycles per column.
     - Target missed
     - Two columns interleaved per solver lane, four positions per cycle in Chien and Forney.
     - Not built yet (FEC).
   * - R14. R headers pull the position tracker back behind A and B.
     - Target missed
     - An R header sets the tracker only when it is invalid or behind.
     - Not built yet (FEC). See S5 below.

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
     - ``arb_corrupt`` (unit), ``top_corrupt_fields``, ``top_review_corrupt_session``, ``top_ce1_session_cancel``. The held form is not built yet.
   * - S2. A failed frame's count opens a false range whose end lies far ahead, and releasing it drops good packets.
     - Data loss
     - A failed frame's s + c is never used. A range end comes from a later packet with a good check.
     - ``arb_corrupt`` (unit), ``top_corrupt_fields``, ``top_review_corrupt_count``. Ranges are not built yet, so the rule is in the specification and the protocol model.
   * - S3. Withdrawing a tentative range when its opener fails leaves a real gap with no owner.
     - Hang
     - A range is tied to every held packet beyond it, any good check makes it real, and it is withdrawn only when none remains.
     - Protocol model ``ordering.m``. Not built yet in RTL (gap unit).
   * - S4. A datapath reset cuts a message or request frame in the middle.
     - Data corruption
     - The block stops admitting packets, finishes every open message and frame, and only then clears and lowers TREADY.
     - ``msg_quiesce`` (unit), ``csr_dp_reset`` (unit), ``top_reset_traffic``.
   * - S5. When the radio leads, A and B copies of packets it lost never enter the syndromes.
     - Target missed (FEC)
     - Keep the first and end sequence of each known position of a live block, and place an A or B packet behind the tracker where it meets a neighbour's boundary.
     - Not built yet (FEC). The rule is in the specification (Positions and rebuild), and the case is a planned test in the verification plan.
   * - S6. A second block waits about 237 cycles for its first rebuilt beat against 64.
     - Target missed
     - A newly frozen block interrupts the rebuild at a word boundary, with a rebuild buffer, word index and CRC state per slot.
     - Not built yet (FEC). The rule is in the specification (Positions and rebuild), and the case is a planned test in the verification plan.
