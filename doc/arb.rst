Sequence arbiter (hfh_arb)
==========================

The arbiter decides every header record of the four lines against its channel's
sequence state and sends one decision per header to the lane of the header's line. It
also resolves frame checks against the pending winners, sends the check results to the
lanes and runs channel resets. The decision latency is 2 cycles for every line, and up to
four headers and four frame checks are taken in every cycle.

The unit is split into seven modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_arb``
     - Stage 1 registers, frame-check match, the rebuilt-packet entry, and the instances
       below.
   * - ``hfh_arb_fields``
     - Stage 0 profile lookup, sequence mask, s + c, own-check detection, session compares
       between the cycle's headers, and the recovery-line filter bit.
   * - ``hfh_arb_forward``
     - Stage 0 serial compares and the pick of each header's E after stage 1.
   * - ``hfh_arb_cmp``
     - One serial-number compare of a candidate E against a header's s and s + c.
   * - ``hfh_arb_decide``
     - Stage 1 decisions of the cycle's four headers, in line order.
   * - ``hfh_arb_state``
     - Channel state, pending-winner records, channel reset, status and session reads.
   * - ``hfh_arb_out``
     - Stage 2 decision, check result and counter event registers.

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
     - Current, previous, and the slot that keeps the older session while a switch is
       tentative.
   * - current, previous
     - 2 + 2 + 1
     - Slot numbers of the current and previous session, and whether a previous one exists.
   * - gap pending
     - 1
     - E moved without a delivery (a heartbeat beyond E), so the next delivered message
       carries the gap flag.
   * - packets in lanes
     - 8
     - Direct decisions minus ``msg_done`` events.
   * - lane
     - 3
     - Lane of the channel's last direct packet.

A switch writes the new session into the free slot and moves the current and previous
pointers, so undoing it only moves the pointers back and no session value is copied.

Pending winners are kept per line, not per channel. A line has at most one packet whose
frame check is open, because the receiver sends a packet's frame check before or with the
next header of that line. The record holds the channel, the tag, d, s + c, the restore
value of E, the timestamp, the saved previous-session slot, the saved gap-pending bit,
and whether the packet is direct, the channel's first packet or a session switch. A channel
has a pending winner when a record names it. A frame check is matched by its line and tag.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - 0
     - t
     - Profile lookup, sequence mask, s + c, own-check detection, session compares between
       the cycle's headers, 64-bit serial compares, forwarding select.
   * - 1
     - t + 1
     - Frame checks, then headers in line order A, B, R, recovery. State and records are
       written at the end of the cycle.
   * - 2
     - t + 2
     - Decisions, check results and counter events leave registered.

Stage 0 compares each header's s and s + c with every value its E can have by the time
it is decided: the stored E, the restore value of the channel's pending winner, the ends of
the four headers in stage 1, and the ends of the earlier headers of its own cycle. Each
compare subtracts once (the multi-operand sums are one carry-save adder and one
carry-propagate adder) and takes the sign at bit 8w - 1 of the difference. This is the
same as shifting both operands so the width's top bit sits at bit 63.

At the end of stage 0 the E of each header's channel is picked after the writes that stage
1 makes in the same cycle. The picked value and its compare results are registered, so
stage 1 only selects among precomputed results: the forwarded E, the restore value (a bad
check of this cycle), or the end of an earlier header of the same cycle. Stage 1 reads the
other channel fields directly, because they are written one cycle before the read and need
no arithmetic. Session equality is computed in stage 1 against the stored slots, with the
cycle's header-to-header session compares from stage 0.

Latency and timing seen at the ports
------------------------------------

.. list-table::
   :header-rows: 1

   * - Event in cycle t
     - Effect
   * - ``rx_hdr_valid``
     - ``arb_dec_valid`` on the line's lane in cycle t + 2.
   * - ``rx_fc_valid``, header already decided
     - ``arb_chk_valid`` in cycle t + 2.
   * - ``rx_fc_valid`` with its own header in the same cycle
     - ``arb_chk_valid`` in cycle t + 3, one cycle after the decision.
   * - ``msg_done_valid``
     - Seen by headers of cycle t and later.
   * - ``chan_rst_valid``
     - Headers of cycle t and later are dropped. ``chan_rst_busy`` is high from t + 1.
   * - ``stat_channel``
     - ``stat_expect`` and ``stat_state`` in cycle t + 1, showing the state written by
       headers up to cycle t - 2.
   * - ``clear``
     - Headers and checks of cycles t - 1 and t are lost with every state.

