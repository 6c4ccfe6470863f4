Gap unit (hfh_gap)
==================

``hfh_gap`` decides how each range of missing messages is closed. The hold unit owns the
ranges and reports them per channel in four range slots. The gap unit keeps a state and
three timers for each of the 256 slots, declares a real range once the skew window has
passed, waits for FEC where a block of the channel is in flight, asks ``hfh_req`` for a
retransmission, and finally asks the hold unit to release the range with the gap flag
when nothing else has filled it.

We do not keep 256 sets of counters. Each timer is a deadline, the value of a free-running
26-bit cycle counter at which it expires. Deadlines sit in three small RAMs and a scan
visits one slot per cycle, so every slot is looked at once every 256 cycles. Only the
per-slot state, the pending flags and the age order of the slots are flops.

Ports
-----

Widths and encodings are in ``rtl/include/hfh_defs.vh`` (``HFH_RNG_*``, ``HFH_REL_*``).
Every port with a ready transfers when valid and ready are both high. The unit raises no
counter event. ``RANGES_RELEASED`` is counted by the hold unit, which also releases the
ranges below a released one and the old session's ranges.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk`` ``rst_n`` ``clear``
     - in
     - 1, 1, 1
     - Clock, asynchronous reset (active low), datapath clear.
   * - ``rng_valid`` ``rng_kind`` ``rng_channel`` ``rng_slot`` ``rng_first`` ``rng_end``
     - in
     - 1, 2, 6, 2, 64, 64
     - Range events of hfh_hold, one per cycle (see `Range events`_).
   * - ``rng_force_valid`` ``rng_force_channel``
     - in
     - 1, 6
     - Release the channel's oldest real range (hold overflow, a fifth range, or a held
       packet far ahead of E). See `Range events`_ for how a force is ordered with the
       events.
   * - ``rng_force_keep``
     - in
     - 1
     - With ``rng_force_valid``: the force is for a parked hole, so an oldest range that
       waits for FEC, is requested or is marked by an FEC failure is spared.
   * - ``fec_busy``
     - in
     - 64
     - A block of the channel is in flight in the FEC units.
   * - ``fec_fail_valid`` ``fec_fail_channel``
     - in
     - 1, 6
     - hfh_fix could not rebuild a packet of the channel.
   * - ``gap_req_valid`` ``gap_req_ready``
     - out, in
     - 1, 1
     - Request for a retransmission. ``gap_req_valid`` may fall without a transfer when
       the range is closed or released while it waits.
   * - ``gap_req_channel`` ``gap_req_slot``
     - out
     - 6, 2
     - Range of the request.
   * - ``gap_req_first`` ``gap_req_count``
     - out
     - 64, 16
     - First missing sequence and message count, the count cut to 65,535.
   * - ``gap_req_retry``
     - out
     - 1
     - 0 for the first request of a declaration, 1 for a repeated request.
   * - ``gap_rel_valid`` ``gap_rel_ready``
     - out, in
     - 1, 1
     - Release of a real range with the gap flag. ``gap_rel_valid`` may fall without a
       transfer when the range closes while it waits.
   * - ``gap_rel_channel`` ``gap_rel_slot`` ``gap_rel_reason``
     - out
     - 6, 2, 2
     - Range and ``HFH_REL_TIMEOUT``, ``HFH_REL_RETRIES`` or ``HFH_REL_OVERFLOW``.
   * - ``csr_chan_fec`` ``csr_chan_prof`` ``csr_prof``
     - in
     - 64, 64 x 3, 8 x 65
     - FEC enable and profile per channel, packed profiles. Only the sequence width is
       used.
   * - ``csr_skew_window`` ``csr_fec_wait`` ``csr_gap_timeout``
     - in
     - 16, 24, 24
     - ``SKEW_WINDOW``, ``FEC_WAIT``, ``GAP_TIMEOUT``.
   * - ``csr_retry_limit`` ``csr_req_retry`` ``csr_hold_timeout``
     - in
     - 4, 24, 24
     - ``RETRY_LIMIT``, ``REQ_RETRY``, ``HOLD_TIMEOUT``.

