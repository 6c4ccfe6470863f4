Top-level verification plan
===========================

The block is checked at the top level against one transaction-level model written from
the interface specification. Each test is a scenario file in ``dv/tests/cases/``. Python
turns it into line, APB and option files, the SystemVerilog testbench plays them and
captures every handshake, and the checker compares the capture with the model. The file
formats between the three steps are in the top-level testbench note.

Stimulus
--------

``dv/stim/gen.py`` builds every frame with scapy (Ethernet II with or without an 802.1Q
tag, IPv4 with 0 to 10 words of options, UDP) and pads it to 60 bytes. Venue payloads
come from ``dv/stim/profiles.py``, which holds four profiles:

.. list-table::
   :header-rows: 1

   * - Profile
     - Session
     - Sequence
     - Count
     - First message
     - Length field
     - End of session
   * - ``mold64``
     - 10 bytes at 0
     - 8 bytes BE at 10
     - 2 bytes BE at 18
     - 20
     - 2 bytes BE, not counting itself
     - count 0xFFFF
   * - ``le32``
     - none
     - 4 bytes LE at 0
     - 1 byte at 4
     - 8
     - 2 bytes LE, counting itself
     - count 0xFF
   * - ``short8``
     - 4 bytes at 0
     - 1 byte at 4 (wraps at 256)
     - 2 bytes LE at 5
     - 8
     - 1 byte, not counting itself
     - off
   * - ``single``
     - 2 bytes at 4
     - 4 bytes BE at 0
     - none (one message per packet)
     - 6
     - 1 byte, counting itself
     - off

A scenario gives each channel a venue feed (sessions, start sequence, message counts and
body lengths, heartbeats, end of session, session changes, maximum-size packets of a
1,472-byte payload) and says which lines carry it, with skew, jitter, drops, bad frame
checks, field corruption (a random bit, or a fixed pattern XORed into the field),
truncation, merged packets, tags and options per line. Directed
frames (not IPv4, TCP, bad IP checksum, fragment, no channel, bad UDP length, short venue
payload, oversize by IPv4 length, a frame padded past the line's maximum, a radio
payload shorter than the FEC header, bad FEC header, FEC mismatch) can be added at given
times, and a line can pad chosen packets past its maximum. The
generator warns when a line falls more than 1,500 cycles behind its schedule, because a
1-byte sequence cannot tell an old copy from a new one after 128 messages.

The radio sender (``dv/stim/radio.py``) puts the 16-byte FEC header on every R packet and
groups each channel's packets into blocks of k data and n - k parity packets. Parity
rows are encoded column by column with reedsolo (``nsym = n - k``, ``fcr = b``, primitive
polynomial 0x11D, generator 2), with codeword index p as the coefficient of
x^(n-1-p). The independent column decoder takes erasure positions and b. Its unit tests
check the encoder against a separate syndrome evaluation and decode random erasures
and errors. In the current release parity packets are only counted.

The APB script writes the profiles, ``CHAN_CFG``, the tables of every line, ``TIME_INC``
and ``TIME_LO``/``TIME_HI`` where the case asks, ``IRQ_ENABLE`` and ``CTRL.ENABLE``,
reads ``ID`` and ``VERSION``, writes an unmapped address (``pslverr``) and a *later*
register (ignored), and then releases the lines. A scenario can add its own transfers
at a cycle after ``GO``, inside a chosen beat of a frame, right after a datapath reset
completes, or after the final reads, and can pass extra run-time options. Transfers after
a datapath reset follow ``WAIT_DP``, so the first of them has its setup phase in the
first cycle after the clear, and ``CTRL`` is polled only after them. After ``IDLE``
it polls ``FRAMES`` of every line for the exact frame count (unless the case clears the
counters), polls ``CHAN_STATE`` for no pending winner and no packet in the lanes, and
reads every counter and ``CHAN_EXPECT`` for the checker. After a hardware reset the
configuration is written again from the first cycle the APB master can use.

