Hecho-FH microarchitecture
==========================

The block is one clock domain. Four receivers (``hfh_rx``) parse the MAC streams and
push raw payload beats with a header record per packet. The arbiter (``hfh_arb``) owns
every channel's sequence state and decides per packet whether its lane delivers it. The
message unit (``hfh_msg``) splits packets into messages, shifts each message to byte lane
0, and interleaves six lanes on the output. The register unit (``hfh_csr``) holds the
configuration, the time counter and the counters, and sequences the datapath reset.

::

   s_a ──► hfh_rx[A] ──beats──────────────────────────► hfh_msg lane 0 ─┐
   s_b ──► hfh_rx[B] ──beats──────────────────────────► hfh_msg lane 1 ─┤
   s_r ──► hfh_rx[R] ──beats──────────────────────────► hfh_msg lane 2 ─┼─► m_msg
   s_rec ► hfh_rx[REC] ─beats─────────────────────────► hfh_msg lane 3 ─┤
              │ header records, frame checks                 ▲          │ lanes 4, 5 (later)
              └────────────────► hfh_arb ──decisions, cancels┘          │
                                   ▲  └◄── packet done events ◄─────────┘
                      hfh_csr (APB, tables, profiles, time, counters, resets)

Conventions
-----------

* Multi-line buses are flat vectors, line l in bits ``[l*W +: W]`` with A = 0, B = 1,
  R = 2, recovery = 3. Lane buses use the lane number the same way.
* Field positions, widths and encodings are in ``rtl/include/hfh_defs.vh``. Register
  addresses are in ``rtl/include/hfh_regs.vh``.
* Every unit has ``clk``, ``rst_n`` and ``clear``. ``clear`` is the datapath reset from
  ``hfh_csr`` and returns every control state to its reset value in one cycle.
* Event outputs are one-cycle pulses with no backpressure.

Receiver to arbiter and message unit
------------------------------------

A receiver has no ready on its output. For every packet it passes on, it sends, in this
order of first appearance: the payload beats, exactly one header record, and exactly one
frame-check event. The header record may come before, during or after the beats. The
frame-check event comes in the same cycle as the header record or later, and never
before the packet's last beat. It comes no later than the cycle of the next header
record of the same line, which the arbiter relies on (a header that finds its line's
previous check still open is dropped as ``HOLD_DROP``).

.. list-table:: Beat stream (per line)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rx_beat_valid``
     - 1
     - A beat of a passed packet.
   * - ``rx_beat_data``
     - 64
     - Raw frame bytes, as received (no realignment).
   * - ``rx_beat_keep``
     - 8
     - As received.
   * - ``rx_beat_first``
     - 1
     - First beat passed for this packet: the beat that holds venue payload byte 0.
   * - ``rx_beat_last``
     - 1
     - Frame's last beat (the input TLAST). Bytes past the payload length are padding.

