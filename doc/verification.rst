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
checks, field corruption (a random bit, or a fixed pattern XORed into the field, or a
byte XORed into chosen venue payload bytes, which are codeword columns on R),
truncation, merged packets, tags and options per line. Directed
frames (not IPv4, TCP, bad IP checksum, fragment, no channel, bad UDP length, short venue
payload, oversize by IPv4 length, a frame padded past the line's maximum, a radio
payload shorter than the FEC header, bad FEC header, FEC mismatch) can be added at given
times, and a line can pad chosen packets past its maximum. The
generator warns when a line falls more than 1,500 cycles behind its schedule, because a
1-byte sequence cannot tell an old copy from a new one after 128 messages.

A scenario can also set any hold, gap, FEC or request setting by its register name
(``settings``), keep the reset values instead (``settings_reset``), ask for the reset
value, all-ones and restore sequence on every setting (``settings_check``), set
``IRQ_ENABLE`` (``irq_enable``) and ``CTRL.REC_UNSOLICITED`` (``rec_unsolicited``), and
attach the recovery server (``server``: channels served, answer delay, and the requests
to lose, answer twice, or answer with one packet left out or with a bad frame check).
``requires`` names the units the case needs.

The radio sender (``dv/stim/radio.py``) puts the 16-byte FEC header on every R packet and
groups each channel's packets into blocks of k data and n - k parity packets. Parity
rows are encoded column by column with reedsolo (``nsym = n - k``, ``fcr = b``, primitive
polynomial 0x11D, generator 2), with codeword index p as the coefficient of
x^(n-1-p). The independent column decoder takes erasure positions and b. Its unit tests
check the encoder against a separate syndrome evaluation and decode random erasures
and errors. In the current release parity packets are only counted.

The APB script writes the profiles, ``CHAN_CFG``, the tables of every line, the hold,
gap and request settings (timeouts shortened to 0x4000 cycles and retries to 0x800, so a
range is released within a run), ``TIME_INC`` and ``TIME_LO``/``TIME_HI`` where the case
asks, ``IRQ_ENABLE`` and ``CTRL``. ``CTRL.REC_UNSOLICITED`` is set when the recovery line
carries venue traffic and no recovery server answers requests. The script
reads ``ID`` and ``VERSION``, writes an unmapped address (``pslverr``), reads back
settings (or, without the settings registers, writes one and reads 0), and then releases
the lines. A scenario can add its own transfers
at a cycle after ``GO``, inside a chosen beat of a frame, right after a datapath reset
completes, or after the final reads, and can pass extra run-time options. Transfers after
a datapath reset follow ``WAIT_DP``, so the first of them has its setup phase in the
first cycle after the clear, and ``CTRL`` is polled only after them. After ``IDLE``
it polls ``FRAMES`` of every line for the exact frame count (unless the case clears the
counters, and on the recovery line only without a recovery server, whose answers only
the run knows), polls ``CHAN_STATE`` for no pending winner and no packet in the lanes,
and reads every counter and ``CHAN_EXPECT`` for the checker. ``IDLE`` waits 500 quiet
cycles after the last line frame, 12,000 in a case with FEC so that the last block can
be rebuilt, and with the hold store long enough for every range to be released by its
timeouts. After a hardware reset the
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
* A heartbeat ahead of E that is dropped as ``HOLD_DROP`` leaves E where it was. It is
  dropped while a packet of its channel is in any line's lane, its own line's included.
* ``FCS_BAD`` counts every frame with a bad verdict, whatever else it counts, and
  ``ACCEPTED`` counts packets that reach arbitration (not parity, not oversize).
* The sink's last delivered sequence after a cancel record is d - 1, except when the
  record retracts the first message of a session, where the sink returns to the session
  before it.

Rules with the hold store
~~~~~~~~~~~~~~~~~~~~~~~~~

When the build has the hold store, the checker (``dv/tlm/hold.py``) applies the rules of
"Ordering with the hold store" instead of the decision model above. A held packet leaves
when hold offers it and the arbiter grants it, and a range is released after timers and
requests that the specification bounds but does not fix to a cycle. The checker therefore
does not predict the cycle of a release. It checks outcomes against what had arrived and
what had been sent, and where timing leaves two outcomes it accepts both. It works per
channel and per reset epoch:

* Every message and cancel record is bound to the frame it came from by its bytes, its
  sequence and its timestamp. The time counter offset of each epoch is the one most
  messages on TIDs 0 to 3 agree on. TIDs 0 to 3 must carry their own line's frames, and
  TID 5 may carry a frame of any line. Rebuilt messages on TID 4 are bound by the FEC
  reference (``dv/tlm/fec_bind.py``) by bytes and sequence only. The recovered flag must
  match the frame's line.
