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