A channel reset completes in the first cycle in which its channel has no record and no
packet in the lanes, judged on the state before that cycle's writes. The state is cleared
at the end of that cycle, ``arb_chan_clear_valid`` pulses in the next cycle and
``chan_rst_busy`` falls with it. Headers of that next cycle see the cleared channel.

Decisions
---------

The rules are those of the interface specification. We decided the following cases
that it leaves open.

* A frame check that arrives with its own header is applied right after that header and
  before the next line's header. The lane gets the result one cycle after the decision.
* A heartbeat or end-of-session packet only moves E forward, and only in the current
  session with no pending winner. Its move is tentative like a direct packet: it takes its
  line's record without a lane, and a bad frame check restores E and gap pending. It sends
  no check result. On a channel without state, or in another session, it changes nothing.
* A header whose line still has an open record (the receiver broke its order) is not
  direct and is counted as ``HOLD_DROP``.
* The first packet after a reset records d = s. A bad check returns the channel to no
  state, so the next packet is again a first packet with the session flag.
* A session switch records d = s and keeps the old E apart, so the cancel record covers
  the switched packet's own range and E returns to the old session's value.
* A direct packet with the session flag has no gap flag.
* Every direct decision (first packet, switch, in order or with a gap) needs no pending
  winner, no packet of the channel in another lane and a free record on its line.
* ``SESSION`` counts switches when they are decided, including those undone later. The
  first packet after a reset is not a switch. Headers of a resetting channel count
  ``CHAN_RESET_DROP`` only for data, heartbeat and end-of-session kinds, and headers
  during ``quiesce`` count nothing.
* A sequence width outside 1 to 8 bytes is taken as 8 bytes.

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

A rebuilt header from hfh_fix (``fix_hdr_*``) is taken in a cycle in which no line header
enters stage 0 and no quiesce or clear is active (``fix_hdr_ready`` is high only then).
It takes slot 0 of stage 0 through a 2:1 multiplexer in front of the field lookup, so it
goes through the same compares, forwarding and stage 1 rules as a line header. Its lane
is the fix lane (4), it needs no pending-winner record because its CRC has passed, and
its recovered flag is set. The decision leaves on ``fix_dec_*`` two cycles after the
transfer, and for a direct packet ``fix_chk_valid`` with ``fix_chk_bad`` 0 follows one
cycle later. ``fix_dec_handle`` is 0 until the hold ports are built. While those are
missing, a rebuilt packet beyond E with nothing in the way goes direct with the gap flag,
and one that would be held is dropped (``HOLD_DROP``), as for the lines.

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
   * - ``fix_dec_*`` (with ``fix_dec_handle``)
     - out
     - as ``arb_dec_*``, one lane
     - Decision for the fix lane, two cycles after the transfer.
   * - ``fix_chk_*``
     - out
     - as ``arb_chk_*``, one lane
     - Good check of a direct rebuilt packet, one cycle after its decision.

Note that the multiplexer adds one gate level to the stage 0 path. A separate compare
set for the fix header, muxed at the stage 1 registers instead, would avoid it at the
cost of six more serial compares.

Hold ports
----------