* Every frame with a bad check that delivered a message is followed by exactly one
  cancel record, on a TID that carried it, with its end s + c and a start d inside
  [s, s + c) and at or before its first delivered message. Near a reset the record may
  be missing.
* The output is played as a sink would play it. The session flag must be on the first
  message of every epoch and of every new session and nowhere else. A gap flag with no
  message missing is accepted only after a cancel record.
* A missing run of messages closed by a gap flag is a released range. It fails if the
  message that closes it left before the range could be declared (the first header
  beyond it plus ``SKEW_WINDOW``, or ``HOLD_TIMEOUT`` if shorter, less 16 cycles). It also
  fails if a good copy of a missing message arrived before the range's own timers could
  release it and before the gap flag showed, because that copy must have been held and
  filled the range. The timers release a range no earlier than its declaration plus the
  shorter of ``GAP_TIMEOUT`` and ``RETRY_LIMIT`` times ``REQ_RETRY``, or ``HOLD_TIMEOUT``
  after the first header beyond it. A heartbeat or end of session beyond the missing
  messages excuses nothing, because it is held and bounds a range like any other packet.
  A good packet of a new session whose check had passed excuses an early release. A fifth
  range counted from what had arrived excuses an early release but no lost copy, because
  the packet that needs the fifth range is kept, and only a sixth excuses a lost copy. On
  a FEC-enabled channel a release before the timers allow fails when the reference
  decoder rebuilds the missing message, even with a fifth range. A store that frames not
  yet sent could have filled to three quarters excuses an early release, and excuses a
  copy that arrived while it was that full.
* At a session switch every good packet of the old session that arrived before the
  new session's first packet ended must have been delivered. At the end of the run
  every good packet of the final session must have been delivered or skipped behind a
  gap flag.
* A channel that received good frames and delivered nothing fails.
* ``MESSAGES``, ``CANCEL``, ``GAP``, ``HEARTBEAT`` and ``EOS`` are compared exactly.
  ``DIRECT`` lies between the packets seen on TIDs 0 to 3 and the data packets decided,
  and ``DIRECT``, ``DUPLICATE``, ``OLD_SESSION`` and ``HOLD_DROP`` together cannot exceed
  the data packets decided. ``OLD_SESSION`` is at least the packets marked as previous or
  third session, and ``SESSION`` at least the waits for a switch and the switches seen.
  ``MSG_MALFORMED`` cannot exceed the malformed and truncated packets decided.
  ``HOLD_DROP`` and ``HOLD_OVERFLOW`` must read 0 unless the store could have filled, and ``HOLD_DROP`` may also count the good copies lost at a sixth range.
  ``RANGES_RELEASED`` is at least the number of released ranges seen. ``REQUESTS`` equals
  the request frames captured, ``RETRIES`` is below it, and ``REPLIES``, ``REPLIES_LATE``
  and ``REPLIES_UNMATCHED`` together cannot exceed the recovery-line data packets.
  ``HOLD_OVERFLOW`` cannot exceed ``HOLD_DROP``. The FEC counters read 0 without the FEC
  units, and the request counters without the request unit. ``CHAN_EXPECT`` must follow
  the last delivered message, or a heartbeat beyond it. ``DUPLICATE`` is at least the
  number of copies with a sequence of 4 bytes or more, not on the recovery line, whose
  every message had gone out, in the current session, from a packet whose check had
  passed at least 16 cycles before the copy's header.
* Sessions follow the three steps of the specification in header and check order. A
  new session waits for its first good check, the old session's ranges are released and
  its held packets drain, and the new session starts at its lowest held packet whose
  check passed. A packet of the previous session, and a packet of a third session decided
  while a new one waits, must never be delivered. These marks need 16 cycles between the
  header and the events around it, and an optional header or a channel reset in progress
  suspends them until the next reset. A new session may not start above a good packet of
  its own that was decided before the starting packet's check.
* A heartbeat or end of session beyond E is always held and bounds a range, and the span
  below it is released only as a range, which counts in ``RANGES_RELEASED``. The checker
  counts it as held behind other packets (``heartbeat_held``) when a packet decided more
  than 16 cycles before the heartbeat leaves on the hold lane more than 16 cycles after
  it, ends its check more than 16 cycles after it, or leaves its line's lane more than 16
  cycles after it.
* A copy decided while a heartbeat beyond it has its check open fills the range below the
  heartbeat, so its messages must be delivered, whether the heartbeat passes or fails.
  With ``duplicate_shadows`` such a copy counts no ``DUPLICATE``, and a copy decided after
  the range's timers could have released it makes ``DUPLICATE`` unpredictable.