Range events
------------

A slot is named by its channel and slot number. The unit takes one range event per
cycle and applies it three cycles later.

A force is applied three cycles after ``rng_force_valid`` as well, after the event of
its own cycle. It therefore sees every event given up to and including the cycle of the
force, whatever the spacing. A force in the same cycle as the ``HFH_RNG_REAL`` of a
channel's first real range releases that range, and a force right after the close of
the oldest range releases the next one.

.. list-table::
   :header-rows: 1

   * - Event
     - Slot state before
     - Effect
   * - ``HFH_RNG_OPEN``
     - free
     - The slot holds a tentative range. Its bounds are stored. No timer runs.
   * - ``HFH_RNG_REAL``
     - tentative
     - The range becomes real and the skew window and hold timeout start. The slot
       becomes the channel's youngest real range.
   * - ``HFH_RNG_REAL``
     - real
     - Taken as ``HFH_RNG_UPDATE``.
   * - ``HFH_RNG_UPDATE``
     - tentative or real
     - The bounds are replaced. State and timers are kept, so a later request or retry
       carries the new bounds.
   * - ``HFH_RNG_CLOSE``
     - any
     - The slot is freed. A request or release of the slot that has not transferred is
       withdrawn.

Any other combination (an open of a used slot, an update or real of a free slot) is a
protocol error of the hold unit. ``hfh_gap_chk`` asserts on it, and the unit takes an
open as a new range and ignores the rest.

Policy
------

A real range goes through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Leaves when
     - To
   * - Skew
     - The skew window (``SKEW_WINDOW``) has passed. This is the declaration.
     - Released, if the hold timeout has passed. FEC wait, if the channel has ``FEC_EN``
       set, ``fec_busy`` is high and no FEC failure report applies to the range.
       Requested, otherwise.
   * - FEC wait
     - ``FEC_WAIT`` has passed since the declaration, or a FEC failure report applies
       to the range.
     - Requested.
   * - Requested
     - ``REQ_RETRY`` has passed since the last request transferred on ``gap_req``.
     - Requested again (retry), or released with ``HFH_REL_RETRIES`` once
       ``RETRY_LIMIT`` requests were made.
   * - Released
     - ``HFH_RNG_CLOSE`` arrives.
     - Free.

Entering the requested state queues a request on ``gap_req``. A retry is queued with
``gap_req_retry`` set. With ``RETRY_LIMIT`` 0 the range is released with
``HFH_REL_RETRIES`` where it would be requested.

Three conditions release a range ahead of the transitions above:

* ``HOLD_TIMEOUT`` has passed since the range became real (``HFH_REL_TIMEOUT``). A range
  is never released before its declaration except by a force, so a hold timeout that
  passes in the skew state releases the range at its declaration, without a request.
* ``GAP_TIMEOUT`` has passed since the declaration, in FEC wait or requested
  (``HFH_REL_TIMEOUT``).
* ``rng_force`` names the channel and the range is the channel's oldest real range
  (``HFH_REL_OVERFLOW``). A force on a channel with no real range, or whose oldest real
  range is already released, changes nothing.
* A force with ``rng_force_keep`` set (hold parked a packet in a new hole) changes
  nothing either when the oldest real range waits for FEC: it is in FEC wait, or it is in
  the skew state on a channel with ``FEC_EN`` set, ``fec_busy`` high and no FEC failure
  report or mark that applies to it. FEC of the block in flight may still fill it. Such a
  force also changes nothing when that range is requested or marked by an FEC failure,
  because a reply may still fill it. Its own timers release a spared range otherwise.
  Hold overflow and a packet far ahead of E force with ``rng_force_keep`` low, and their
  force releases the range whatever its state.