Model
-----

``dv/tlm/model.py`` parses every frame from its bytes with its own parser
(``dv/tlm/parse.py``), independent of the generator, and applies the frame acceptance
rules, the radio header checks and the profile fields. It takes the real input
handshake cycles from ``in_beats.txt``, so the decision beat and the last beat of every
packet are known exactly, and applies headers and frame checks in the decision order of
the specification. Per channel it keeps E, the current and previous session, the pending
winner with d and its state before admission, the pending session and gap flags, and
the channel's packets in the lanes.

The model follows these rules of the specification that are easy to get wrong:

* Heartbeat and end-of-session packets count in ``HEARTBEAT`` and ``EOS`` only, never
  in ``DIRECT``, ``DUPLICATE``, ``OLD_SESSION`` or ``HOLD_DROP``. With ``EOS_EN`` set
  and ``EOS_VAL`` 0, count 0 is an end-of-session packet.
* A frame whose IPv4 total length puts it past the line's maximum is dropped as
  ``OVERSIZE`` and never reaches arbitration. A frame whose bytes run past the maximum
  with a consistent IPv4 length is parsed and delivered, then treated as a bad frame
  check, and counts ``OVERSIZE`` and ``ACCEPTED``.
* A frame that ends before a check can be decided counts ``TRUNCATED``. On R a UDP
  payload shorter than the FEC header is ``FEC_HDR``, and bit 6 of FEC header byte 0 is
  ignored. ``FCS_BAD`` counts every bad verdict, frames of a disabled block included.
* A packet that started a session, or was the first after a reset, has d = s, and its
  bad check returns the channel to its state before it, E included.
* A frame cut by a hardware reset must be abandoned by its line. A capture that shows
  its later beats fails, because the receiver takes the first beat after the reset as a
  frame start.
* After ``COUNTER_CLEAR``, a counter event within 32 cycles of the write may or may not
  be counted, and earlier events are not. Receiver events are placed anywhere from the
  first to the last beat of their frame, and output events at their message's beats.
* A channel table write within 16 cycles of a frame's beats may or may not be seen by
  that frame's lookup. The model parses the frame with both tables and accepts either.

Where the specification leaves an outcome open, the model follows every allowed outcome
and keeps the ones that the capture agrees with. It never picks one outcome ahead of
the capture. The open points are:

* Lane occupancy. A packet leaves its lane at the output handshake of its last beat,
  which depends on backpressure, and the specification allows either outcome within 4
  cycles. It does not give the delay from the decision beat to the decision, so the
  model treats a last output handshake from 4 cycles before to 20 cycles after the
  decision beat as open.
* Lane buffer overflow. The buffer size is not specified, so with ``allow_overflow`` a
  packet may end after any whole message, and the next delivered message must then carry
  the gap flag.
* A serial compare at exactly half the sequence space, which a corrupted field can
  produce.
* Headers within 16 cycles of a hardware or datapath reset, and frames that start within
  8 cycles of a change of ``CTRL.ENABLE``.
* Packets of a channel under reset within 16 cycles of the ``CHAN_RESET`` write, and
  until the channel has nothing in flight.
* The message cut by the end of a truncated frame may come out with any filler after
  the received bytes, or not at all, and the cancel record must follow.
* A cancel record is optional for a pending winner that delivered no message (a
  heartbeat ahead of E, or a packet whose first message did not fit).
* The gap flag of the first message after a cancel is free when the cancelled packet
  had consumed a pending gap.
* The gap flag on the first message of a new session is free when an earlier packet of
  that session was dropped as ``HOLD_DROP``.
* ``MSG_MALFORMED`` may or may not count a direct packet whose frame was truncated inside
  a message.
* ``HEARTBEAT`` and ``EOS`` may or may not count such packets dropped during a channel
  reset, and ``SESSION`` may or may not count the first packet after a reset.