* When the first packet after a reset fails its check after delivering, its good copies
  decided while its check was open (more than 16 cycles from its header and its check),
  inside its end and overlapping it, are promoted. The channel must start again at the
  lowest of them, with the session flag and without the gap flag, and a run that ends
  without it fails.
* A good line copy decided after such a failed packet's check, or more than 16 cycles
  after its header, and before the packet at which the channel starts again, was a first
  packet too. It could not go direct while the failed packet was in its lane, so it was
  held and decided as a first packet when offered. The channel must therefore start
  again at or below it, and a run in which it is never delivered fails.
* A session whose new-session packet passed its check must start in the output before
  the run ends.
* A request fails when a good copy on line A, B or R of its first message arrived before
  its range could be declared, because that copy must have been held. Copies that a
  nearly full store or a withheld handle may have dropped, sequences of 1 or 2 bytes, and
  copies within a channel reset are left out.
* With a 1- or 2-byte sequence a channel that holds for long can fall half the sequence
  space behind, and the serial compare of the specification then takes a later good copy
  for an old one. A lost copy that lay at least half the sequence space less 32 beyond
  the delivered sequence is excused (``copy_beyond_half_sequence``).
* A rebuilt packet that was held leaves on the hold lane. A TID 5 message that no line
  copy explains is bound by the FEC reference like a TID 4 message.
* At the end ``HOLD_FREE`` must return to 0x2000, which the APB script polls.
* After a ``SW_RESET`` write no frame that started before the write may still be arriving
  when the clear starts (the first cycle with ``s_*_tready`` low). Every packet decided
  more than 16 cycles before the write that delivered messages and fails its check must
  send its cancel record before the clear (``dp_reset_check_open`` counts those whose
  check was still open at the write, and ``dp_reset_open_messages`` the most messages
  one of them had delivered by then). A packet decided later may lose its record.
* Every ``CHAN_STALE`` read is compared with the channel's last header before it. A bit
  must be set more than ``STALE_TIMEOUT`` + 64 cycles after it and clear less than
  ``STALE_TIMEOUT`` - 64 cycles after it, and a channel with no header since the reset
  must read clear. This check also runs without the hold store.

Request frames (``dv/tlm/req.py``) are checked whenever the build has the request unit,
with or without the hold store, and ``REQUESTS`` must equal the frames captured. They
are rebuilt from ``req_beats.txt``. tshark reads
``req.pcap`` and must agree on the Ethernet addresses and type, the IPv4 source, protocol,
length and a good header checksum, the UDP source port, length 28 and a zero checksum,
and find nothing malformed. A run with request frames fails if tshark is missing. The
checker then finds the channel from the server address and the session, and fails a
request that asks for a message already delivered, a range with no good packet beyond
it, a repeat of a range sooner than ``REQ_RETRY`` or more than ``RETRY_LIMIT`` times, or a
frame that starts less than ``REQ_RATE`` cycles after the previous one. Only what arrived
and went out since the last hardware or datapath reset counts, and a message that went
out less than 48 cycles before the request's first beat is allowed, because the gap unit
may decide a request up to the cycle its range closes. A datapath reset written during a
request frame must wait for the frame to end.

The request latency runs from the gap unit's internal decide pulse to the first beat of
the request frame, in cases whose request output is always ready. A request counts even
when it waits behind another frame, and is left out only when ``REQ_RATE`` is longer than
a frame and may hold it back. ``make request-latency`` prints the largest figure against
the 32-cycle target.

Checker
-------

``dv/tlm/check.py`` reads the capture and fails on a missing file, an unparsed line, an
empty input or output capture, or a ``FAIL`` in ``tb_status.txt``. It then:

* reassembles messages per TID and checks TKEEP shape, TUSER constant within a message,
  one-beat cancel records and TIDs 0 to 3 only;
* runs the model against each channel's messages and cancel records per lane (bytes,
  sequence, session, gap and recovered flags, cancel range);
* binds a message to the copy whose line gives its recovered flag where copies of two
  lines have equal bytes and timestamps (a recovery-line copy and a line copy whose first
  beats were taken in the same cycle), because either may be decided first;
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
  met, together with ``cover_direct`` or ``cover_hold``, whichever rules apply;