.. list-table:: Header record (per line)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rx_hdr_valid``
     - 1
     - One cycle per passed packet.
   * - ``rx_hdr_kind``
     - 3
     - ``HFH_KIND_*``: data, heartbeat, end of session, parity, drop.
   * - ``rx_hdr_channel``
     - 6
     - Channel from the line's table.
   * - ``rx_hdr_session``
     - 80
     - Session bytes, byte 0 in bits 7:0, unused bytes zero.
   * - ``rx_hdr_seq``
     - 64
     - First sequence s, zero-extended from the profile width.
   * - ``rx_hdr_count``
     - 16
     - Message count c (1 when the profile's count width is 0).
   * - ``rx_hdr_plen``
     - 11
     - Venue payload length in bytes.
   * - ``rx_hdr_poff``
     - 3
     - Byte lane of venue payload byte 0 in the first beat.
   * - ``rx_hdr_time``
     - 64
     - Time counter at the frame's first beat.
   * - ``rx_hdr_tag``
     - 4
     - Packet tag, incremented per passed packet of the line.
   * - ``rx_hdr_fec``
     - 32
     - R only: {type, position[5:0], k[6:0], n[6:0], block[7:0], 3'b000}. Zero on other lines.

.. list-table:: Frame-check event (per line)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rx_fc_valid``
     - 1
     - One cycle per passed packet.
   * - ``rx_fc_bad``
     - 1
     - Bad MAC verdict or truncated frame.
   * - ``rx_fc_tag``
     - 4
     - Tag of the packet.

Receivers also output ``rx_event[HFH_RX_EV_N-1:0]``, counter pulses for ``hfh_csr``.
The parity packets of R are passed with kind parity so the FEC units can take them from
the same stream later. The arbiter discards them.

Arbiter to message unit
-----------------------

The arbiter sends one decision per header record of lines 0 to 3 to the lane of that
line, in the order of the records. A lane pairs decisions with its packets in order.

.. list-table:: Decision (per lane, lanes 0 to 3)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``arb_dec_valid``
     - 1
     - Decision for the lane's oldest undecided packet.
   * - ``arb_dec_action``
     - 2
     - ``HFH_ACT_DISCARD`` or ``HFH_ACT_DIRECT`` (hold and shadow later).
   * - ``arb_dec_channel``
     - 6
     - Channel.
   * - ``arb_dec_seq``
     - 64
     - Sequence of the first delivered message (s plus skip), masked to the profile width.
   * - ``arb_dec_skip``
     - 16
     - Leading messages to skip.
   * - ``arb_dec_count``
     - 16
     - Message count c of the packet.
   * - ``arb_dec_plen``
     - 11
     - Venue payload length.
   * - ``arb_dec_poff``
     - 3
     - Byte lane of venue payload byte 0 in the first beat.
   * - ``arb_dec_moff``
     - 8
     - First-message offset from the profile.
   * - ``arb_dec_lenfmt``
     - 4
     - {``LEN_INCL``, ``LEN_LE``, length width[1:0]} from the profile.
   * - ``arb_dec_seqw``
     - 4
     - Sequence width in bytes, for wrapping s plus i.
   * - ``arb_dec_time``
     - 64
     - Arrival timestamp.
   * - ``arb_dec_flags``
     - 3
     - {recovered, session, gap} for the first delivered message.
   * - ``arb_dec_epoch``
     - 1
     - Diversion epoch of the channel at the decision (see `Diversions`_).

.. list-table:: Check result (per lane, lanes 0 to 3)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``arb_chk_valid``
     - 1
     - The frame check of the lane's pending direct packet (its most recently decided direct packet) is resolved. Sent only for direct packets.
   * - ``arb_chk_bad``
     - 1
     - The check failed. The lane appends a cancel record after the packet's last message.
   * - ``arb_chk_channel``
     - 6
     - Channel.
   * - ``arb_chk_first``
     - 64
     - d, the first cancelled sequence.
   * - ``arb_chk_end``
     - 64
     - s + c, exclusive.
   * - ``arb_chk_time``
     - 64
     - Timestamp of the cancelled packet.

A decision for a packet always reaches its lane before that packet's check result, and
the check result of a direct packet always reaches the lane before the next decision of
that lane. The lane must accept a decision and a check result in the same cycle.

``arb_chan_clear_valid`` and ``arb_chan_clear_channel`` pulse when a channel reset
completes, so the message unit clears its per-channel flags for that channel.

Message unit to arbiter
-----------------------

``msg_done_valid[HFH_LANES-1:0]`` and ``msg_done_channel[HFH_LANES*6-1:0]`` pulse when
a lane has sent (or dropped) the last output beat of a direct packet and its check result
has arrived, and, for a bad check, its cancel record has been sent. The arbiter counts, per channel, packets decided direct minus
packets done, and treats a channel with a non-zero count as having a packet in the
lanes other than the header's own line, and keeps the lane of the channel's last
direct packet for that compare. ``msg_gap_channel`` events are not needed: a lane that cuts a packet
(overflow, malformed message) marks the channel in its own per-channel gap flags, kept
in the message unit, so the channel's next delivered message carries the gap flag.

The message unit counts ``CANCEL``, ``GAP`` and ``MESSAGES`` at the output handshake.
The ``msg_done`` pulses of one lane need not follow packet order. On the fix and hold
lanes, a packet's decision may come only after its first beat is accepted, and
``*_beat_ready`` falls while the lane's input queue is full or six decisions wait.

``msg_idle`` is high when no lane holds a message partly sent and the output is
between messages. ``hfh_csr`` uses it for the datapath reset.

Register unit outputs
---------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``csr_enable``
     - 1
     - ``CTRL.ENABLE``.
   * - ``csr_clear``
     - 1
     - Datapath clear, high for 16 cycles. Drives every unit's ``clear`` and lowers ``s_*_tready``.
   * - ``csr_quiesce``
     - 1
     - High from a datapath reset request until the clear ends. The arbiter discards every new header while it is high, and the lanes start no new message.
   * - ``csr_tbl_addr``
     - 4 x 64 x 32
     - Table addresses, line l entry e at ``[(l*64+e)*32 +: 32]``.
   * - ``csr_tbl_port``
     - 4 x 64 x 16
     - Table ports, same order.
   * - ``csr_tbl_valid``
     - 4 x 64
     - Valid bits.
   * - ``csr_chan_prof``
     - 64 x 3
     - Profile index per channel.
   * - ``csr_chan_fec``
     - 64
     - FEC enable per channel (*later*).
   * - ``csr_prof``
     - 8 x ``HFH_PROF_W``
     - Packed profiles (``HFH_PF_*`` positions).
   * - ``csr_time``
     - 64
     - Time counter.
   * - ``csr_chan_rst_valid`` / ``csr_chan_rst_channel``
     - 1 / 6
     - Start a channel reset (one-cycle pulse).
   * - ``csr_stat_channel``
     - 6
     - Channel whose state the register unit reads.

The arbiter answers with ``chan_rst_busy`` (high until the channel reset completes),
``arb_stat_expect[63:0]`` and ``arb_stat_state[7:0]`` one cycle after
``csr_stat_channel``, and ``arb_event[HFH_AM_EV_N-1:0]``. The message unit adds its
``msg_event[HFH_AM_EV_N-1:0]`` to the same vector at the top level by OR. The arbiter
raises ``DIRECT``, ``DUPLICATE``, ``OLD_SESSION``, ``SESSION``, ``HOLD_DROP``,
``HEARTBEAT``, ``EOS`` and ``CHAN_RESET_DROP``. The message unit raises ``CANCEL``,
``GAP``, ``MSG_OVERFLOW``, ``MSG_MALFORMED`` and ``MESSAGES``. Several lanes may raise
the same event in one cycle, so ``msg_event`` is a count per event: it is
``HFH_AM_EV_N`` fields of 3 bits, and ``arb_event`` uses the same 3-bit fields.

Latency path
------------

The in-order path is budgeted at 8 cycles from input register to output register:
receiver fields 3, arbiter decision 2 while the payload beats wait in the lane, message
shift and lane buffer bypass 2, output register 1. Up to 3 more cycles are spent waiting
for the next input beat when an output beat spans two input beats, and 1 on a beat
collision with another direct lane.

The message unit beats this budget by one cycle with a cut-through path. In a cycle when
no head beat is sent, one direct lane whose buffer is empty may put the beat its splitter
writes straight into the output register. An input beat then reaches the output 4 cycles
after its input handshake when nothing else competes. Bursts of short messages on three
lanes at once use the saved cycle to stay within 12.

Hold, gap, FEC and request interfaces
-------------------------------------

The units added beside the main path meet at the interfaces below. Widths are in
``rtl/include/hfh_defs.vh``. Every event output is a one-cycle pulse, and a port with a
ready transfers when valid and ready are both high.

::

   rx x4 ─ beats, headers, checks ─┬─► hfh_arb ─ decisions, handles ─► hfh_hold ─► hold lane
                                   │     ▲ ▲ offers, grants, E writes  │  ▲ ▲
                                   │     │ └───── fix headers ◄──┐     │  │ └ suspect rows
                                   ├─► hfh_fec ─ rebuilt beats ──┴─────┼──┘
                                   │   (syn, era, kes, fix)            │ range events
                                   │     │ busy, failures              ▼
                                   │     └────────────────────────► hfh_gap ─► hfh_req ─► m_req
                                   └── recovery headers and decisions ───────────┘

Sources
~~~~~~~

Packets enter the hold store from five sources, the four lines and ``hfh_fix``, which
we number like the lanes (A 0, B 1, R 2, recovery 3, fix 4). The hold lane (5) is the
output of the store. Every packet of a source that the arbiter does not discard is
written to the store under a handle, including direct packets. A direct packet keeps
its handle until its lane reports that every message was admitted, so a lane whose
buffer fills can hand the rest of the packet to hold without copying it.

Arbiter decisions to hfh_msg and the hold store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-line decision bus ``arb_dec_*`` keeps its fields and gains a handle. The fix
lane has the same bus as ``fix_dec_*`` (see `Rebuilt packets`_).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``arb_dec_action``
     - 2
     - ``HFH_ACT_DISCARD``, ``HFH_ACT_DIRECT``, ``HFH_ACT_HOLD`` or ``HFH_ACT_SHADOW``.
       The lane delivers only ``DIRECT``. The store keeps every packet that is not
       ``DISCARD``.
   * - ``arb_dec_handle``
     - 10
     - Store handle of the packet when the action is not ``DISCARD``.

Message admission (hfh_msg to hfh_arb)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lane takes a message into its buffer only when the whole message fits. For every
direct packet each lane (0 to 5) reports once, in packet order, how far it got.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``msg_admit_valid``
     - 6
     - The lane is done admitting its oldest direct packet that has not reported.
   * - ``msg_admit_divert``
     - 6
     - 0: every message the lane was to deliver was admitted, or the packet was cut
       (malformed, truncated). 1: message ``msg_admit_index`` did not fit, and neither it
       nor any later message of the packet was admitted.
   * - ``msg_admit_index``
     - 6 x 16
     - Message index within the packet (from 0, counting skipped messages) of the first
       message not admitted. ``c`` when none is left.
   * - ``msg_admit_channel``
     - 6 x 6
     - Channel, for checking.
   * - ``msg_admit_follow``
     - 6
     - With ``msg_admit_divert`` 1: the packet follows a diverted packet of its channel with
       the same epoch and was diverted whole. ``msg_admit_index`` is then its skip.

On a diversion the arbiter moves E and the pending winner's end back to ``s + index``,
and the packet stays in the store as a held packet whose first undelivered message is
``index``. Lanes 4 and 5 wait for buffer space instead, so they never divert, and their reports
always have ``msg_admit_divert`` 0. The lane sends no gap flag for a diverted packet, and
its ``msg_done`` follows as for any direct packet.

Diversions
^^^^^^^^^^

A diversion moves E back, but the arbiter writes the new E two or more cycles after the
report, and packets of the channel decided ``DIRECT`` on the same lane before that write
are already queued behind the diverted one. They must not overtake the diverted
messages, so they are diverted whole:

* The arbiter keeps a 1-bit diversion epoch per channel and sends it with every decision
  (``arb_dec_epoch``). The epoch toggles when a leading diversion of the channel writes E.
  ``clear`` and a channel reset clear it.
* A lane that diverts a packet marks the channel with the packet's epoch (a table of 64
  marks per lane). A later direct packet of a marked channel with the same epoch admits
  no message and reports ``msg_admit_divert`` 1, ``msg_admit_follow`` 1 and its skip as
  index. A packet with the other epoch clears the mark and runs as usual.
  ``arb_chan_clear_valid`` and ``clear`` clear the marks.
* The arbiter applies a follow report to the pending winner's record end only (s + index
  when the packet is the pending winner) and never writes E for it. hfh_hold keeps the
  packet as held from message ``index``, as for any diversion.
