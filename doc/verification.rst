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
checks, field corruption, truncation, merged packets, tags and options per line. Directed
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
completes, or after the final reads, and can pass extra run-time options. After ``IDLE``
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

Not covered yet
---------------

* FEC rebuild, the syndrome and rebuild invariants, and the column decoder against
  captures wait for the FEC units. The decoder is unit tested only.
* Hold, gap handling and retransmission (``replies.txt``, request frames and tshark)
  wait for those units.
* Counters are not compared in cases with a reset, because events at a reset boundary
  are not predicted.
* The APB script cannot place a transfer in the first cycle after a datapath reset,
  whose end depends on the drain, and the testbench does not log ``irq``. The cases
  ``reset_apb_access`` and ``counters_irq`` ask for both and fail until the testbench
  provides them.
* The testbench completes a frame cut by a hardware reset after the reset, which the
  specification no longer allows, so ``reset_traffic`` and ``reset_apb_access`` fail on
  it until the line model abandons such a frame.
* The protocol-model counterexamples become cases once the protocol model note lists
  them. No such note exists yet.
* The model never checks the exact cycle of a counter event against ``COUNTER_CLEAR``,
  only the 32-cycle window around it.

Self-test
---------

``python3 -m pytest dv/tlm`` runs the unit tests of the tools: frames against the model's
parser and scapy's own dissection, the profiles, the FEC header and column layout, the
encoder against independent syndromes, the decoder on random erasures and errors, and
the checker on a capture from an idealized device (``dv/tlm/synth.py``) that must pass,
and on copies of it with one fault each (a lost beat, a changed byte, flag or timestamp,
a duplicate, a late output, a removed cancel record, a missing input beat, a counter off
by one, a missing file, a garbage line) that must fail.