* fails a case whose ``requires`` names a unit the build does not have.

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
     - A winners fail their check after delivery. B's copy arrives during the A frame (a shadow promoted after the cancel, or without hold dropped with the gap flagged) or after the cancel (redelivered).
     - R2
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
     - B's copy of the next packet arrives while A's previous packet is the pending winner. With the hold store it leaves on the hold lane after A's good check. Without it, it is dropped as ``HOLD_DROP`` and A's copy is delivered without a gap.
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
   * - ``shadow_bad_winner``
     - B trails A by less than a frame, so B's copy is a shadow. A winners fail after delivery, the cancel record follows on TID 0 and the shadow leaves on the hold lane.
     - R2
   * - ``shadow_still_arriving``
     - The winner fails while its shadow is still arriving, and in two places the shadow fails as well and R's copy fills the range.
     - R2
   * - ``shadow_good_early``
     - A's merged winner is longer than B's copy of its first part, so the shadow's good check comes while the winner is pending. The shadow is kept and released after the winner fails.
     - R2
   * - ``wrap_session_gap``
     - A range open across the wrap of a 1-byte sequence and across a session change of an 8-byte one, with B lagging into the new session.
     - R1
   * - ``race_release``, ``race_release_backpressure``
     - B's late copy fills a busy channel's range and the hold release is in the lanes while A's next packets arrive. The second case adds sink backpressure and stalls.
     - R6
   * - ``corrupt_hold``
     - Corrupted session, count and sequence fields with bad checks arrive while the channel holds packets behind a range.
     - R7
   * - ``tentative_fail``
     - The packet that opened a tentative range fails while a good later packet is held, and B fills the joined range with no gap.
     - 
   * - ``hold_overflow``
     - A 110,000-cycle sink stall with maximum-size packets fills the store. ``HOLD_DROP`` is raised, ranges are released after the stall, and ``HOLD_FREE`` returns to 0x2000.
     - 
   * - ``range_timeout``
     - Packets lost on both lines with retries spaced past ``GAP_TIMEOUT``, so ranges are released by the timeout.
     - 
   * - ``five_ranges``
     - Five losses on one channel inside a long skew window, so a fifth range forces a release.
     - 
   * - ``held_resets``
     - Channel, datapath and hardware resets while packets are held, with traffic on all four lines. ``HOLD_FREE`` reads 0x2000 in the first cycle after the datapath reset, and every line and the first APB transfer have a handshake in the first cycle after each reset.
     - R4
   * - ``session_third_wait``
     - B's copy of each new session's first packet fails while A's copy is still arriving, and B's next packet is of a third session. That packet is dropped, A's copy starts the waiting session, and B's failed copy alone leaves the channel unchanged.
     - R1
   * - ``heartbeat_held``
     - Heartbeats and an end of session beyond E while the channel holds packets are held and bound ranges, the end of session right before a session change, and a heartbeat with nothing else held, which is held all the same, so the span below it is requested and released by its own timers.
     - 
   * - ``hold_soak``
     - Random shadows, bad checks, losses, requests with lost answers, heartbeats and session changes on four channels with backpressure. ``HOLD_FREE`` reads 0x2000 again once traffic ends.
     - R2
   * - ``chan_reset_inflight``
     - A channel reset written while a reply is being delivered and the FEC rebuild of the same range is in progress. The reply finishes, the rebuilt packet is dropped, the held packets are discarded, and the channel starts again with the session flag. Seven copies write the reset 20 cycles apart across the reply, and the cover points require the reply in flight at every reset.
     - R4 (hold part)
   * - ``hold_soak_stall``
     - A second random mix on three lines with corrupted fields, skews of both signs, a server that loses and doubles answers, two session changes in a row, and 2,000-cycle sink stalls.
     - R2, R7
   * - ``latency_hold_return``
     - A channel holds behind losses, catches up and returns to the direct lane while B carries a second channel near line rate. Latency at most 12.
     - R8
   * - ``reply_late_copy``
     - B fills a range after its request left and before the slow reply, which is then a late duplicate.
     - 
   * - ``reply_after_fec``
     - A packet lost on A, B and R is requested before its block can be rebuilt, FEC fills the range, and the slow reply counts ``REPLIES_LATE``.
     - 
   * - ``retry_exhaust``
     - The server ignores three requests, so the range is released after ``RETRY_LIMIT`` requests. A later range is filled by a reply.
     - 
   * - ``rate_limit``, ``req_backpressure``
     - A loss burst on eight channels. Requests are spaced by ``REQ_RATE`` and answered, in the second case with ``m_req_tready`` high one cycle in ten.
     - 
   * - ``dp_reset_request``
     - Datapath resets written while request frames are partly sent on ``m_req`` ready three cycles in a hundred. The reset waits for the frame to end. Five resets on three channels 130 cycles apart sweep 300 to 1,100 cycles after each loss.
     - 
   * - ``hw_reset_request``
     - Hardware resets while request frames are partly sent on ``m_req`` ready three cycles in a hundred. A cut frame is left out of the checks, and the next loss is requested in a whole frame. Five resets on three channels sweep as in ``dp_reset_request``.
     - 
   * - ``stale_irq``
     - A channel stops, its ``CHAN_STALE_LO`` bit and ``IRQ_STATUS.STALE`` rise and ``irq`` follows. The other channel stays clear.
     - 
   * - ``settings_regs``
     - Reset value, all ones and back on every setting and recovery server register, ``HOLD_FREE``, ``CHAN_STALE`` and the counters at 0x2180 before traffic, ``CTRL.REC_UNSOLICITED`` read back.
     - 
   * - ``request_latency``
     - The same losses on four channels at once, so requests are declared close together, with ``m_req`` always ready and ``REQ_RATE`` 8. Every request leaves within 32 cycles of the gap unit's decision (``make request-latency``).
     - 
   * - ``counters_hold``
     - Every counter read back after requests, lost and doubled answers, releases, duplicates and cancel records. The server has no copy of one lost packet, so its range is released after ``RETRY_LIMIT`` requests whichever requests are lost.
   * - ``release_divert_race``
     - A range release asked while the late packet before it is in its lane, diverted after its check passed. Nine fills put the diversion 1 to 31 cycles after the check, in two copies, and a release must be taken within a few cycles of a diversion report.
   * - ``admit_queue_full``
     - Lanes that report late behind runs of one-byte messages. The case asks for a line owing five admission reports and fails, because lanes 0 to 3 divert once 12 input beats wait, so a line owes at most two (the reasoning is in the case file).
   * - ``fix_admit_queue``
     - Every data packet of a block lost on all lines and rebuilt while the output is stalled, so the fix lane, which waits for room, owes its reports. The case asks for five owed reports on the fix lane and a withheld fix handle, under which a rebuilt packet waits and nothing is dropped. It fails: the rebuilt source presented each header only after the fix lane had reported the one before, so the fix lane owed at most one report.
   * - ``first_shadow_chan_reset``, ``first_shadow_dp_reset``
     - The first packet after the power-on, a channel or a datapath reset wins on A and fails after its messages went out. B's copy, decided while the check was open, is promoted and delivered from hold with the session flag and without the gap flag.
   * - ``heartbeat_shadow``
     - A heartbeat beyond a packet lost on A is held and fails its check, which Ethernet padding puts 400 cycles after its header. B's copy of the skipped packet arrives in between, fills the range and is delivered without the gap flag (``heartbeat_open_copy_delivered``).
   * - ``first_packet_divert``
     - The first packet after the power-on and a channel reset meets a full lane buffer under a stalled output and is diverted at its first message. Hold delivers it with the session flag.
   * - ``heartbeat_lane_divert``
     - A line heartbeat beyond E arrives while a packet of the channel is in lane A under a stalled output. It is held, the next packet goes direct and is diverted, and E moves in order with no gap flag and no request. Six copies place the heartbeat 40 to 340 cycles after the packet.
     - 
   * - ``first_divert_session_chan``, ``first_divert_session_dp``
     - The first packet after a channel or datapath reset meets a full lane buffer and is diverted at its first message, while B's packet of a new session waits for a switch or drains one. Copies sweep the new-session packet in single cycles from 3 before the first packet's header to 8 after. The held rest must carry the session flag.
     - 
   * - ``promote_wake_higher``
     - A failed first packet's B copy is promoted while A's next packet is held, and the copy's check passes within about 25 cycles of the failed packet's cancel record leaving lane A. The promoted copy must be delivered first and whole.
     - 
   * - ``promote_fifth_segment``
     - A failed first packet's shadow needs a fifth run of the channel in hold. The copy must be delivered first, and the missing packets fill the ranges with no gap flag.
     - 
   * - ``promote_store_full``
     - With the store filled by lines B and recovery under a 70,000-cycle stall, the shadow of a failed first packet finds no free page. The channel's next packet must then go direct as its first packet. On some channels B's copy comes after the failure and is held as the first packet of a promotion, which the full store drops, and the channel must not stall.
     - 
   * - ``promote_wake_radio``
     - ``promote_wake_higher`` with the failed first packet on R and its copy on B, the copy's check swept across lane R's cancel record leaving.
     - 
   * - ``promote_store_full_two``
     - A failed first packet with two shadows under a full store, one stored and one not. The stored one must be delivered first with the session flag.
     - 
   * - ``promote_lost_same_line``
     - Two channels' shadows arrive on line B while both winners are pending and the store is full, so the arbiter tracks only one of them.
     - 
   * - ``shadow_store_full_winner``
     - An ordinary winner whose shadow finds no free page fails. The span must be a range, requested and filled or released with the gap flag.
     - 
   * - ``hold_full_two_lines``
     - The same store fill without line A. The ranges of the dropped packets are released with the gap flag after the stall and no handle is freed twice.
     - 
   * - ``heartbeat_span_copy``
     - A heartbeat or end of session beyond a packet lost on A while B's copy of it is swept from 100 cycles before the beat to 475 after. Every copy fills the range below the beat and counts no ``DUPLICATE``. ``DUPLICATE`` and the other counters are read during the run and compared with the counts due at each read (``counter_times``).
     - 
   * - ``lane_small_stall``
     - Sixty one-message packets of 8 bytes on line A under a 20,000-cycle sink stall. The first 31 go direct. The 32nd arrives while 31 packets of lane A wait to finish, so the lane diverts it from its first message (``MSG_OVERFLOW``) and hold delivers the 32nd to 60th. The cover minimums (``counter_DIRECT`` 31, one divert report, ``MSG_OVERFLOW`` 1, 29 hold-lane messages) show that the lane reached its packet limit, and all 60 must be delivered once and in order. A lane that drops an input beat stops the run on the checker's ``a_input_drop`` assertion.
     - 
   * - ``first_failed_copy_held``
     - A first packet after the power-on, a channel and a datapath reset fails on A, and B's good copy is decided 0 to 5 cycles after A's last beat while A's cancel record waits in lane A. Sixteen copies sweep B in single cycles from 5 before to 10 after. The copy must be held and delivered as the channel's first packet with the session flag.
     - 
   * - ``heartbeat_beyond_e``
     - A heartbeat and an end of session with s = 6 at E = 3 after A lost 3..5, with B's copy 700 cycles later and ``SKEW_WINDOW`` at its reset value. The copy must fill the range with no gap flag and no ``DUPLICATE``.
     - 
   * - ``fifth_hole_plain``
     - Sequences 3 to 11 on A, every second one, inside a 30,000-cycle skew window with 2 never sent, and B's 4 to 12 after them. The fifth range releases 2, and 11 must be kept and delivered after 10 with ``HOLD_DROP`` 0.
     - 
   * - ``fifth_hole_fec``
     - A block of k 12 and n 18 with data 1, 3, 5, 7 and 9 lost on every line. The fifth range must wait for FEC, which rebuilds all five, so all 19 messages come with no gap flag.
     - 
   * - ``lane_small_stall_ab``
     - Eighty one-message packets of 8 bytes on both lines A and B at line rate, the leading line alternating, under a 20,000-cycle sink stall. A's copies go direct until 31 packets of lane A wait to finish, and the lane must divert the rest to hold. The cover minimums are ``counter_DIRECT`` 30, one divert report and ``MSG_OVERFLOW`` 1, and all 80 must be delivered once and in order.
     - 
   * - ``session_drain_wake``
     - Sixteen channels each hold 6 behind a range and then switch session, with packet sizes and spacing varied. The new session must start with the session flag.
     - 
   * - ``shadow_offer_leak``
     - Bad copies of 2 on B and A, R's good 2, B's 5 released from hold with its check open, and A's 5 offered and answered ``SHADOW``. R's duplicate 3-4 is swept in single cycles across the offer in two frame sizes of 5, and ``HOLD_FREE`` must read 0x2000 at the end.
     - 
   * - ``shadow_offer_leak_exact``
     - The line timings of ``shadow_offer_leak`` moved to B's 5 at t + 217 and A's 5 at t + 222 (up to 3 cycles apart between four templates), with R's 3-4 swept in single cycles from t + 200 to t + 259 over 60 channels. ``HOLD_FREE`` must read 0x2000 at the end, and an offer answered ``SHADOW`` must meet a line decision of its channel in the same cycle at least once.
     - 
   * - ``shadow_offer_leak_check``
     - The line timings of ``shadow_offer_leak_exact`` with the body of B's and A's 5 at 48, 56, 64 or 72 bytes, so B's last beat comes from 6 cycles before hold's offer of A's 5 to 1 cycle after it, with R's 3-4 swept in single cycles from t + 220 to t + 235. Where B's check is reported in the cycle hold's source register sees the ``SHADOW`` grant, A's 5 must still be freed, and ``HOLD_FREE`` must read 0x2000 at the end.
     - 
   * - ``shadow_offer_leak_sweep``
     - The timings of ``shadow_offer_leak_exact``'s first template with the body of 5 at 80 to 100 bytes, so B's 5 passes its check 4 to 11 cycles after hold's offer of A's 5, and R's 3-4 swept in single cycles from 7 before the offer to 8 after. ``HOLD_FREE`` must read 0x2000 at the end.
     - 
   * - ``shadow_offer_leak_skew``
     - The same with A's 5 at t + 220 to t + 224 against B's 5 at t + 217, and B's check about 8 cycles after the offer. ``HOLD_FREE`` must read 0x2000 at the end.
     - 
   * - ``dp_reset_open_check``
     - ``SW_RESET`` written after the third message of a 12-message A packet with a bad check has left, in three copies 30 cycles apart. The frame must end and its cancel record leave before the clear.
     - 