We also made these readings of the specification, and a design that differs fails:

* A packet that would switch the session, or the first packet after a reset, is subject
  to the pending-winner and lane rules like any direct packet and is dropped as
  ``HOLD_DROP`` when they block it.
* A bad check of the first packet after a reset returns the channel to no state, as a
  bad check of a session switch restores the sessions.
* ``HOLD_DROP`` alone does not set the gap flag. The next delivered message carries it
  only if its sequence is ahead of E.
* ``OVERSIZE`` by IPv4 total length is decided after the IPv4 header checks and before
  the UDP checks.
* A heartbeat ahead of E that is dropped as ``HOLD_DROP`` leaves E where it was.
* ``FCS_BAD`` counts every frame with a bad verdict, whatever else it counts, and
  ``ACCEPTED`` counts packets that reach arbitration (not parity, not oversize).
* The sink's last delivered sequence after a cancel record is d - 1, except when the
  record retracts the first message of a session, where the sink returns to the session
  before it.

Checker
-------

``dv/tlm/check.py`` reads the capture and fails on a missing file, an unparsed line, an
empty input or output capture, or a ``FAIL`` in ``tb_status.txt``. It then:

* reassembles messages per TID and checks TKEEP shape, TUSER constant within a message,
  one-beat cancel records and TIDs 0 to 3 only;
* runs the model against each channel's messages and cancel records per lane (bytes,
  sequence, session, gap and recovered flags, cancel range);
* checks the invariants on each channel's stream in output order: the sequence rises by
  one except at a gap or session flag, and no sequence is delivered twice outside a
  cancelled range, within each reset epoch;
* checks that every timestamp is ``TIME_INC`` times the cycle of its frame's first beat
  plus one offset per epoch (epochs end at resets and ``TIME_HI`` writes);
* measures the latency of every message byte of in-order direct packets (s equal to E),
  from the input handshake of its beat to the output handshake of its beat, and writes
  the maximum to ``latency.txt``;
* compares the final counter and ``CHAN_EXPECT`` reads with the model (receiver counters
  exactly, block counters within the model's range, both widened only around a
  ``COUNTER_CLEAR``) when the case has no reset;
* with ``checks: {irq: true}``, checks at every ``IRQ_STATUS`` read that ``irq`` equals
  the OR of the status and ``IRQ_ENABLE`` within two cycles, from ``irq`` lines in
  ``events.txt`` (a case that asks for it fails while the capture has none);
* counts cover points into ``cover.txt`` and fails a case whose ``cover`` minimums are not
  met.