"Oldest" is the order in which the ranges became real. The hold unit releases the
named range and every range before it, so a force always frees the head of the channel.
A range that is closed (filled by a late copy, by FEC or by a reply) simply stops, in
whichever state it is.

Retry timing belongs to this unit. ``hfh_req`` sends each request it is given, keeps the
table of outstanding requests for reply matching, and never retries on its own. The
retry timer of a request starts at its transfer on ``gap_req``, so a request that waited
at the port (behind other channels or the rate limit) still gets the whole
``REQ_RETRY`` before its retry. ``hfh_req`` takes a request only when its frame can
start at once, so the transfer is a fixed 2 cycles ahead of the first beat (3 for a
retry) when ``m_req_tready`` is high.

A FEC failure report names only the channel, so it acts on the channel's ranges in two
ways:

* Every range of the channel that is real when the report arrives is marked until it
  closes. A marked range in FEC wait leaves for the requested state at its next scan, and
  a marked range in the skew state skips FEC wait at its declaration, however long
  ``SKEW_WINDOW`` is. The mark is applied three cycles after ``fec_fail_valid``, after
  the event of its own cycle, so a range whose ``HFH_RNG_REAL`` is given up to and
  including the cycle of the report is marked.
* For 257 to 512 cycles from the cycle after the report (until slot 3 of the channel has
  been decided twice), every range of the channel that is declared also skips FEC wait.
  This covers a packet that failed before its range became real, which happens when
  parity completes a block ahead of the next data packet. A further report starts the
  count again.

Neither rule changes what is delivered or in which order, only when a range is
requested:

* A range of another block of the channel that is marked, or declared in the count, is
  requested although FEC may still rebuild it. If FEC fills it first, the reply is late
  (``REPLIES_LATE``) and is discarded.
* A range that became real after a report and is declared after the count has run out
  does not see the report. It waits for FEC as if no report had come, at most
  ``FEC_WAIT`` + 260 cycles after its declaration, which is the limit of the
  specification for every range on a channel with a block in flight.

The hold unit also forces releases through ``rng_force`` when a held packet lies a
quarter of the sequence space or more ahead of E (see Hold ordering, Segments and
ranges). The gap unit treats it like any force, so the range is released with
``HFH_REL_OVERFLOW`` and several ranges need one force each.

Timing
------

A timer of V cycles takes effect no earlier than V cycles and no later than V + 260
cycles after the cycle that started it. The timers start as follows:

* the skew window and the hold timeout in the cycle of the ``HFH_RNG_REAL`` event on
  ``rng_*``,
* ``FEC_WAIT`` and ``GAP_TIMEOUT`` at the declaration,
* ``REQ_RETRY`` at the transfer on ``gap_req``.

The declaration is the cycle in which the scan finds the skew window passed. When the
scan chooses a request, at the declaration or later, ``gap_req_valid`` rises 2 cycles
later if no other request is offered or pending, so the decision is seen on the port.
A request that waits behind others rises 3 cycles after the previous transfer at the
earliest. The decision itself is the internal signal ``gap_req_decide_valid``, with
``gap_req_decide_channel``, ``gap_req_decide_slot`` and ``gap_req_decide_retry``, high
for one cycle when the scan sets a slot's request pending. Testbenches probe it to
measure the request latency of every request, queued ones included.

``gap_rel_valid`` rises 2 cycles after the scan or the force chooses a release. Pending
requests are served in round-robin order over the 256 slots, and so are pending
releases. A force releases its range at the end of the third cycle after
``rng_force_valid``, so ``gap_rel_valid`` can rise in the fifth.

The deadline compare is made modulo 2^26 and the longest timer is 2^24 cycles, so a
deadline is never mistaken for one in the past while it is armed.

Implementation
--------------