Cover points
------------

The checker counts these in every run. A case lists the minimums it needs in ``cover``.
``make coverage`` adds them up over every case, beside the line and branch coverage of the
RTL and the ``cover property`` points of the bound checkers (``doc/coverage.rst``).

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
   * - ``hold_lane_messages``, ``cancel_tid_*``
     - Messages on the hold lane, cancel records per TID.
   * - ``session_commit``, ``session_wait_dropped``, ``session_third_discarded``, ``session_previous_dropped``
     - Session switches committed by a good check, waits ended because every packet of the session failed, and packets marked as third or previous session.
   * - ``heartbeat_held``, ``copy_beyond_half_sequence``, ``rebuilt_packets``
     - Holes checked below a heartbeat decided while the channel held packets, lost copies excused by the serial compare, and rebuilt packets bound by the FEC reference.
   * - ``heartbeat_open_copy_delivered``, ``heartbeat_shadow_promoted``
     - Copies decided while a heartbeat beyond them had its check open and then failed, delivered on any lane, and those delivered from hold after the failed check.
   * - ``dp_reset_check_open``, ``dp_reset_open_messages``
     - Delivered packets whose check was open at a ``SW_RESET`` write and failed, and the most messages one of them had delivered by the write.
   * - ``gap_release``, ``releases``, ``release_fifth_range``, ``release_with_overflow``, ``release_at_session_switch``, ``release_by_heartbeat``, ``copy_lost_to_overflow``
     - Released ranges seen in the output, those released early and excused by a fifth range, a full store or a session switch, those below a heartbeat or end of session, and good copies that found the store full.
   * - ``session_switch_in_output``
     - Session changes seen by the sink.
   * - ``first_shadow_promoted``, ``first_shadow_from_hold``, ``first_packet_from_hold``
     - Restarts after a failed first packet at one of its shadows (and those on the hold
       lane), and first packets after a reset delivered only on the hold lane, which their
       lane diverted at their first message.
   * - ``heartbeat_shadow_promoted``, ``heartbeat_behind_lane``
     - Copies decided while a heartbeat beyond them had its check open, delivered from hold
       after it failed, and heartbeats taken as held because a packet of the channel was
       still in a line's lane.
   * - ``chan_reset_reply_open``, ``chan_reset_after_parity``
     - Channel resets written after the header of a delivered recovery-line packet of the
       channel and before its last beat or message, and within 300 cycles after a radio
       parity frame of the channel ended.
   * - ``req_requests``, ``req_retries``, ``req_request_ranges``, ``req_frame_across_dp_reset``, ``req_frames_cut_by_hw_reset``
     - Request frames, repeats of a range, distinct ranges, a frame in progress when a datapath reset was written, and frames cut by a hardware reset.
   * - ``stale_reads``
     - ``CHAN_STALE`` reads compared.
   * - ``gap_req_unsent``
     - Request decisions of the gap unit that no request frame followed.