* A follow report of a packet that was not decided before the E write of an earlier
  diversion of its channel from the same lane (a mark left from an ignored diversion, or
  one that outlived its epoch) is applied as a leading diversion from the packet's skip.

Decisions after the write carry the other epoch. They are ``HOLD`` while the diverted
packet is held, so every direct packet of the old epoch was decided before the write.

Hold store (hfh_hold_store)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The store keeps packet bytes in pages of the 8,192 x 256-bit single-port memory. It
knows nothing of sequences. The ordering part of hfh_hold owns the handles, the
per-channel segments, the shadows and the ranges, and drives the store through these
ports.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``src_beat_valid`` ``src_beat_data`` ``src_beat_keep`` ``src_beat_first`` ``src_beat_last``
     - in
     - 5, 5 x 64, 5 x 8, 5, 5
     - Beat streams of the five sources, as ``rx_beat_*``. Lines 0 to 3 cannot be
       stalled. Source 4 transfers only while ``fix_beat_ready`` is high.
   * - ``fix_beat_ready``
     - out
     - 1
     - The fix gatherer can take a beat. Never depends on ``src_beat_valid``.
   * - ``src_dec_valid`` ``src_dec_keep`` ``src_dec_handle``
     - in
     - 5, 5, 5 x 10
     - One decision per packet of a source, in packet order, paired like the lanes pair
       theirs. ``keep`` 0 drops the packet's beats. A decision may arrive before, during
       or after the packet's beats.
   * - ``st_done_valid`` ``st_done_handle`` ``st_done_ok`` ``st_done_beats``
     - out
     - 1, 10, 1, 8
     - A kept packet is completely written (``ok`` 1, its beat count), or it could not be
       stored because the memory was full (``ok`` 0, its pages are already free). One per
       cycle, queued inside.
   * - ``st_free_valid`` ``st_free_ready`` ``st_free_handle``
     - in, out, in
     - 1, 1, 10
     - Return a handle's pages. A handle that is still being written is freed when its
       last beat arrives.
   * - ``st_rel_valid`` ``st_rel_ready`` ``st_rel_handle``
     - in, out, in
     - 1, 1, 10
     - Start reading a handle out on the hold lane. The read may start before the
       packet is completely written and never overtakes the writer. A release does not
       free the handle.
   * - ``st_rel_first``
     - out
     - 1
     - Pulses in the cycle the first beat of a release is accepted by the hold lane, so
       that its decision may follow.
   * - ``hold_beat_valid`` ``hold_beat_ready`` ``hold_beat_data`` ``hold_beat_keep`` ``hold_beat_first`` ``hold_beat_last``
     - out, in, out
     - 1, 1, 64, 8, 1, 1
     - Released beats to the hold lane of hfh_msg, the same beats as written.
   * - ``sus_wr_valid`` ``sus_wr_ready`` ``sus_wr_row`` ``sus_wr_data`` ``sus_wr_last``
     - in, out, in
     - 1, 1, 6, 64, 1
     - Suspect row writes from hfh_syn, beats 0 to 184 of one row in order, 8 columns a
       beat, column 8i in bits 7:0 of beat i.
   * - ``sus_done_valid`` ``sus_done_row`` ``sus_done_ok``
     - out
     - 1, 6, 1
     - A row is stored, or it was dropped because the memory was full.
   * - ``sus_free_valid`` ``sus_free_row``
     - in
     - 1, 6
     - Return a row's pages.
   * - ``sus_rd_valid`` ``sus_rd_ready`` ``sus_rd_row`` ``sus_rd_word``
     - in, out, in, in
     - 1, 1, 6, 6
     - Read word w (columns 32w to 32w + 31) of a stored row, for hfh_fix.
   * - ``sus_rsp_valid`` ``sus_rsp_data``
     - out
     - 1, 256
     - Read data, in request order, column 32w in bits 7:0.
   * - ``hold_free_words``
     - out
     - 14
     - Free words of the memory, shown in ``HOLD_FREE``.

