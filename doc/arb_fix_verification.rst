Rebuilt-packet source verification
==================================

hfh_arb takes the checked rebuilt packets of hfh_fix as a fifth source. A rebuilt header
is offered on ``fix_hdr_*``, decided by the same rules as a line header, and answered on
the fix lane (``fix_dec_*`` with ``fix_dec_handle`` and ``fix_dec_winner``, then
``fix_chk_*`` for a direct packet and ``arb_res`` of source 4 for every kept one). The
tests in ``dv/unit/arb_fix`` check this source on hfh_arb alone, together with the four
lines and the hold candidates it competes with. They were written from the interface
specification (Ordering and delivery, Decision order, Late frame check, Ordering with the
hold store, Output lanes), the microarchitecture notes (Hold, gap, FEC and request
interfaces) and the arbiter notes (Latency and timing seen at the ports, Decisions,
Rebuilt packets, Hold ports), without the RTL.

Testbench
---------

The block has one reference model, so these tests run on the arbiter testbench
(``dv/unit/arb/tb_arb.sv``) and its model ``arb_ref_pkg``. The unit's make rules compile
that testbench with ``ARB_FIX_TESTS`` defined, which selects this unit's test list. The
testbench and the model are described in the arbiter notes (Verification). For the fix
source the points below matter.

* A rebuilt header is source 4. It needs no record and is never a pending winner, so a
  direct rebuilt packet commits E and the session at once. Its decision is due two
  cycles after the transfer, and its good check result and its ``arb_res`` three cycles
  after it. A held or shadow rebuilt packet gets its good ``arb_res`` at the same time.
* The rebuilt-packet driver holds a header until ``fix_hdr_ready`` takes it, as hfh_fix
  does. While a header is offered, ``fix_hdr_ready`` must be high exactly in a free cycle
  (``rst_n`` high, no line header, no ``quiesce`` or ``clear``) in which the fix source
  shows a ready handle, no rebuilt header is in stage 1, no kept rebuilt decision takes
  the handle, and a waiting hold candidate does not have the turn. While none is offered
  it must not be high outside a free cycle. The header fields carry random values while
  valid is low.
* The hold side of the testbench gives a new handle to the fix source two cycles after
  each take. It never binds a handle that a kept packet, a record, a lane entry or a ready
  handle still holds, and while all 1,024 are in use it withholds the ready handle until
  one is free, as hold does. In the random tests it also offers the held packets and asks
  for range releases, so held rebuilt packets reach the hold lane.
* A datapath clear or a hardware reset withdraws the offered header, as hfh_fix is
  cleared with the arbiter.
* A first packet after a reset that cannot go direct, rebuilt or not, is held and gives the
  channel its state with the promotion phase (arbiter notes, Promotion). A heartbeat or
  end-of-session packet beyond E is held with count 0 and never moves E.
* The message unit model never diverts on the fix lane, because lane 4 waits for buffer
  space. A rebuilt packet still meets the diversions of the line lanes, which hold its
  channel's later packets while a diversion waits for its write.