With the hold rules ``counter_*`` and ``direct_with_skip`` are estimated from the input
and the output, because the checker takes no decisions. ``log_*`` points exist only with
the decision model.

Resets and interrupt
--------------------

The testbench logs ``irq`` in ``events.txt``, and the APB script has ``WAIT_DP`` to
place a transfer in the first cycle after a datapath reset and ``IDLE`` to wait for the
end of traffic before the final reads. A line abandons a frame cut by a hardware reset.
After a hardware reset the first APB transfer has its setup phase in cycle r + 2, and the
testbench requires every transfer that starts in the first cycle after a reset to
complete as at any other time, with no wait state except for a channel status read. The
lines leave a hardware reset one cycle after APB (``ready_delay`` 3, ``apb_ready_delay``
2). We ran the cases that depend on this with the hold store in the build:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Case
     - Result
     - Notes
   * - ``counters_irq``
     - pass
     - The ``irq`` check is on and compares ``irq`` at every ``IRQ_STATUS`` read.
   * - ``reset_traffic``
     - pass
     - Every line and APB had a handshake in the first cycle after the hardware and the datapath reset.
   * - ``reset_apb_access``
     - pass
     - The first transfer after the datapath reset is a ``CHAN_STATE`` read, which takes its one wait state.
   * - ``held_resets``
     - pass
     - Packets held in each reset. Every line and APB had a handshake in the first cycle after the hardware and the datapath reset.

