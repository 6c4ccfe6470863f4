Top-level testbench
===================

The top-level testbench is module-based SystemVerilog on Verilator. Python builds the
stimulus with scapy and reedsolo, the testbench plays it through bus-functional models,
and Python checks the captured output against the transaction-level model. Each test
is a scenario file in ``dv/tests/cases/`` and runs in three steps:

#. ``python3 dv/stim/gen.py --case dv/tests/cases/NAME.yaml --out DIR`` writes the
   stimulus files below.
#. ``build/top/obj/Vtb_top +dir=DIR`` plays them and writes the capture files.
#. ``python3 dv/tlm/check.py --dir DIR`` compares, checks the invariants and the
   latency, prints a report and writes ``DIR/verdict.txt`` (first line ``PASS`` or
   ``FAIL <reason>``).

Cycles are counted from the first rising edge of ``clk`` after time 0, starting at 0.
A signal is "in cycle c" when it is sampled at rising edge c, and a handshake in cycle c
is ``tvalid`` and ``tready`` both high at that edge. Hex strings are lower case without a
prefix. Byte strings are written first byte first.

Structure
---------

``tb_top`` instantiates ``hfh_top`` and one model per port. Every model drives its
outputs with nonblocking assignments right after a rising edge and samples at the edge,
so the design sees a change one cycle later.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``hfh_tb_reset``
     - Drives ``rst_n``: the power-on reset and the ``RST`` pulses of the APB script.
   * - ``hfh_tb_apb``
     - APB3 master running ``apb.txt``. Releases the line models at ``GO``.
   * - ``hfh_tb_line`` (x4)
     - Plays ``line_*.txt`` on A, B, R and recovery at line rate. The recovery instance is also the recovery server of ``replies.txt``.
   * - ``hfh_tb_sink``
     - Message sink with random backpressure. Follows each lane's messages by TID.
   * - ``hfh_tb_req``
     - Request-frame capture and pcap writer. Passes the server address, port, session, first sequence and count of each captured request to the recovery line model.
   * - ``hfh_tb_protocol``
     - Reset and handshake rules on the input ports, APB and ``irq``.

The top module also keeps the cycle counter, the input beat log, the watchdog and the
run status. Every check reports through ``tb_top.fail``. The first failure is written to
``tb_status.txt``, and the run goes on so that the checker still gets a whole capture
(``+stop_on_fail`` ends it at once). The first 20 failures are printed. A run ends
normally when the APB script is done, every line model has sent its last frame and both
outputs have had ``tvalid`` low for ``drain_cycles`` cycles since then.

Stimulus files
--------------

``line_a.txt``, ``line_b.txt``, ``line_r.txt``, ``line_rec.txt``
   One frame per line: ``<earliest_cycle> <fcs_bad> <frame_hex>``. Empty lines and lines
   starting with ``#`` are skipped. Every file must exist, and an empty file means no
   frames. The line model sends frames in file order. ``fcs_bad`` is driven on ``tuser``
   with the last beat. The frame-check verdict is therefore late by construction, since
   the payload beats have been accepted before it.

``replies.txt`` (optional)
   The recovery server. It holds three kinds of lines:

   * ``<request_index> <delay_cycles> <fcs_bad> <frame_hex>``: a fixed reply. The
     recovery line model queues the frame once request frame ``request_index`` (counted
     from 0 on ``m_req``) has ended, to start ``delay_cycles`` after that request's last
     beat. A reply whose request never comes keeps the run open until the watchdog.
   * ``S <addr_hex> <port_hex> <session_hex> <seq_hex> <count_hex> <mask_hex>
     <frame_hex>``: a packet in the server's stock. When a request frame ends, the server
     answers it with every stock packet whose server address, UDP port and 10-byte session
     equal the request's and whose range ``[seq, seq + count)`` overlaps the requested
     one. Sequences are compared modulo ``mask + 1``.
   * ``O <kind> <request_index> <packet>``: a fault of the server. ``LOSE`` ignores
     the request, ``TWICE`` sends the whole answer twice, ``DROP`` leaves out packet
     ``packet`` (counted from 0 within the answer) and ``BAD`` sends it with a bad frame
     check. ``O DELAY <cycles> 0`` sets the delay from a request's last beat to its
     answer (300 by default). The last number is ignored for ``LOSE`` and ``TWICE``.

   When a file frame, a fixed reply and an answer are due together, they go in that
   order. Fixed reply i is logged in ``in_beats.txt`` with frame index N + i, where N is
   the number of frames in ``line_rec.txt``, and answers follow them in send order.