Every cycle the scoreboard compares the decisions, handles, winners and check results of
the five sources, the epoch of the line decisions, ``arb_res``, the grants, ``arb_wake``,
the E and session read ports, ``arb_event``, ``arb_fx_event`` and ``arb_chan_clear_*``
against the model. The directed tests also give
hand-written action, sequence, skip and flags for every rebuilt decision and for the line
decisions that matter, and read ``stat_expect`` and ``stat_state`` against the model and
hand values.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``arb_fix_in_order``
     - First packet of a channel from the fix source (recovered and session flags), in-order
       packets after a line packet, a partial overlap with a skip, three rebuilt packets
       while the earlier ones are still in the fix lane, and a wrap at a 1-byte width.
   * - ``arb_fix_duplicate``
     - s + c below and equal to E, across the wrap of a 2-byte width, and previous-session
       and duplicate rebuilt packets after a held switch.
   * - ``arb_fix_beyond``
     - A rebuilt packet beyond E is held, then released with the gap flag. Rebuilt packets
       held while the channel has a pending winner or a packet in lane B, and released in
       order with skips. Line packets held while the channel has a packet in the fix lane.
       A held session switch from the fix source, its start, then a lagging line copy of
       the old session.
   * - ``arb_fix_ready``
     - Line headers for six cycles, then the rebuilt header in the seventh. Line headers
       every other cycle with rebuilt headers in the gaps their handle allows, quiesce
       holding a header back, and 40 cycles of headers on all four lines.
   * - ``arb_fix_race``
     - Line and rebuilt copies of one packet in both orders in consecutive cycles, a
       rebuilt copy kept as the shadow of a pending line winner and released after that
       winner fails, an overlapping rebuilt copy held during a pending winner, and copies
       on all four lines right after a rebuilt copy.
   * - ``arb_fix_chan_reset``
     - A channel reset that waits for a packet in the fix lane, rebuilt and line headers
       dropped during it, a rebuilt header in the cycle of ``arb_chan_clear_valid``, one
       in the cycle of the reset request, and a reset of another channel.
   * - ``arb_fix_quiesce``
     - A datapath reset as the register unit runs it (quiesce, then 16 cycles of clear)
       with a rebuilt header offered through it and again in the first cycle after, and a
       header taken in the cycle before clear, which is lost with the state.
   * - ``arb_fix_reset``
     - A hardware reset in mid-traffic with rebuilt headers offered through it, and a
       rebuilt header in the first cycle after it.
   * - ``arb_fix_random_1`` to ``arb_fix_random_3``
     - 6,000 cycles on eight channels at 8, 1 and 2-byte widths. Each line and the fix
       source send new or recent packets, so copies race, overlap, skip and repeat. Line
       checks come up to two cycles late and 8 % are bad, sessions change, and the hold
       side releases what is held. 3 % of the admission reports of the line lanes divert
       the rest of their packet, and those lanes then divert whole the channel's later
       packets of the same epoch. The second and third runs add channel resets, and the
       third adds slow and stalled lanes.

Results
-------

The tests below ran through their ``make test`` result rules, two at a time, with the
reference model of this note on the arbiter that holds a first packet which cannot go
direct (as a promotion) and holds every heartbeat beyond E. Every test passed. On the
arbiter before that change, which drops such a first packet, ``arb_fix_random_3`` fails
at its first held first packet (``FAIL 1159 errors``) and the others pass. The checks
column counts the values the scoreboard compared.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Checks
     - Cycles
   * - ``arb_fix_in_order``
     - pass
     - 85
     - 159
   * - ``arb_fix_duplicate``
     - pass
     - 62
     - 128
   * - ``arb_fix_beyond``
     - pass
     - 98
     - 241
   * - ``arb_fix_ready``
     - pass
     - 384
     - 172
   * - ``arb_fix_race``
     - pass
     - 72
     - 136
   * - ``arb_fix_chan_reset``
     - pass
     - 45
     - 112
   * - ``arb_fix_quiesce``
     - pass
     - 15
     - 96
   * - ``arb_fix_reset``
     - pass
     - 14
     - 39
   * - ``arb_fix_random_1``
     - pass
     - 12,184
     - 6,034
   * - ``arb_fix_random_2``
     - pass
     - 12,148
     - 6,024
   * - ``arb_fix_random_3``
     - pass
     - 12,285
     - 6,177

After the traffic the hold side goes on offering until it keeps no packet, and a random
test fails if a packet is still kept 5,000 cycles later. The three runs above ended with
every kept packet released or discarded.

Not covered
-----------

* Rebuilt heartbeats and end-of-session packets, and rebuilt headers of the parity or
  drop kinds.
* The recovery-line filter with rebuilt packets, because the filter applies to line 3
  only.