Not covered yet
---------------

* The rule that a first packet that cannot go direct is held is checked only after a
  failed first packet, through the packet at which the channel starts again. A first
  packet after a channel reset that meets another line's packet still in its lane is not
  placed on purpose.
* ``shadow_offer_leak`` puts R's duplicate in every cycle from 3 before to 4 after hold's
  offer answered ``SHADOW`` (a line header cannot meet an offer 2 cycles later, because
  offers take cycles with no line event), with the winner's last beat about 6 or 20 cycles after
  the offer. No page leaked in these runs, so the case does not reach the leak.
  ``shadow_offer_leak_check`` reaches it, with the winner's ``arb_res`` in the cycle after the
  grant.
* The decision model of builds without the hold store still moves E at a heartbeat
  beyond it. Every shipped build has the hold store.
* Release timers are checked only from below: a copy that arrived before the earliest
  cycle at which the timers could release its range must fill it.

* The syndrome and rebuild invariants are checked in the FEC unit testbenches
  (``doc/fec_verification.rst``). At the top level a rebuilt message is checked against
  the FEC reference decoder by bytes and sequence only, not by timestamp.
* The hold checker has been run on the hold RTL in hfh_top only since hfh_hold joined
  ``rtl/hfh_top.f``. The idealized device's hold form, on which its self-tests run, has
  no resets, heartbeats, store limit or requests.