``apb.txt``
   One operation per line, run in order, each no earlier than its cycle:

   * ``<cycle> W <addr_hex> <data_hex>``: APB write, expects ``pslverr`` 0.
   * ``<cycle> WE <addr_hex> <data_hex>``: APB write, expects ``pslverr`` 1.
   * ``<cycle> R <addr_hex> <expect_hex> <mask_hex>``: APB read, checks
     ``(prdata & mask) == expect`` and logs the value.
   * ``<cycle> POLL <addr_hex> <expect_hex> <mask_hex> <max_cycles>``: repeat the read
     until it matches, fail after ``max_cycles``.
   * ``<cycle> RST <cycles>``: hold ``rst_n`` low for that many cycles.
   * ``<cycle> GO``: release the line models (traffic starts after configuration).
   * ``<cycle> WAIT_DP``: wait for the next datapath reset to start (``s_*_tready``
     falling with ``rst_n`` high), so that the next transfer's access phase is the first
     cycle after its ``clear_cycles`` clear cycles. Put it between the ``SW_RESET``
     write and that transfer.
   * ``<cycle> IDLE <cycles>``: wait until every line model has sent its last frame and
     both outputs have had ``tvalid`` low for that many cycles since then. Counter reads
     at the end of a case go after it. The generator waits 500 cycles, at least 12,000
     in a case with FEC so that the last block can be rebuilt, and with the hold store
     long enough for every range to be released by its timeouts.

   For a transfer, "no earlier than its cycle" applies to the setup phase. Transfers run
   back to back when they are due. After ``RST`` the next transfer's setup phase is the
   first cycle after the reset (r + ``apb_ready_delay``) when it is due by then, and its
   access phase must complete in the next cycle with no wait state. ``pslverr``
   is checked on every write and ignored on reads.

``plusargs.txt``
   Extra run-time options on one line, for example ``+ready_pct=70 +seed=5
   +max_cycles=200000``.

``stalls.txt`` (optional)
   Sink stalls at fixed cycles, one per line: ``<first_cycle> <cycles>``. ``m_msg_tready``
   is low in those cycles whatever ``ready_pct`` and ``stall_period`` give. The generator
   writes it from the scenario's ``stalls`` list, whose windows start and end at a cycle
   after ``GO`` or at a beat of a chosen frame (``during``, as for APB transfers), so a
   stall can end just as a given packet starts on its line.

A scenario can also build a packet message by message (``shape``, groups of message
count and body length in order), send a packet on one line joined to the packet before
it so that the two overlap (``overlap``), and put every channel of the case on a line
(``channels: all``). A line can add Ethernet padding after a packet's UDP payload (``pad``,
packet index to frame length), which moves its frame check later without changing its
header, and the recovery server can leave packets out of its stock (``missing``, channel
to packet indexes), so that a range is never answered.

A race whose timing the specification leaves open is swept rather than tuned. With
``sweep`` (``copies``, ``channel_step``, ``offset_step``, ``reset_step``, ``skew_step``) the generator
copies every channel of the case. Copy r adds r times ``channel_step`` to the channel
numbers, r times ``offset_step`` to the feed offsets and r times ``reset_step`` to the
offset of every reset, and adds r times the given cycles to a line's piecewise skew entry
of a channel (line, channel, first packet of the entry).
The line options, stalls, resets, the server and the register accesses placed in a
frame follow the copies, and the cover minimums are those of all copies together.
Channels listed in ``fixed`` are not copied, and neither is a stall, reset or access that
names one.

``case.json``
   Everything the checker needs that is not in the capture: profiles, channel tables,
   the venue's per-channel truth (sequence to message bytes and session), the frames
   per line with their metadata, the server's stock, the settings written, the units in
   the build and the checks the case asks for.

