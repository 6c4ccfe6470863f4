Rebuilt-packet source verification
==================================

hfh_arb takes the checked rebuilt packets of hfh_fix as a fifth source. A rebuilt header
is offered on ``fix_hdr_*``, decided by the same rules as a line header, and answered on
the fix lane (``fix_dec_*``, then ``fix_chk_*`` for a direct packet). The testbench in
``dv/unit/arb_fix`` checks this source on hfh_arb alone, together with the four lines it
competes with. It was written from the interface specification (Ordering and delivery,
Decision order, Late frame check, Current release, Output lanes) and from the arbiter
notes (Latency and timing seen at the ports, Decisions, Rebuilt packets), without the RTL.

Testbench
---------

The testbench drives the line headers and frame checks, ``msg_done``, the channel reset
request, ``quiesce``, ``clear``, ``rst_n`` and the rebuilt headers. The bound checker
``hfh_arb_chk`` runs in every test.

* The reference model (``arb_fix_model_pkg``) is a transaction-level model in
  SystemVerilog. It keeps E, the sessions, the gap-pending bit, the lane count and the
  lane per channel, and one pending-winner record per line. It applies each input cycle
  in the specified order: channel reset completion, ``msg_done``, the reset request,
  frame checks, then headers A, B, R, recovery and the rebuilt header.
* A rebuilt header is source 4. It needs no record and is never a pending winner, so a
  direct rebuilt packet commits E and the session at once. Its decision is due two cycles
  after the transfer and its good check result three cycles after it.
* The rebuilt-packet driver holds a header until ``fix_hdr_ready`` takes it, as hfh_fix
  does. While a header is offered, ``fix_hdr_ready`` must be high exactly when ``rst_n``
  is high and no line header, ``quiesce`` or ``clear`` is present. While none is offered
  it must not be high outside those cycles, because a ready that depends on valid is
  allowed. The header fields carry random values while valid is low.
* A message-unit model keeps the direct packets of each source and pulses ``msg_done``
  after a random delay once the check result has arrived. A test can stop a lane to keep
  a channel's packet in it.

Every cycle the scoreboard compares the decisions and check results of the five sources,
``arb_event``, ``arb_fx_event`` (always zero here) and ``arb_chan_clear_*`` against the
model. The directed tests also give hand-written action, sequence, skip and flags for
every rebuilt decision and for the line decisions that matter, and read
``stat_expect`` and ``stat_state`` against the model and hand values.

We settled these points where the documents leave room:

* A good check result is compared on channel and timestamp only, as on the line lanes.
  ``fix_chk_first`` and ``fix_chk_end`` are compared only with a bad result, which the
  fix lane never gets.
* ``fix_dec_poff`` must be 0 and ``fix_dec_handle`` must be 0 on every rebuilt decision.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``arb_fix_in_order``
     - First packet of a channel from the fix source (recovered and session flags), in-order
       packets after a line packet, a partial overlap with a skip, three rebuilt packets
       back to back while the earlier ones are still in the fix lane, and a wrap at a
       1-byte width.
   * - ``arb_fix_duplicate``
     - s + c below and equal to E, across the wrap of a 2-byte width, and a previous-session
       rebuilt packet after a switch.
   * - ``arb_fix_beyond``
     - A rebuilt packet beyond E goes direct with the gap flag. Beyond E and in order, it
       is dropped (``HOLD_DROP``) while the channel has a pending winner or a packet in
       lane B. A line packet is dropped while the channel has a packet in the fix lane. A
       session switch from the fix source, then a lagging line copy of the old session.
   * - ``arb_fix_ready``
     - Line headers for six cycles, then the rebuilt header in the seventh. Line headers
       in every other cycle with rebuilt headers in the gaps, quiesce holding a header
       back, and 40 cycles of headers on all four lines.
   * - ``arb_fix_race``
     - Line and rebuilt copies of one packet in both orders in consecutive cycles, a
       rebuilt copy dropped as a duplicate while the line winner is pending and then
       taken after that winner fails, an overlapping rebuilt copy during a pending winner,
       and copies on all four lines right after a rebuilt copy.
   * - ``arb_fix_chan_reset``
     - A channel reset that waits for a packet in the fix lane, rebuilt and line headers
       dropped during it, a rebuilt header in the cycle of ``arb_chan_clear_valid``, one
       in the cycle of the reset request, and a reset of another channel.
   * - ``arb_fix_quiesce``
     - A datapath reset as the register unit runs it (quiesce, then 16 cycles of clear)
       with a rebuilt header waiting, which must be taken in the first cycle after, and a
       header taken in the cycle before clear, which is lost with the state.
   * - ``arb_fix_reset``
     - A hardware reset in mid-traffic with rebuilt headers offered through it, and a
       rebuilt header in the first cycle after it.
   * - ``arb_fix_random_1`` to ``arb_fix_random_3``
     - 6,000 cycles on eight channels at 8, 1 and 2-byte widths. Each line and the fix
       source send new or recent packets, so copies race, overlap, skip and repeat. Line
       checks come up to three cycles late and 8 % are bad, and sessions change. The second
       and third runs add channel resets, and the third adds slow and stalled lanes.

Results
-------

The tests are part of ``make test``. The run below was ``make test`` with ``TESTS`` set to
the eleven names and ``JOBS=2``. It took 75 s including the build.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Rebuilt headers taken
   * - ``arb_fix_in_order``
     - pass
     - 7
   * - ``arb_fix_duplicate``
     - pass
     - 10
   * - ``arb_fix_beyond``
     - pass
     - 8
   * - ``arb_fix_ready``
     - pass
     - 11
   * - ``arb_fix_race``
     - pass
     - 6
   * - ``arb_fix_chan_reset``
     - pass
     - 5
   * - ``arb_fix_quiesce``
     - pass
     - 3
   * - ``arb_fix_reset``
     - fail
     - 4
   * - ``arb_fix_random_1``
     - pass
     - 1,414
   * - ``arb_fix_random_2``
     - pass
     - 1,384
   * - ``arb_fix_random_3``
     - pass
     - 1,461

``arb_fix_reset`` fails because ``fix_hdr_ready`` is high while ``rst_n`` is low, so the
two rebuilt headers offered in reset are taken and lost. No input may accept a transfer
while the logic behind it is in reset. The test stays in the suite. The header offered in
the first cycle after the reset is taken and decided correctly.

Not covered
-----------

* Rebuilt heartbeats and end-of-session packets, and rebuilt headers of the parity or
  drop kinds.
* The hold ports, ``HOLD`` and ``SHADOW`` actions and handles, which are not built.
* The fix header against a hold candidate in the same free cycle, for the same reason.
* The recovery-line filter, because ``rec_unsolicited`` is held high.
* Lane counts near 255.