* The exact cycle of a release, a request or a retry is not predicted. Releases are
  checked against the earliest cycle at which they are allowed, and requests against
  ``REQ_RATE``, ``REQ_RETRY`` and ``RETRY_LIMIT``.
* The 32-cycle request target is measured from an internal signal of the gap unit,
  probed inside the design, because the interface specification counts it from that
  internal cycle. It is measured only in a case whose request output is always ready
  (``request_latency``). Built without the decide probe (``TOP_GAP_DECIDE=0``), a request
  that waited inside the gap unit is reported apart as a lower bound.
* Whether a channel holds packets when a heartbeat arrives is judged from the output, so
  a channel that holds only shadows or packets freed later is taken as not holding.
* A release that is late (the range waited past its timeouts) is not detected, only a
  held packet that is never delivered by the end of the run.
* The protocol-model counterexamples run under whichever rules the build selects. Their
  hold forms with the exact sequences of the model traces are planned.
* Counters are not compared in cases with a reset, because events at a reset boundary
  are not predicted.
* A packet of a channel in the first cycle after its channel reset clears is not placed
  on purpose. The script polls ``CHAN_RESET`` and continues when ``BUSY`` reads 0.
* The model never checks the exact cycle of a counter event against ``COUNTER_CLEAR``,
  only the 32-cycle window around it.

Planned tests
-------------

These tests are not written yet. The last column names the finding of the design review
note that the test covers.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Checks
     - Design review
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

The top-level FEC cases are listed in ``doc/fec_verification.rst``.

Self-test
---------

``python3 -m pytest dv/tlm`` runs the unit tests of the tools: frames against the model's
parser and scapy's own dissection, the profiles, the FEC header and column layout, the
encoder against independent syndromes, the decoder on random erasures and errors, and
the checker on a capture from an idealized device (``dv/tlm/synth.py``) that must pass,
and on copies of it with one fault each (a lost beat, a changed byte, flag or timestamp,
a duplicate, a late output, a removed cancel record, a missing input beat, a counter off
by one, a missing file, a garbage line) that must fail. The same capture without losses is checked under the
hold rules, where it must pass, and with each fault, a removed message and a removed
message with the next one flagged as a gap, where it must fail. The idealized device
also has a hold form: a packet lost on A is filled by B's late copy from the hold lane,
and one lost on both lines is released with the gap flag.
That capture must pass, and must fail once the case claims a skew window longer than the
device waited. The hold form also keeps shadows, promotes them after a bad winner check,
frees held packets that fail, and holds a new session's packets until one passes its
check, then drains the old session and starts the new one, and drops a packet of a third
session while one waits. The cases without resets,
heartbeats or requests (``race_release``, ``latency_hold_return``, ``range_timeout``,
``five_ranges``, ``shadow_bad_winner``, ``shadow_good_early``, ``tentative_fail``,
``pending_hold``, ``late_bad_fcs``, ``wrap_session_gap``, ``corrupt_hold``,
``ce1_session_cancel``, ``review_corrupt_session`` and ``session_third_wait``) must pass
on it. ``shadow_bad_winner`` without its hold lane must fail, and so must
``session_third_wait`` on a device that delivers the third session's packet. Request frames built with scapy must pass the tshark check, and fail it with a
broken IPv4 checksum or a wrong source port.

The test ``top_server_model`` runs the recovery server model and the request capture on
their own bench (``dv/top/server``). Five requests go in, and the answers must be the
overlapping stock packets of the matching server and session only, in order, no earlier
than the delay after each request, with a lost request, a doubled answer, a left-out
packet, a bad frame check and a 1-byte sequence that wraps. A case that requires a missing unit must
fail.