Run-time options
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Meaning
   * - ``+dir=DIR``
     - none
     - Run directory holding the stimulus. The run fails without it.
   * - ``+seed=N``
     - 1
     - Seed of ``$urandom`` (backpressure, reset timing, idle bus contents). The run
       script also passes it to ``+verilator+seed+N`` for the random initial state.
   * - ``+max_cycles=N``
     - 1,000,000
     - Watchdog. Reaching it fails the run and names what was still pending.
   * - ``+ready_pct=N``
     - 100
     - Chance in percent that ``m_msg_tready`` is high in a cycle.
   * - ``+stall_period=P`` ``+stall_len=L``
     - 0, 0
     - Long stalls on top of ``ready_pct``: ``m_msg_tready`` is low in the first L cycles
       of every P.
   * - ``+req_ready_pct=N``
     - 100
     - Chance in percent that ``m_req_tready`` is high in a cycle.
   * - ``+reset_cycles=N``
     - 8
     - Length of the power-on reset.
   * - ``+power_on_high=N``
     - 0
     - Edges with ``rst_n`` high before the power-on reset falls.
   * - ``+drain_cycles=N``
     - 2000
     - Quiet output cycles that end a run.
   * - ``+ready_delay=N``
     - 3
     - Cycles from the ``rst_n`` rise to ``s_*_tready`` high.
   * - ``+apb_ready_delay=N``
     - 2
     - Cycles from the ``rst_n`` rise to the first cycle in which ``pready`` may be high
       and an APB transfer may start.
   * - ``+clear_cycles=N``
     - 16
     - Cycles that ``s_*_tready`` is low in a datapath reset.
   * - ``+reset_pull=0``
     - 1
     - Turns off the early frame start in a reset (see `Line timing`_).
   * - ``+line_junk=0``
     - 1
     - Drives zeros instead of random bits on idle line signals.
   * - ``+require_reset_access=1``
     - 0
     - Fails the run unless every line, and APB after a hardware reset, has a handshake
       in the first cycle after each reset ends.
   * - ``+stop_on_fail``
     - off
     - Ends the run at the first failed check.

Line timing
~~~~~~~~~~~

The line model keeps wire time in units of 1/36 of a byte time, so a cycle is 125
units, a beat of 8 bytes is 288 units and the inter-frame gap of 20 byte times (preamble
included) is 720 units. This is a phase accumulator of 156.25 M beats/s against 360 MHz
that never resets, and it puts a beat every 2 or 3 cycles.

* A frame starts at the latest of its earliest cycle, the cycle after ``GO`` and the end
  of the previous frame on the wire plus the gap.
* Beat j of a frame is offered in the first cycle at or after its start plus 288 j
  units.
* The previous frame ends on the wire at its last beat's start plus 36 units per byte of
  that beat.
* A beat offered while ``tready`` is low (only in a datapath reset, or just after a
  hardware reset) waits. Its wire start moves to the cycle of its handshake, which
  delays the rest of the line's frames. A frame cut by a datapath reset is completed
  after it, and the receiver discards it.
* The line is reset with the block, as the interface specification requires of the
  MACs. While ``rst_n`` is low it offers nothing, and a frame that has lost beats to the
  reset is dropped, so its remaining beats never appear in ``in_beats.txt``. A frame
  whose first beat was not yet accepted is kept and offered again.
* While ``tready`` is low and ``rst_n`` is high, an idle line with frames left starts
  its next frame at once. Its first beat then waits for ``tready``, so every line with
  frames left has a handshake in the first cycle after each reset ends.

While ``tvalid`` is low, and on ``tuser`` of beats without ``tlast``, the line drives
random bits, because the interface specification gives them no meaning.

Resets
~~~~~~

``rst_n`` starts high and falls before the first edge (after ``power_on_high`` edges
when that option is given), then rises so that it is sampled high first
``reset_cycles`` cycles after it fell. An ``RST n`` operation asserts ``rst_n`` at
a random point inside a cycle, to exercise the asynchronous path, and releases it
right after an edge, so ``rst_n`` is sampled low in exactly n cycles. We call the first
cycle with ``rst_n`` sampled high the rise cycle r. The APB master waits for the rise
before its next operation, whose setup phase is then cycle r + ``apb_ready_delay``. The
lines leave reset in cycle r + ``ready_delay``, one cycle later by default.