The verdict is ``PASS`` only if all of this holds.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Case
     - Checks
     - Design review
   * - ``basic_ab``
     - A and B copies of three profiles with B's skew changing sign twice. Duplicates, sequence wrap of the 1-byte profile, counters.
     - 
   * - ``vlan_offsets``
     - Tags and 0 to 10 option words on A and B, every message offset mod 8, four profiles, latency at most 12.
     - R9
   * - ``drops_gap``
     - Drops on A and B, some of the same packet, so gaps are flagged. Heartbeats.
     - 
   * - ``late_bad_fcs``
     - A winners fail their check after delivery. B's copy arrives during the A frame (dropped as duplicate, gap flagged after the cancel) or after the cancel (redelivered).
     - R2 (current-release form)
   * - ``partial_skip_cancel``
     - A merged recovery-line copy goes direct with its first part skipped and fails, so it is cancelled from d = E only. Recovered flag on TID 3.
     - R3
   * - ``session_lagging``
     - Session changes with B lagging, previous-session drops, end of session.
     - R1
   * - ``corrupt_fields``
     - Bit errors in sequence, count, session and FEC header fields with bad frame checks on A, B and R, and truncated A frames. Rollback leaves no state.
     - R7, S1, S2
   * - ``same_cycle_headers``
     - A, B and R frames of equal size start together, so headers of one channel and of different channels complete in the same cycle. Latency at most 12.
     - R10
   * - ``unique_first_copies``
     - R is first for two channels and A for two others, near line rate. Latency at most 12.
     - R8
   * - ``radio_max``
     - 1,530-byte data frames and 1,536-byte parity frames on R, PARITY counts, oversize, bad FEC header and FEC mismatch drops.
     - R12
   * - ``heartbeat_eos_wrap``
     - Heartbeats, end of session, wrap at 8, 4 and 1 bytes, a heartbeat ahead of E after a lost packet, a time counter load.
     - 
   * - ``pending_hold``
     - B's copy of the next packet arrives while A's previous packet is the pending winner, so it is dropped as ``HOLD_DROP`` and A's copy is delivered without a gap.
     - R6 (lane and pending rule)
   * - ``backpressure``
     - Sink ready 35 %, four lines, overflow cuts accepted and flagged.
     - 
   * - ``latency``
     - In-order packets first on A with B and R near line rate and the output ready. Reports the 12-cycle figure.
     - R8, R9
   * - ``reset_traffic``
     - Hardware reset, datapath reset and two channel resets inside long frames, a handshake on every port in the first cycle after each reset, a channel reset whose packet then fails its check, ``CHAN_RESET`` written while busy.
     - R4, S4
   * - ``counters_irq``
     - ``COUNTER_CLEAR`` in traffic, ``IRQ_STATUS`` set, one-write clear and ``IRQ_ENABLE``, the ``irq`` output, B's table entry of a channel invalidated and restored while its frames are looked up, a frame padded past the maximum, heartbeats outside the outcome counters.
     -
   * - ``reset_apb_access``
     - APB transfers in the first cycle after a hardware reset and after a datapath reset, each inside a long frame, with every line busy. Channel state cleared and registers kept after the datapath reset.
     - R4
   * - ``wrap_in_drop``
     - Sequence wrap of the 8-, 4- and 1-byte profiles inside packets lost on both lines, with a heartbeat across the wrap inside the loss on two channels.
     -
   * - ``ce1_session_cancel``
     - Protocol model CE1 without hold. B's copy of a session's first packet switches the session and fails after delivery, and A's good copy sweeps from 10 cycles ahead of B's header to 250 cycles behind. A copy decided after the cancel carries the session flag again.
     -
   * - ``ce1_gap_cancel``
     - Protocol model CE1 after a release, without hold. Both lines lose a packet, B's gap-flagged copy of the next one fails, and A's copy sweeps across the check. A copy decided after the cancel carries the gap flag again, and no gap is flagged twice.
     -
   * - ``ce2_gap_two_cancels``
     - Protocol model CE2 without hold. Two gap-flagged A winners in a row fail, B lost the first of them, and B's copy of the second lags by 0 to 300 cycles. After the second cancel B's copy carries the gap flag.
     -
   * - ``ce3_min_frame_check``
     - Protocol model CE3. Minimum-size frames with the header and the frame check in adjacent beats, or in one beat for frames cut inside their message. The bad copy on A or B meets the other line's copy in the same cycle, within three cycles either side, or after the cancel.
     -
   * - ``review_corrupt_session``
     - Protocol model review case 1 without hold. A's copy reads session 5 instead of 7 and fails, B's good copy comes in the same cycle, while A is pending or after the cancel. Session 7 is kept.
     - S1
   * - ``review_corrupt_count``
     - Protocol model review case 2 without hold. A's count reads 32,778 (and other values) and fails, B loses the packet. The cancel retracts only A's messages, the next packet carries the gap flag, and later traffic is delivered.
     - S2
   * - ``random_soak``
     - Random mix on a fixed seed: drops, bad checks, heartbeats, session changes, tags, options, directed bad frames, backpressure 80 %.
     - 

Cover points
------------