Write gathering of the four lines has priority on the memory port, so a line beat is
never lost while pages are free. Suspect writes, suspect reads and the release reader
share the remaining cycles in a fixed order.

Ranges (hfh_hold to hfh_gap)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ranges of a channel are the holes between E and its held packets of the current
session. hfh_hold derives them and keeps each in one of four range slots per channel for
as long as it exists, so hfh_gap can keep its timers by slot.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``rng_valid`` ``rng_kind`` ``rng_channel`` ``rng_slot`` ``rng_first`` ``rng_end``
     - hold to gap and req
     - 1, 2, 6, 2, 64, 64
     - ``HFH_RNG_OPEN`` (new tentative range), ``HFH_RNG_REAL`` (a held packet beyond it
       passed its check), ``HFH_RNG_UPDATE`` (bounds moved), ``HFH_RNG_CLOSE`` (filled,
       withdrawn or released). Bounds are ``[first, end)`` at the profile's sequence
       width. One event per cycle.
   * - ``rng_force_valid`` ``rng_force_channel``
     - hold to gap
     - 1, 6
     - The store overflowed for this channel, or it needed a fifth range. The gap unit
       releases the channel's head range at once.
   * - ``gap_rel_valid`` ``gap_rel_ready`` ``gap_rel_channel`` ``gap_rel_slot`` ``gap_rel_reason``
     - gap to hold
     - 1, 1, 6, 2, 2
     - Release a real range with the gap flag. Hold releases it and every range before
       it, as soon as the channel has no pending winner, by setting E to its end through
       the arbiter. Each released range is closed with ``HFH_RNG_CLOSE``.
   * - ``gap_req_valid`` ``gap_req_ready`` ``gap_req_channel`` ``gap_req_slot`` ``gap_req_first`` ``gap_req_count`` ``gap_req_retry``
     - gap to req
     - 1, 1, 6, 2, 64, 16, 1
     - Ask for a retransmission of ``count`` messages from ``first`` (the range, cut to
       65,535 messages). ``retry`` marks a repeated request of the same range.