Checks in the testbench
-----------------------

The testbench fails the run on any of these, in addition to the APB expectations. The
reset rules are not checked in cycle 0. From a random initial state a synchronized reset
net can start low and so see no falling edge, which leaves its flops unreset until the
first edge in simulation, whereas the clear pins of real flops are level-sensitive.

* ``s_*_tready``, ``pready`` or ``irq`` high in a cycle with ``rst_n`` low.
* ``s_*_tready`` high before cycle r + ``ready_delay`` or low in that cycle, and
  ``pready`` high before cycle r + ``apb_ready_delay``.
* The four ``s_*_tready`` differ in any cycle.
* A datapath reset holds ``s_*_tready`` low for other than ``clear_cycles`` cycles.
* ``m_msg_tvalid`` or ``m_req_tvalid`` high with ``rst_n`` low, or unknown out of reset.
  Unknown values are only seen by a four-state simulator. Verilator is two-state, and
  there the random initial state stands in for them.
* On either output, ``tvalid`` dropped before ``tready``, or TDATA, TKEEP, TLAST, TID or
  TUSER changed while waiting.
* ``m_msg_tid`` above 5, TKEEP not contiguous from byte 0 or not all ones before
  TLAST, TUSER changing inside a lane's message, a cancel record that is not one full
  beat or that carries the gap or session flag. The same byte rules hold on ``m_req``.
* The watchdog.

Message contents, order, flags, timestamps, counters, request contents and latency are
the checker's.

Capture files
-------------

``in_beats.txt``
   One input handshake per line: ``<cycle> <line> <frame_index> <beat_index>``, with
   line 0 A, 1 B, 2 R, 3 recovery and indexes counted from 0 per line.

``out_beats.txt``
   One output handshake per line: ``<cycle> <tid> <tkeep_hex> <tlast> <tuser_hex>
   <tdata_hex>``, with TDATA and TUSER as hex of the whole vector, most significant
   digit first.

``req_beats.txt``
   One request-output handshake per line, same format without ``tid`` and ``tuser``.

``req.pcap``
   The request frames in pcap format (nanosecond timestamps from the cycle of the first
   beat, Ethernet link type) for tshark.

``server_log.txt``
   One answer frame of the recovery server per line: ``<frame_index> <stock_index>
   <fcs_bad> <cycle>``, in send order. The checker adds these frames to the recovery
   line's frames before it parses the capture.

``gap_req.txt``
   Written only when the build has the gap unit, probed at the instance path that
   ``make`` takes in ``TOP_GAP_PATH`` (``tb_top.u_dut.u_gap`` by default). It has three
   kinds of lines:

   * ``<cycle> D <channel> <slot> <retry>``: a pulse of the gap unit's internal
     ``gap_req_decide_valid``, the cycle the unit decides to request.
   * ``<cycle> <channel> <first_hex> <count> <retry> <slot>``: the first cycle of every
     ``gap_req_valid`` of the gap unit's request output. A request that waits for
     ``gap_req_ready`` is logged once.
   * ``<cycle> T``: a transfer on the gap unit's request output.

   The interface specification counts the 32-cycle request target from the decision,
   which no port shows, so this is the one place where the testbench probes inside the
   design. With an empty path the probe is not compiled and a case that measures the
   target fails. ``TOP_GAP_DECIDE=0`` leaves out the ``D`` lines for a gap unit without
   the decide signal. The checker then counts from the request output, and reports apart,
   as a lower bound, a request that shows there within 3 cycles of the previous transfer,
   because it may have waited inside the gap unit.

``apb_log.txt``
   One completed APB transfer per line: ``<cycle> <R|W> <addr_hex> <data_hex>
   <pslverr>``, where the cycle is the one that sampled ``pready`` high.