The checker counts these in every run. A case lists the minimums it needs in ``cover``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Meaning
   * - ``same_cycle_headers_same_channel``, ``_other_channels``, ``_three_lines``
     - Decision beats of different lines in one cycle.
   * - ``message_offset_mod8_0`` to ``_7``
     - Byte offset of a delivered message in its frame, mod 8.
   * - ``vlan_frames``, ``ip_option_frames``, ``radio_frames_1536``, ``frames_over_1500_line_*``
     - Frame shapes.
   * - ``drop_*``
     - Receiver drops by reason.
   * - ``log_direct``, ``direct_with_skip``, ``log_hold_drop``, ``log_cancel``, ``log_chan_reset_drop``
     - Decisions taken by the model on the capture.
   * - ``counter_*``
     - Block counter events in the model.
   * - ``gap_flags``, ``session_flags``, ``cancel_records``, ``sequence_wraps``
     - Output flags and wraps.
   * - ``truncated_frames``, ``malformed_messages``, ``decided_heartbeat``, ``decided_eos``
     - Special packets that reached arbitration.
   * - ``reset_hw``, ``reset_dp``, ``reset_chan``, ``reset_*_access_every_port``, ``reset_*_apb_first_cycle``
     - Resets, resets after which every line (and APB after a hardware reset) had a handshake in the first cycle, and resets after which an APB transfer completed in that cycle.
   * - ``open_lane_outcomes``
     - Decisions inside the open lane-occupancy window.

Resets and interrupt
--------------------

The testbench logs ``irq`` in ``events.txt``, and the APB script has ``WAIT_DP`` to
place a transfer in the first cycle after a datapath reset and ``IDLE`` to wait for the
end of traffic before the final reads. A line abandons a frame cut by a hardware reset.
After a hardware reset the first APB transfer has its setup phase in cycle r + 2, and the
testbench requires every transfer that starts in the first cycle after a reset to
complete with no wait state. We ran the three cases that depend on this:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Case
     - Result
     - Notes
   * - ``counters_irq``
     - pass
     - The ``irq`` check is on. Three ``irq`` changes were logged and compared at five ``IRQ_STATUS`` reads.
   * - ``reset_traffic``
     - pass
     - Every line and APB had a handshake in the first cycle after the hardware and the datapath reset.
   * - ``reset_apb_access``
     - fail
     - The first transfer after the datapath reset is a ``CHAN_STATE`` read, which the register map gives one wait state, and the testbench fails it for taking that wait state. The hardware reset part passes.

The interface specification states the no-wait-state rule for the first transfer after
a hardware reset and says only that a transfer after any reset is accepted normally. It
does not say which rule wins for a channel status read in that cycle. The case stays as
it is until this is settled.

Not covered yet
---------------

* FEC rebuild, the syndrome and rebuild invariants, and the column decoder against
  captures wait for the FEC units. The decoder is unit tested only.
* Hold, gap handling and retransmission (``replies.txt``, request frames and tshark)
  wait for those units. Their tests are listed in `Planned tests`_.
* The protocol-model counterexamples run in their current-release form, in which a
  copy that would be held goes direct with the gap flag or is dropped. Their forms with
  the hold store are planned.
* Counters are not compared in cases with a reset, because events at a reset boundary
  are not predicted.
* A packet of a channel in the first cycle after its channel reset clears is not placed
  on purpose. The script polls ``CHAN_RESET`` and continues when ``BUSY`` reads 0.
* The model never checks the exact cycle of a counter event against ``COUNTER_CLEAR``,
  only the 32-cycle window around it.

Planned tests
-------------