The gap unit also takes ``fec_busy`` (64, a block of the channel is in flight in
hfh_syn) and ``fec_fail_valid`` with ``fec_fail_channel`` (hfh_fix could not rebuild a
packet of the channel), after which the channel's ranges that are real, and those
declared within 257 to 512 cycles, stop waiting for FEC (see the gap unit's Policy).

Sessions and held channels (hfh_arb and hfh_hold)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The arbiter owns the sessions and E, and hfh_hold owns which packets are held. Two
signals and one flag carry what each side needs of the other.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``hold_chan_busy``
     - hold to arb
     - 64
     - The channel has a kept packet of its current session in hold (in a source
       register, a segment or the shadow table, or a release not yet decided on the hold
       lane). It rises in the cycle after the arbiter's ``HOLD`` decision leaves stage 2
       at the latest and falls one cycle after the last such packet leaves.
   * - ``arb_dec_flags[1]`` and ``fix_dec_flags[1]`` with ``HOLD``
     - arb to hold
     - 1
     - The held packet belongs to a new session of the channel (neither current nor
       previous, or the session of a switch in progress).
   * - ``hold_cand_start``
     - hold to arb
     - 1
     - The offered packet is the first of the new session, to be decided after the old
       session has drained.

A switch runs in three steps:

* Wait. A header of an unseen session is decided ``HOLD`` with the new-session flag, and
  the arbiter keeps the session in its spare slot. Later headers of that session are held
  the same way. A header of a third session while one waits is discarded and counted
  ``OLD_SESSION``. When every new-session packet of the channel has failed its check,
  the spare slot is dropped and nothing else changes.
* Drain. The first good check of a new-session packet (on ``arb_res``) commits the
  switch in the arbiter: the new session becomes current and the old one previous, so
  late line copies of the old session are dropped. E still counts the old session. hfh_hold
  sees the same good check, asks the release of every old range (each granted
  ``DIRECT`` with E moved to the range end and the gap flag) and offers the old held
  packets in order. New-session packets stay apart and bound no range.
* Start. Once no old packet is held, hfh_hold offers the lowest new-session packet whose
  check has passed, with ``hold_cand_start`` 1, when no held new-session packet below it
  has an open check. The arbiter grants ``DIRECT`` when no winner is pending and no
  packet of the channel is in the lanes (otherwise ``HOLD``), sets E to the packet end,
  and puts the session flag on the grant. The channel's other new-session packets are
  then placed in its segments against the new E.

A heartbeat or end-of-session header beyond E is held with count 0 when
``hold_chan_busy`` is set, a ``HOLD`` of the channel is in stages 1 and 2, or a packet
of the channel is in lanes 0 to 3 or diverted and not yet written back, and moves E with
gap pending otherwise. Held this way, it cannot move E past a packet that its lane then
diverts.

A first packet after a reset that fails with shadows, or that its lane diverts at its
first message, puts the channel into a promotion instead of back to no state. E stays
where the packet left it, hold places the former shadows (or the rest) at or behind E,
and the arbiter grants the lowest one that hold offers with a passed check as the first
packet, with the session flag. Copies of the span of a heartbeat winner, which has no
handle, are held behind E and offered again once its check wakes the channel.

Rebuilt packets
~~~~~~~~~~~~~~~

hfh_fix offers each checked rebuilt packet to the arbiter as a header, and streams its
venue payload from byte 0 (``poff`` 0) to the fix lane of hfh_msg and to gatherer 4 of
the store. A beat transfers only when both are ready.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``fix_hdr_valid`` ``fix_hdr_ready``
     - fix to arb, arb to fix
     - 1, 1
     - Header offer. The arbiter takes it in a cycle with no line header in its first
       stage.
   * - ``fix_hdr_kind`` ``fix_hdr_channel`` ``fix_hdr_session`` ``fix_hdr_seq`` ``fix_hdr_count`` ``fix_hdr_plen`` ``fix_hdr_time``
     - fix to arb
     - 3, 6, 80, 64, 16, 11, 64
     - As the fields of ``rx_hdr_*``, extracted from the rebuilt payload with the
       channel's profile. The time is the time counter when the rebuild finished.
   * - ``fix_beat_valid`` ``fix_beat_ready`` ``fix_beat_data`` ``fix_beat_keep`` ``fix_beat_first`` ``fix_beat_last``
     - fix to msg and store
     - 1, 1, 64, 8, 1, 1
     - Rebuilt payload beats. ``first`` on the first beat.

The arbiter answers on ``fix_dec_*`` (the decision bus, with handle) and, for a direct
rebuilt packet, sends a good check result on ``fix_chk_*`` at once, because a rebuilt
packet is released only after its CRC-32 passed. It sets the recovered flag.

Suspect rows and FEC state
~~~~~~~~~~~~~~~~~~~~~~~~~~

hfh_syn writes a suspect copy's column bytes to the store as row ``{slot, index}`` and
frees the rows of a slot when the slot is freed. hfh_fix reads them by word. Inside
``hfh_fec`` the units meet as follows.

.. list-table::
   :header-rows: 1

   * - From, to
     - Contents
   * - syn to era and fix
     - Per block job: slot, channel, block, n, k, b, fast or slow path, the mask of
       positions to erase (fast: every position not in; slow: the lost positions), the
       suspect mask and each suspect position's row index, and each data position's first
       sequence and count where known.
   * - era to fix
     - Fast path: 16 weights per erased data position, first position first, then done.
   * - era to kes
     - Slow path: the erasure locator of the lost positions and its degree e.
   * - fix and kes to syn
     - Read (fix, kes) and write (kes) of one 1,024-bit slot word by slot and word index.
       Column j of the word is bits ``[128j +: 128]`` and syndrome i of that column is
       ``[128j + 8i +: 8]``, S_i = sum over positions p of r_p alpha^((b+i)(n-1-p)).
   * - kes to fix
     - Slow path done for a slot, and one fail bit per column.
   * - fix to syn
     - Slot finished (rebuilt, complete or abandoned), so the slot and its suspect rows
       are freed and the block becomes the channel's last finished block.

A copy that hfh_syn drops under ring overrun before its add begins has written nothing, and
its position goes back to empty. If no other copy of the position is added, the job
erases it like a lost position, and a data position is in ``REBUILD`` unless
``syn_fix_skip`` marks it.

After the slow path a column's 16 bytes hold its e erasure values in increasing position
order, followed by up to t pairs (position with bit 7 set, error value), and zero bytes.

Register unit additions
~~~~~~~~~~~~~~~~~~~~~~~

``hfh_csr`` drives the settings of the later-units table of the interface specification
as ``csr_skew_window`` (16), ``csr_fec_wait`` (24), ``csr_gap_timeout`` (24),
``csr_retry_limit`` (4), ``csr_req_retry`` (24), ``csr_req_rate`` (16), ``csr_fec_b``
(8), ``csr_fec_settle`` (16), ``csr_block_timeout`` (24), ``csr_hold_timeout`` (24),
``csr_stale_timeout`` (32), ``csr_req_src_mac`` (48), ``csr_req_dst_mac`` (48),
``csr_req_src_addr`` (32), ``csr_req_src_port`` (16), ``csr_req_server_addr`` (8 x 32)
and ``csr_req_server_port`` (8 x 16), ``csr_chan_fec`` from ``CHAN_CFG.FEC_EN`` and
``csr_rec_unsolicited`` from ``CTRL.REC_UNSOLICITED`` (bit 2). It
takes ``hold_free_words`` (14), the header valid bits and channels of the four lines for
stale detection, and ``fx_event`` (``HFH_FX_EV_N`` fields of 3 bits) for the counters at
0x2180, which the units raise disjointly and the top level merges by OR, as with
``am_event``.

Requests and replies
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``sess_rd_channel`` / ``sess_rd_session``
     - req to arb / arb to req
     - 6 / 80
     - Session of the channel's E one cycle after the channel is given, from the state
       before that cycle's writes: the current session, or the previous one while a switch
       drains (until the start grant).
   * - ``req_chan_open``
     - req to arb
     - 64
     - The channel has an outstanding request. The arbiter discards a recovery-line
       data packet of a channel whose bit is low, unless ``CTRL.REC_UNSOLICITED`` is set,
       and raises ``HFH_FX_EV_REPLIES_UNMATCHED``.
   * - ``rx_hdr_*[3]``, ``arb_dec_valid[3]``, ``arb_dec_action[3]``
     - taps
     - 
     - hfh_req pairs each recovery-line header with its decision to match replies against
       outstanding requests and to count ``REPLIES`` and ``REPLIES_LATE``.
   * - ``req_idle``
     - req to csr
     - 1
     - No request frame is partly sent. The datapath reset waits for it.

Top-level wrappers
~~~~~~~~~~~~~~~~~~

``hfh_fec`` holds hfh_syn, hfh_era, hfh_kes and hfh_fix. Toward the top it takes the
``rx_beat_*``, ``rx_hdr_*`` and ``rx_fc_*`` buses of the four lines, ``csr_chan_fec``,
``csr_chan_prof``, ``csr_prof``, ``csr_time``, ``csr_fec_b``, ``csr_fec_settle``,
``csr_block_timeout``, ``quiesce`` and ``arb_chan_clear_valid`` /
``arb_chan_clear_channel``. It drives ``fix_hdr_*`` and ``fix_beat_*``, the ``sus_*``
ports of the store, ``fec_busy``, ``fec_fail_valid`` / ``fec_fail_channel``, its share of
``fx_event``, and ``fec_idle`` (no rebuilt packet partly sent). ``hfh_hold`` holds the
store and the ordering part, ``hfh_gap`` and ``hfh_req`` stand alone.

Memories
--------

Every RAM sits behind ``hfh_ram_1r1w`` (one write port, one registered read port) or
``hfh_ram_sp`` (one port). With ``HFH_ASAP7_MACROS`` an array of more than 4,096 bits is
tiled from the PDK's macros: the wrapper picks the kind with the least area over its
tiles, stacks rows of tiles for the depth and places columns side by side for the width,
and selects the row of a read with a registered row number. Smaller arrays, and the
inferred tables of up to 8,256 bits inside the units, are kept in flops.

.. list-table:: RAMs of the full-size design (64 channels)
   :header-rows: 1

   * - Unit
     - Instance
     - Words x bits
     - Tiles
     - Fill
   * - hfh_msg
     - ``g_lane[0..5].u_lane.u_lbuf.u_ram`` (6)
     - 512 x 211
     - 4 x 4 fakeregfile_128x64 each, 96 in all
     - 82 %
   * - hfh_syn
     - ``u_engine.g_slot[0..3].u_slot_ram`` (4)
     - 185 x 1,024
     - 16 fakeregfile_128x64 over 16 fakeregfile_64x64 each, 64 + 64 in all
     - 96 %
   * - hfh_syn
     - ``g_line[0..2].u_ring.u_ring`` (3)
     - 384 x 64
     - 3 x 1 fakeregfile_128x64 each, 9 in all
     - 100 %
   * - hfh_fix
     - ``u_buffers``
     - 2,048 x 96
     - 16 x 2 fakeregfile_128x64
     - 75 %
   * - hfh_fix
     - ``u_sched.u_load.u_wgt``
     - 256 x 128
     - 2 x 2 fakeregfile_128x64
     - 100 %
   * - hfh_gap
     - ``u_port.u_bounds``
     - 256 x 80
     - 2 x 2 fakeregfile_128x64
     - 62 %
   * - hfh_gap
     - ``u_scan.u_event_due``, ``u_scan.u_timer``, ``u_scan.u_sent_due``
     - 256 x 52, 256 x 56, 256 x 26
     - 2 x 1 fakeregfile_128x64 each
     - 81 %, 88 %, 41 %
   * - hfh_req
     - ``u_last_start``
     - 256 x 27
     - 2 x 1 fakeregfile_128x64
     - 42 %
   * - hfh_hold
     - ``u_offer.u_desc``
     - 1,024 x 255
     - 8 x 4 fakeregfile_128x64
     - 100 %
   * - hfh_hold
     - ``u_place.u_session.u_data``
     - 1,024 x 274
     - 8 x 5 fakeregfile_128x64
     - 86 %
   * - hfh_hold
     - ``u_chan.u_segs.u_bounds``
     - 64 x 592
     - 1 x 10 fakeregfile_64x64
     - 92 %
   * - hfh_hold
     - ``u_offer.u_link``, ``u_handles.u_list``, ``u_place.u_session.u_link``
     - 1,024 x 10 each
     - 8 x 1 fakeregfile_128x64 each
     - 16 %
   * - hfh_hold_store
     - ``u_handles``
     - 1,024 x 27
     - 8 x 1 fakeregfile_128x64
     - 42 %
   * - hfh_hold_store
     - ``u_pages.u_free_fifo``, ``u_pages.u_links``
     - 1,024 x 10 each
     - 8 x 1 fakeregfile_128x64 each
     - 16 %
   * - hfh_hold_store
     - ``u_port.u_mem`` (single port)
     - 8,192 x 256
     - 32 x 1 fakeram7_256x256
     - 100 %

In all the design holds 337 fakeregfile_128x64, 74 fakeregfile_64x64 and 32
fakeram7_256x256. At 281 um^2, 234 um^2 and 2,793 um^2 of LEF outline that is 94,700,
17,300 and 89,400 um^2 of macros before halos. Fill is the share of the tile bits that
hold data.

Notes for the floorplan:

* A syndrome slot of 185 words filled two rows of 128-word tiles, and its second row was
  less than half used. Its last 57 words now go to a row of 64-word tiles
  (``SHORT_LAST`` of the wrapper), which have the width of the 128-word tiles, so a slot
  is one block of 16 columns and two rows.
* The six lane buffers and the four slots are the large regular blocks. Each is a
  rectangle of equal tiles that the macro placer can abut.
* The store is a column of 32 large single-port macros and should sit next to the
  gather and read logic of ``hfh_hold_store``.
* Six lists of 1,024 entries of 10 to 27 bits take 8 tiles each at 16 % to 42 % fill,
  48 tiles in all. Folding 8 entries into one 80-bit word with the tile's write mask
  would need 2 tiles each, but a read and a write of two entries of one word then meet
  at one macro address, which the regfile leaves undefined. They are left as they are
  until their units can show such a pair never happens.