``events.txt``
   Resets, the start of traffic and the interrupt as they happened, one per line:

   * ``<cycle> go``: first cycle with ``GO`` seen by the line models.
   * ``<cycle> rst_fall``: first cycle with ``rst_n`` sampled low.
   * ``<cycle> rst_rise``: the rise cycle r.
   * ``<cycle> ready_fall``: ``s_*_tready`` fell with ``rst_n`` high (datapath reset).
   * ``<cycle> reset_end <hw|dp> <mask_hex>``: first cycle with ``s_*_tready`` high
     after a reset. Mask bits 0 to 3 are the lines with a handshake in that cycle. Bit 4
     is an APB setup phase in APB's first cycle after the reset, which is cycle r +
     ``apb_ready_delay`` after a hardware reset and the same cycle after a datapath
     reset. That transfer must complete with no wait state, except a channel status read,
     which takes one.
   * ``<cycle> irq <0|1>``: ``irq`` changed. It is taken as 0 before its first line.
   * ``<cycle> end``: the run ended.

``arb_probe.txt`` and ``store_probe.txt``
   Written by two read-only modules that ``dv/top/bfm`` binds to ``hfh_arb`` and
   ``hfh_hold_store`` by their documented port names. The arbiter log has one line per
   event: ``<cycle> D <lane> <channel> <action> <seq_hex> <skip> <handle>`` for every lane
   0 to 4 decision other than ``DISCARD`` (lane 4 from ``fix_dec_*``), ``<cycle> A <lane>
   <channel> <divert> <index>`` for every admission report, ``<cycle> C <channel>
   <release> <start> <seq_hex>`` for every candidate transfer, ``<cycle> G <action>
   <flags>`` for every grant and ``<cycle> H <mask_hex>`` whenever ``hold_hdl_valid``
   changes. The store
   log has ``<cycle> S <handle> <ok>`` for every ``st_done``. The checker uses them only for
   cover points, because the order of a report and a decision, or the store result of a
   direct packet, shows at no port of ``hfh_top``. Like the gap unit probe, they are the
   only other places where the testbench looks inside the design.

``tb_status.txt``
   ``PASS`` or ``FAIL <reason>`` from the testbench's own checks. It reads ``FAIL
   simulation did not finish`` until the run ends. A failing bound assertion stops the
   simulation with a non-zero exit code.

The checker also writes ``latency.txt``. Its first line is ``max <cycles>``, or ``max
none`` when no byte was measured. With the gap unit it writes ``request_latency.txt`` in
the same form, with the cycles from a request decision to the first beat of its frame.
Every request counts when ``m_req_tready`` is always high, including one that waits
behind another request frame. Only where ``REQ_RATE`` is longer than a frame (8 beats)
is a request left out whose decision came less than ``REQ_RATE`` cycles after the
previous frame started, because the rate limit may hold it back.

Cover points and rule checks
----------------------------