These ports join the arbiter to hfh_hold. hfh_hold is built against them, and they are
not yet built in the arbiter (see Status). The candidate port takes a cycle in which no
line header enters stage 0, and a fix header goes first when both wait. A fix header goes first when both wait in
the same free cycle, and the hold candidate goes first in the next one, so neither can
starve the other.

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
   * - ``hold_hdl_valid`` ``hold_hdl_handle``
     - in
     - 5, 5 x 10
     - Ready handle per source. A source without one gets no decision other than
       ``DISCARD`` and counts ``HOLD_DROP``.
   * - ``fix_dec_winner``
     - out
     - 10
     - The pending winner's handle for a rebuilt packet kept as ``SHADOW``.
   * - ``arb_res_valid`` ``arb_res_bad`` ``arb_res_handle``
     - out
     - 5, 5, 5 x 10
     - Frame check of every kept packet, by handle, never before its decision.
   * - ``hold_cand_*`` / ``arb_grant_*``
     - in / out
     - see ``doc/hold.rst``
     - Hold offers and range releases, and their answers two cycles after the transfer.
       The grant's skip counts from message 0 of the packet (index plus E - seq).
   * - ``hold_exp_channel`` / ``arb_exp_value``
     - in / out
     - 6 / 64
     - E read port for hold, one cycle.
   * - ``arb_wake``
     - out
     - 64
     - Per channel, E, the pending winner or the lane count changed in the cycle before.
   * - ``msg_admit_valid`` ``msg_admit_divert`` ``msg_admit_index`` ``msg_admit_channel``
     - in
     - 6, 6, 6 x 16, 6 x 6
     - Lane admission reports. A diversion moves E and the winner's end to s + index.

The count of a channel's packets in the lanes is 8 bits wide. A header that finds it at
255 is to be held instead of going direct, so the count never wraps.

Status
------

The hold ports above, the ``HOLD`` and ``SHADOW`` actions, handles on the decisions, hold
candidates and range releases, and the lane-count rule are not built. The rebuilt-packet
source is tested by the unit testbench in ``dv/unit/arb_fix`` (doc/arb_fix_verification.rst); the bound checker covers its check timing and
its lane count.
Until they are, the arbiter keeps the interim behaviour of the interface specification
(Current release): a packet beyond E with nothing in the way goes direct with the gap
flag, and any other packet that would be held is dropped and counted ``HOLD_DROP``.

Verification
------------

The unit testbench (``dv/unit/arb``) drives the four lines with a reference model in
SystemVerilog (``arb_ref_pkg``) and a model of the message unit that sends ``msg_done``
after a random delay once a packet's decision and check result have arrived. Every
decision, check result, counter event and channel clear is compared in its cycle, and the
directed tests also compare hand-written values. The assertions in
``dv/checkers/hfh_arb_chk.sv`` are bound in every run. Among them, ``arb_event`` must be
zero in the cycle after a cycle with ``clear`` high, because the headers lost with the
clear count nothing.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``arb_decide``
     - Every decision kind on one channel, heartbeats and end of session, recovery flag.
   * - ``arb_same_cycle``
     - Headers of several lines in one cycle for one and for different channels, and
       back-to-back cycles through the stage 1 forwarding.
   * - ``arb_check_meet``
     - A frame check and a header of the same channel in one cycle.
   * - ``arb_partial_cancel``
     - A winner [100, 110) admitted at E = 105 fails: cancel [105, 110), E back to 105.
   * - ``arb_session_lag``
     - A lagging line's previous-session copy is dropped, a failed switch is undone.
   * - ``arb_corrupt``
     - Bad checks with corrupted session, count and sequence leave no state.
   * - ``arb_wrap``
     - Sequence wrap at 1-byte and 2-byte widths.
   * - ``arb_heartbeat``
     - Heartbeats beyond E with good, bad and same-cycle checks.
   * - ``arb_chan_reset``
     - Channel reset with a direct packet whose check fails after the request, and a
       header in the first cycle after the reset ends.
   * - ``arb_quiesce``
     - Quiesce, datapath clear and hardware reset in mid-traffic.
   * - ``arb_rec_filter``
     - Recovery-line data with and without a request open and with unsolicited replies
       allowed, a heartbeat that is not filtered, and the session read port.
   * - ``arb_random_1`` to ``arb_random_3``
     - Twelve channels of mixed widths on four lines with drops, skew, duplicates,
       replays, bad checks with corrupted fields and session changes.
   * - ``arb_random_reset``
     - The same with channel resets and quiesce windows.
   * - ``arb_random_skew``
     - The same with every line leading some packets and long lane stalls.

The module parameter ``CHANNELS`` (64) sets how many channels keep state. It is meant
for formal runs at a small size, where channel numbers must stay below it. With
``FORMAL`` defined the checker leaves out its X checks, and every other property is one
boolean expression per clock. The checker elaborates with Yosys and the slang frontend at
``CHANNELS`` = 2, but no proof has been run.