These tests need units that are not built yet. Each is written once its unit is at the
top level. The last column names the finding of the design review note that the test
covers.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Checks
     - Design review
   * - ``hold_shadow_arriving``
     - The winner fails while its shadow is still arriving. The shadow is promoted and delivered once its check passes, no range opens and hold space is freed.
     - R2
   * - ``hold_bad_shadow``
     - The winner and its shadow both fail. The next shadow is tried, the rest are freed, and a range opens only when no copy is left.
     - R2
   * - ``hold_soak``
     - Random shadows, bad checks and releases on a fixed seed. ``HOLD_FREE`` reads 0x2000 again once traffic ends.
     - R2
   * - ``hold_release_order``
     - A direct packet of a channel arrives while that channel's hold release is in its lane. Order is kept across lanes.
     - R6 (hold part)
   * - ``hold_ce1_session``
     - Protocol model CE1 with hold. A's good copy of a new session waits in hold while B's bad copy is the winner. A's copy follows the cancel with the session flag.
     - 
   * - ``hold_ce1_release``
     - Protocol model CE1 after a release. 101 from B with the gap flag, the cancel, then 101 from A's held copy with the gap flag, and no second gap at 101.
     - 
   * - ``hold_ce2``
     - Protocol model CE2. B's held copy of 102 follows A's cancel with the gap flag after the range [100,102) was released.
     - 
   * - ``hold_corrupt_count``
     - Protocol model review case 2 with ranges. The range [100,110) opens on [110,120) and is real only after its good check. No range ends at 32,878.
     - S2
   * - ``hold_session_gap``
     - A session change with held packets inside an open gap. The old session's ranges are released first, then its held packets drain, then the new session starts with the session flag.
     - R1 (hold part), S1 (held form)
   * - ``gap_withdrawn_range``
     - Protocol model review case 3. A tentative range stays open when the copy that opened it fails and becomes real with another held copy's good check. No stall.
     - S3
   * - ``gap_wrap_session``
     - A sequence wrap and a session change inside an open gap, with 1-, 4- and 8-byte sequences.
     - 
   * - ``chan_reset_inflight``
     - A channel reset with held packets, a rebuild and a reply in flight. Each finishes or is dropped, and the channel clears once nothing is left.
     - R4 (hold part)
   * - ``fec_late_parity``
     - Parity of a block arrives after the block completed, and after a fast-path rebuild with all four slots busy. No slot is taken and no position enters the syndromes twice.
     - R5
   * - ``fec_two_freeze``
     - Two blocks freeze within one rebuild. The first rebuilt beat of each leaves within 64 cycles of its block's k-th position.
     - R11, S6
   * - ``fec_slow_path``
     - Slow path with e = 0 and n - k = 16, and with e = 14. All 1,478 columns finish within 9,000 cycles, and the result matches the independent decoder.
     - R13
   * - ``fec_ab_lead``
     - A and B lead R with losses on A and B. Only the positions that A and B lost enter the syndromes, and no delivered packet is rebuilt.
     - R14
   * - ``fec_radio_lead``
     - R leads A and B and loses positions 3, 5, 7, 9 and 11 of a block with k = 16 and n = 20. A's copies are placed, and position 11 is rebuilt.
     - S5
   * - ``fec_parity_first``
     - Parity arrives before the data of its block. The block completes and rebuilds as usual.
     - 
   * - ``req_tshark``
     - Request frames are read back with tshark: Ethernet, IPv4 checksum, UDP and the MoldUDP64 request fields.
     - 
   * - ``req_reply_after_fec``
     - A reply arrives after FEC already filled the gap. Nothing is delivered twice, and the reply counts in ``REPLIES_LATE``.
     - 

Self-test
---------

``python3 -m pytest dv/tlm`` runs the unit tests of the tools: frames against the model's
parser and scapy's own dissection, the profiles, the FEC header and column layout, the
encoder against independent syndromes, the decoder on random erasures and errors, and
the checker on a capture from an idealized device (``dv/tlm/synth.py``) that must pass,
and on copies of it with one fault each (a lost beat, a changed byte, flag or timestamp,
a duplicate, a late output, a removed cancel record, a missing input beat, a counter off
by one, a missing file, a garbage line) that must fail.