Every case writes ``cover.txt``, and a scenario names the cover points it must reach
with a minimum count (``cover``, and ``cover_hold`` or ``cover_direct`` by the rules in
force). A case whose situation is not reached therefore fails. Besides the points taken
from the output and the model, these come from the probes and the final register reads:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counts
   * - ``divert_reports``
     - Admission reports with ``msg_admit_divert`` 1 on lanes 0 to 3, paired in order with
       the lane's direct decisions.
   * - ``divert_follow_race``
     - Such diversions where a later packet of the same channel was decided direct on the
       same lane before the report or up to 4 cycles after it, so it was decided against
       the E from before the diversion.
   * - ``diverted_head_not_stored``
     - Direct packets diverted by their lane whose store write ended with ``ok`` 0.
   * - ``release_during_diversion``
     - Range releases of a channel taken by the arbiter from one cycle before to two
       cycles after a diversion report of the channel on lanes 0 to 3. The diversion then
       still waits for its E write when the release is decided. The report names the
       grant.
   * - ``release_before_diversion``
     - Range releases of a channel taken after a direct decision of the channel on lanes 0
       to 3 and earlier than that, where the packet's lane later diverted it.
   * - ``release_near_diversion``
     - Such releases taken from 8 cycles before the diversion report to two cycles after.
   * - ``admit_pending_max``, ``admit_pending_max_fix``
     - The largest number of direct decisions of one of lanes 0 to 3, or of the fix lane,
       whose admission report had not yet come, at any cycle.
   * - ``handle_low_line``, ``handle_low_fix``
     - Falls of a ready handle of a line source or of the fix source after it was high.
       Hold lowers it while the source owes four reports and holds a fifth direct packet,
       or when no handle is free.
   * - ``session_third_after_start``
     - A header of a session not seen before a start grant, arriving after the grant while
       a packet of the started session, decided before the grant, still has its check
       open.
   * - ``read_<NAME>``
     - The last value read of a block or FEC counter.
   * - ``req_old_session_after_switch``
     - Requests whose range lies in a session that a later session had already replaced
       at the line when the request left.
   * - ``heartbeat_in_lane``
     - Heartbeats or ends of session beyond E decided while an earlier direct packet of
       their channel, its check applied, was still in its line's lane (its last message
       there came more than 4 cycles later, or its diversion report came later).
   * - ``heartbeat_in_lane_held``, ``heartbeat_in_lane_divert``
     - Such heartbeats decided ``HOLD``, and such heartbeats after which that lane reported
       a diversion of a packet of the channel.
   * - ``first_divert_session_wait``, ``first_divert_session_drain``
     - First packets after a reset diverted at their first message while a new session's
       packet of the channel waited for its switch or drained one.
   * - ``promote_check_near_lane_exit``, ``promote_check_near_higher_held``
     - Promoted copies whose check passed within 25 cycles of the failed packet's cancel
       record leaving its lane, and such promotions with a higher packet of the channel
       held.
   * - ``promote_fifth_segment``
     - Promotions that needed a fifth run of the channel in hold.
   * - ``promote_shadow_not_stored``
     - Shadows of a first packet whose store write ended with ``ok`` 0.
   * - ``first_copy_held``, ``promote_held_higher_offered``, ``promote_held_higher_near_check``
     - Good copies on another line of a failed first packet after a reset that had no shadow,
       decided ``HOLD`` after its check and before its cancel record left the output. Of
       those, the copies with an offer of a higher packet of the channel taken up to 8
       cycles after the copy's check, and the copies with such an offer within 8 cycles of
       that check.
   * - ``promote_two_untracked``, ``promote_untracked_kept_and_lost``, ``promote_untracked_lost_after_check``
     - Failed first packets after a reset with two or more shadows whose checks passed while
       a winner of another channel was pending with a good shadow of the same line, so that
       no good-shadow entry tracked them. Of those, the ones with a shadow kept by the store
       and another not kept, and of those the ones whose failed store write ended no
       earlier than the failed packet's last beat.
   * - ``heartbeat_span_direct``, ``heartbeat_span_fill``, ``heartbeat_span_late``
     - Copies of the span below a heartbeat or end of session beyond E, decided before the
       beat, after it but before the range's timers could release the span, or later.
   * - ``first_copy_after_check_0`` to ``_5``
     - Good copies on another line of a failed first packet after a reset, decided 0 to 5
       cycles after its last beat, while its cancel record may still wait in its lane.
   * - ``offer_shadow_header_<k>``
     - Hold offers answered ``SHADOW`` with a line decision of the same channel k cycles
       after the candidate transfer (``m`` for minus, up to 4 either side). A decision that
       the probe does not log (``DISCARD``) is placed at its decision beat plus the delay
       that the logged decisions show.
   * - ``start_offer_held``
     - Session start offers answered ``HOLD``.
   * - ``shadows_open_at_winner_check``
     - With ``duplicate_shadows``, copies decided while their winner's check was open whose
       own check was still open at the winner's good check.

The model adds ``range_span_before_declaration``, the largest number of messages that
arrived beyond a released range before its skew window could have passed. With a 1-byte
sequence a value past 128 means that the range would have aliased without the forced
release of the hold unit.

Sequences are unrolled per channel and session in header order, so the checker follows
each message's position even when a 1-byte sequence wraps several times in a run. A
message whose position is not one beyond the channel's last delivered one fails unless
it carries the gap or session flag or follows a cancel record, and a position at or
below the last one always fails.