The unit is split over seven modules. Its constants and the slot state tests shared by the
modules are in ``rtl/include/hfh_gap_defs.vh``, and ``rtl/gap/hfh_gap.f`` lists the files
in compile order.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_gap``
     - Cycle counter, slot state, pending flags, age order, FEC failure counts and
       marks, the request decision probes and the wiring of the modules below.
   * - ``hfh_gap_event``
     - Range event pipeline, the effect of each event on its slot, and the closes still
       in flight that the ports look at.
   * - ``hfh_gap_scan``
     - Deadline RAMs, scan pipeline and the decision for the scanned slot.
   * - ``hfh_gap_force``
     - Force pipeline and the search for the channel's oldest real slot.
   * - ``hfh_gap_delay``
     - Three-stage delay of a channel report and its flags, cleared by ``clear``. The force
       (with ``rng_force_keep``) and the failure mark each use one.
   * - ``hfh_gap_port``
     - Request and release ports with the bounds RAM.
   * - ``hfh_gap_pick``
     - Round-robin pick of one slot of 256.

The datapath works as follows:

* The event pipeline registers an event, forms the span ``end - first`` and the two
  deadlines in the second stage, and masks the span to the profile's sequence width,
  cuts it to 65,535 and writes the RAMs and the slot state in the third.
* Four 256-entry RAMs behind ``hfh_ram_1r1w`` hold the bounds (written by events, read
  by the request port), the skew and hold deadlines (written by ``HFH_RNG_REAL``), the
  FEC wait deadline, the gap deadline and the request count (written by the scan), and
  the retry deadline (written by the request port at the transfer). Each has one
  writer, so no write port is shared.
* The scan reads one slot's deadlines, compares all four with the cycle counter in the
  next stage and decides in the third. An open, real or close event or a request
  transfer of the slot while it is in the scan cancels the decision, so a decision never
  uses deadlines older than the slot state. The slot is then decided again 256 cycles
  later.
* Slot state (3 bits), the pending request, retry and release-sent flags, the FEC
  failure mark, the age order (16 bits per channel) and the FEC failure count (2 bits per
  channel) are flops.
* The request port picks a pending slot and reads its bounds in the same cycle, and
  offers them in the next. A bounds write to the slot in the pick cycle, or an update
  while it is offered, makes the port read them again. A close on ``rng_*`` or in the
  first two event stages lowers both valids at once, so a closed range is never offered.
* A force runs through three registers like an event. In the third it finds the
  channel's oldest real slot from the slot states and the age order, with the event of
  the same stage applied to both (a slot that becomes real is the youngest), and the
  slot update gives the force priority over that event's ``HFH_RNG_REAL``. A force with
  ``rng_force_keep`` compares that slot's state with the channel's FEC enable, busy and
  failure state in the same stage, as the scan does at a declaration.

Datapath clear and reset
------------------------

``clear`` and ``rst_n`` return every slot to free and drop every pending request,
pending release, FEC failure count and FEC failure mark in one cycle. A failure report
or force still in its three stages is dropped as well. The RAM contents are not cleared, because no state refers to them.

Verification
------------

The unit testbench of ``hfh_gap`` is written from this note. ``hfh_gap_chk`` is bound to
every instance and asserts the range protocol seen on ``rng_*`` (no open of a used slot,
no update or real of a free one), that only a real range that is still open is requested
or released, that a waiting request or release keeps its slot and fields, that no
request asks for 0 messages, that pending requests and sent releases belong to slots
in the matching state, that a FEC failure mark belongs to a real range, and that no
range stays in the skew state longer than
``SKEW_WINDOW`` + 260 cycles.

``dv/unit/req`` holds a designer smoke test of ``hfh_gap`` driving ``hfh_req`` with a
stand-in hold unit (see the request unit note). It exercises the skew window, FEC wait,
FEC failure, retries up to the limit, a retry limit of 0, the gap timeout, forced
release of the oldest range (also two cycles after a ``HFH_RNG_REAL`` or a close of the
channel, and in the cycle of a ``HFH_RNG_REAL``), all 256 slots at once and a datapath
clear, and checks the timer windows and port delays of `Timing`_. It is not the unit's
verification. A fault on a scratch copy that picks the youngest real range on a force
fails ``req_force``.