With the hold rules the checker excuses a release with the gap flag before the skew
window has passed only for a reason the interface specification gives: a fifth range, a
full store, a session switch, or a held packet that ends a quarter of the sequence space
or more beyond the first undelivered message (within 16 messages, for those still in the
lanes). A good copy that arrived before its range could be declared, or before such a
forced release, must be delivered. The exceptions are a copy that met a nearly full store
and a copy whose line had five direct packets whose last message had not yet left the
output (four in the hold admission queue and one in the source register). Every copy
excused the second way must be counted, so ``HOLD_DROP`` must read at least their number,
and it may read more than 0 only when such a header exists or the store could be full. A
good copy that lay half the sequence space beyond the last delivered message is never
excused.

Two checks go beyond the comparison with the model:

* Every request frame must name the session of its range. The checker looks for a good
  packet of that session beyond the range that had arrived before the request.
* With ``checks: {counter_times: true}`` every counter read during the run is compared
  with the count due at the read's cycle. A read within 16 cycles of an event that
  counts may show either value.
* With ``checks: {first_restart: true}`` a channel whose failed first packet left no
  shadow must restart at a later packet, delivered direct on its own lane as the first
  packet (cover points ``first_restart_direct`` and ``first_restart_shadow``).
* With ``checks: {duplicate_shadows: true}`` the ``DUPLICATE`` counter must equal the
  count that the arbiter's shadow rule gives (doc/arb.rst, "Decisions"). A shadow counts
  once when both its winner's check and its own check pass, and a copy decided after its
  winner's good check counts at its decision. The check fails when a copy's header or
  check lies within 16 cycles of its winner's, because the decision is then not fixed by
  the input.

Units in the build
------------------

The ordering rules depend on the units that ``rtl/hfh_top.f`` builds. ``dv/top/top.mk``
looks for ``rtl/hold/hfh_hold.v``, ``hfh_gap``, ``hfh_req``, ``hfh_csr_settings`` and
``hfh_fec`` in the file list and exports the words found (``hold``, ``gap``, ``req``,
``settings``, ``fec``) as ``HFH_FEATURES``. The page store alone (``hfh_hold_store``)
does not select the hold rules. With ``hold`` the checker applies the rules of
"Ordering with the hold store" in the interface specification (see
``doc/verification.rst``) instead of the decision model of the current release. The generator copies them into ``case.json`` and adapts
the script to them:

* With ``settings`` the settings registers are written and read back, and the
  recovery server address and port of every profile are written.
* With ``hold`` the final ``IDLE`` and ``+drain_cycles`` are long enough for a range to
  be released by its timeouts, and the script polls ``HOLD_FREE`` for 0x2000 after it.
* With any of ``hold``, ``gap``, ``req`` or ``fec`` the counters at 0x2180 are read.

A case that needs a unit lists it under ``requires`` and fails while the build lacks it.

Make targets
------------

Every scenario file ``NAME.yaml`` is the test ``top_NAME`` of ``make test``. The
testbench is compiled once into ``build/top/obj/`` with the shipped file list, and each
case runs in ``build/top/NAME/`` through ``scripts/run_case.sh``. Its verdict is the
first of these that applies:

#. the build failed, or the stimulus generation failed or left a file out;
#. the simulation timed out on the wall clock, crashed or left no ``tb_status.txt``;
#. ``tb_status.txt`` reads ``FAIL``;
#. the checker timed out or wrote no ``verdict.txt``;
#. the first line of ``verdict.txt``.

The checker runs after a testbench failure as well, so its report is in
``build/top/NAME/check.log``.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Prints
   * - ``make latency``
     - The cases whose scenario sets ``latency_max``.
     - The largest ``max`` of their ``latency.txt`` against the 12-cycle target.
   * - ``make request-latency``
     - The cases whose scenario sets ``request_latency_max`` (``request_latency``).
     - The largest ``max`` of their ``request_latency.txt`` and the number of requests
       measured, against the 32-cycle target.

Both fail on a missing figure and on a missed target. The top-level build can be pointed
at another file list with ``TOP_F``, for example to run the cases against a build that
is not yet in ``rtl/hfh_top.f``.
