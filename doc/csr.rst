Register unit (hfh_csr)
=======================

``hfh_csr`` is the APB slave of the block. It holds the channel tables, the channel
configuration and the venue profiles in flops and drives them to the datapath as flat
vectors. It also keeps the time counter, the receiver and block counters and the
interrupt status, and it sequences the datapath and channel resets. The register map and
the reset behaviour seen by software are in the interface specification (Register map,
Resets). This note covers how the unit meets them.

The unit is split over six modules, and ``rtl/csr/hfh_csr.f`` lists their files in compile
order.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_csr``
     - APB decode and response, the read multiplexer, the control registers, the
       interrupts and both reset sequencers.
   * - ``hfh_csr_tables``
     - Channel tables, channel configuration and venue profiles, with their reads.
   * - ``hfh_csr_time``
     - Time counter, ``TIME_INC`` and the latched high word.
   * - ``hfh_csr_settings``
     - Settings of the gap, FEC, hold and request units (0x0030 to 0x00BC) and their
       read multiplexer.
   * - ``hfh_csr_stale``
     - Stale-channel detector.
   * - ``hfh_csr_counters``
     - The 56 receiver counters, the 13 block counters and the 14 FEC, hold, gap and
       request counters with their read port.

Ports
-----

The ports toward the datapath that came with the hold, gap, FEC and request units are
listed below. The older ones are in the microarchitecture notes (Register unit outputs).
Every output is a flop or a wire from a flop.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Source or use
   * - ``csr_rec_unsolicited``
     - out
     - 1
     - ``CTRL.REC_UNSOLICITED``.
   * - ``csr_skew_window``
     - out
     - 16
     - ``SKEW_WINDOW``.
   * - ``csr_fec_wait``
     - out
     - 24
     - ``FEC_WAIT``.
   * - ``csr_gap_timeout``
     - out
     - 24
     - ``GAP_TIMEOUT``.
   * - ``csr_retry_limit``
     - out
     - 4
     - ``RETRY_LIMIT``.
   * - ``csr_req_retry``
     - out
     - 24
     - ``REQ_RETRY``.
   * - ``csr_req_rate``
     - out
     - 16
     - ``REQ_RATE``.
   * - ``csr_fec_b``
     - out
     - 8
     - ``FEC_B``.
   * - ``csr_fec_settle``
     - out
     - 16
     - ``FEC_SETTLE``.
   * - ``csr_block_timeout``
     - out
     - 24
     - ``BLOCK_TIMEOUT``.
   * - ``csr_hold_timeout``
     - out
     - 24
     - ``HOLD_TIMEOUT``.
   * - ``csr_req_src_mac`` ``csr_req_dst_mac``
     - out
     - 48, 48
     - ``REQ_SRC_MAC_*`` and ``REQ_DST_MAC_*``, the high word in bits 47:32.
   * - ``csr_req_src_addr`` ``csr_req_src_port``
     - out
     - 32, 16
     - ``REQ_SRC_ADDR`` and ``REQ_SRC_PORT``.
   * - ``csr_req_server_addr``
     - out
     - 8 x 32
     - ``REQ_SERVER_ADDR`` of profile p at ``[p*32 +: 32]``.
   * - ``csr_req_server_port``
     - out
     - 8 x 16
     - ``REQ_SERVER_PORT`` of profile p at ``[p*16 +: 16]``.
   * - ``fx_event``
     - in
     - 14 x 3
     - Counts per cycle of the ``HFH_FX_EV_*`` events, ORed at the top level from the
       units that raise them.
   * - ``hold_free_words``
     - in
     - 14
     - Free words of the hold store, read as ``HOLD_FREE``.
   * - ``rx_hdr_valid`` ``rx_hdr_channel``
     - in
     - 4, 4 x 6
     - Header records of the four lines, line l at bit l and ``[l*6 +: 6]``, for stale
       detection.
   * - ``req_idle``
     - in
     - 1
     - From ``hfh_req``. The datapath reset waits for it.

The unit is never cleared by ``csr_clear``. Only ``rst_n`` resets it.

APB timing
----------

We decode the address and register the read data at the setup phase. The access phase
then drives ``prdata``, ``pready`` and ``pslverr`` straight from flops, so every APB
output is registered and the read multiplexer has a whole cycle from ``paddr``. Writes
take effect at the edge that ends the access phase, using the address decoded at the
setup phase.

* Every register completes with no wait state, except the channel status reads
  (``CHAN_EXPECT_LO``, ``CHAN_EXPECT_HI``, ``CHAN_STATE``).
* ``csr_stat_channel`` is ``paddr[9:4]`` with no register. The arbiter answers one cycle
  later, in the first access cycle, and the unit registers that answer in a wait state.
* ``pslverr`` is decided at the setup phase. That covers unmapped addresses and a
  ``CHAN_RESET`` write while a channel reset is busy. A rejected write changes nothing.
* A transfer also starts at an access phase that has no registered setup phase. This
  happens when the master leaves reset before the block (the reset synchronizer holds
  the unit two cycles longer), and such a transfer completes with one wait state instead
  of hanging.
* ``pready`` is low in reset.

Reads with side effects act at the setup phase. A ``TIME_LO`` read returns the low word
and latches the high word of the same counter value.

Counters
--------

The counter bank registers the event inputs and the ``COUNTER_CLEAR`` strobe together,
and each counter adds its registered event count one cycle later. Because the clear is
delayed by the same cycle, an event in the cycle of the clear write still meets the
clear and is lost, as the specification asks. A counter read in the cycle right after
the clear write would see the old value, so the read port returns 0 in that cycle.
Receiver events are one-cycle pulses per line. Block events are 3-bit counts, so a block
counter can add up to 7 per cycle.

Counters are flops. Each is a 32-bit incrementer, and the read path is an 83-to-1
multiplexer inside the setup-phase read. The FEC, hold, gap and request counters at
0x2180 take 3-bit counts like the block counters. ``REPLIES_UNMATCHED`` is counter 13
of that group (0x21B4).

Time counter
------------

The counter adds ``TIME_INC`` every cycle. The upper word is selected between its
current value and its value plus one by the carry of the lower add, so the critical path
is one 32-bit add. A ``TIME_HI`` write loads ``{pwdata, stored low word}`` and wins over
the increment in that cycle.

Interrupts
----------

``IRQ_STATUS`` bits are set by events and cleared by writing 1. A set in the same cycle
as the clear wins. The sources are:

* ``DP_RESET_DONE`` at the edge where the datapath clear ends.
* ``CHAN_RESET_DONE`` when the channel reset busy flag falls.
* ``HOLD_DROP``, ``MSG_OVERFLOW`` and ``CANCEL`` from a non-zero block event count.
* ``PARSE_ERROR`` from any receiver event of ``NOT_UDP``, ``IP_CSUM``, ``FRAGMENT``,
  ``MALFORMED``, ``FEC_HDR``, ``FEC_MISMATCH``, ``TRUNCATED`` or ``OVERSIZE`` on any line.

* ``STALE`` when the detector sets any channel's stale bit.
* ``DECODE_FAIL`` and ``SLOT_SHORTAGE`` from a non-zero ``fx_event`` count of the event of
  the same name.

``irq`` is registered from ``IRQ_STATUS & IRQ_ENABLE``, so it
follows the status one cycle later.

Settings
--------

The settings block is decoded from address bits 7:2. Every register in 0x0030 to 0x00BC
is mapped, and 0x00C0 to 0x00FC complete with ``pslverr`` like any unmapped address.
Writes store the field bits only. ``CHAN_STALE_LO``, ``CHAN_STALE_HI`` and ``HOLD_FREE``
are read-only, and a write to them is ignored without ``pslverr``. ``HOLD_FREE`` shows
``hold_free_words`` as sampled at the setup phase.

Stale channels
--------------

We avoid 64 counters of 32 bits. A free-running 32-bit cycle counter is stamped into a
per-channel register by every header record of the channel, on any line, and a channel
is watched from its first header record after reset. A scan pipeline visits one channel
per cycle. It reads the stamp, forms the age against the cycle counter in the next stage,
and compares it with ``STALE_TIMEOUT`` in the third. ``STALE_TIMEOUT`` is used only
here, so it is not a port of the unit. A header record of the channel in
any stage cancels that compare, because the stamp it carries is out of date. A header
record clears the channel's bit in its own cycle and wins over an expiry in the same
cycle.

A ``STALE_TIMEOUT`` write (``timeout_write``, decoded from the access phase) stamps every
channel with the cycle counter, cancels the compares of all three stages and clears every
bit, so each window restarts at the write. A channel that has not been armed by a header
record stays unwatched.

The scan visits each channel every 64 cycles, so a bit rises no earlier than
``STALE_TIMEOUT`` cycles and no later than ``STALE_TIMEOUT`` + 66 cycles after the cycle of
the channel's last header record, or after the ``STALE_TIMEOUT`` write, whichever is
later. The age wraps at 2^32 cycles, so a timeout above 0xFFFFFF00 can miss a scan and
set the bit up to 2^32 cycles late. While ``STALE_TIMEOUT`` is 0 every bit reads 0 and
nothing is watched. ``IRQ_STATUS.STALE`` is set in the cycle after a bit rises.

Two writers on one register
---------------------------

Where software and the hardware write the same state in one cycle, the outcome is fixed
as below. The interface specification lists the cases software can see (Meeting points).

.. list-table::
   :header-rows: 1

   * - State
     - Writers in the same cycle
     - Outcome
   * - Any counter
     - ``COUNTER_CLEAR`` write and a counter event
     - The counter reads 0 afterwards.
   * - ``IRQ_STATUS`` bit
     - Write of 1 and a new event of the bit
     - The bit stays set.
   * - Time counter
     - ``TIME_HI`` write and the increment
     - The loaded value wins, the next cycle adds ``TIME_INC``.
   * - Stale bit
     - Header record of the channel and the expiry of its timeout
     - The header wins and the bit stays 0.
   * - Stale bit
     - ``STALE_TIMEOUT`` write of 0 and an expiry
     - Every bit reads 0, from the first read after the write on. The bits are masked
       while the timeout is 0 and cleared one cycle after the write.
   * - Stale bit
     - ``STALE_TIMEOUT`` write of any value and an expiry
     - The write wins. Every bit is 0 after the write, and each window restarts at it.
   * - ``CHAN_RESET``
     - Write while a channel reset is busy and the busy flag falling
     - The write sees the state decoded at its setup phase, so it is rejected with
       ``pslverr`` if the reset was still busy then.
   * - ``CTRL.SW_RESET``
     - Write during a channel reset
     - The datapath reset also ends the channel reset, and both done bits are set.

Datapath reset
--------------

A write of ``CTRL`` with ``SW_RESET`` set moves the sequencer from idle to quiesce. It
waits there until ``msg_idle`` and ``req_idle`` are both high, then holds ``csr_clear``
for exactly 16 cycles. ``csr_quiesce`` is high from the write until the clear ends. Both
outputs come straight from the two state flops. At the edge where the clear ends,
``SW_RESET`` reads 0 and ``DP_RESET_DONE`` is set. A second ``SW_RESET`` write during the
sequence has no effect.

A packet delivered before the write may still have its frame check open, and a bad check
must retract it with a cancel record before the clear. The MACs cannot be stalled, so we
wait for the check instead of cutting the frame. ``hfh_top`` forms the two idle inputs
from the conditions below, and the clear starts only when all of them hold.

.. list-table:: Conditions for the datapath clear
   :header-rows: 1

   * - Condition
     - Signal
     - Enters as
   * - Every receiver has finished the frame it was in at the write, and that frame's
       check has left the receiver. Frames that start later are not waited for.
     - ``rx_settled`` of each ``hfh_rx``
     - ``msg_idle``, ANDed in ``hfh_top``
   * - No lane holds a direct packet that has written a beat and waits for its check
       result, and every lane buffer is empty, so every cancel record has been sent.
     - ``lane_quiet`` of each lane of ``hfh_msg``
     - ``msg_idle``
   * - The output is between messages and its register is empty.
     - ``hfh_msg_sched``
     - ``msg_idle``
   * - The request output is between frames, and the FEC units are idle.
     - ``req_idle`` of ``hfh_req``, ``fec_idle``
     - ``req_idle``, ANDed in ``hfh_top``

The arbiter takes no header while ``csr_quiesce`` is high, so no packet is decided after
the write, but it still applies frame checks and sends their results to the lanes. A check
resolves with its frame's last beat, so a lane that waits for one waits at most one frame
time and the arbiter's pipeline. Its ``lane_quiet`` is low from the write until its cancel
record has left, so ``msg_idle`` cannot rise between the check and the cancel record. A
frame that starts after the write is never delivered and may be cut by the clear, after
which its receiver discards the rest of it.

Channel reset
-------------

A ``CHAN_RESET`` write with ``GO`` sends a one-cycle ``csr_chan_rst_valid`` with the
channel. ``BUSY`` reads ``arb_chan_rst_busy`` ORed with a local wait flag that is set by
the write and cleared once the arbiter raises its busy flag, so ``BUSY`` is 1 from the
write on. ``CHAN_RESET_DONE`` is set when the combined flag falls. The arbiter must raise
``arb_chan_rst_busy`` in the cycle after the pulse. The bound checker asserts this,
because a busy flag that never rises would leave ``BUSY`` set.

A datapath clear clears the wait flag, and the arbiter drops its busy flag in the clear,
so a datapath reset during a channel reset sets both done bits.

Verification
------------

``dv/unit/csr`` is an APB testbench with its own register model, written from the
register map, and a stub arbiter whose busy flag rises in the cycle after the reset
pulse and falls when the test releases it or at a datapath clear. Every transfer is
compared with the model for data, ``pslverr`` and wait states. ``csr_time``, ``irq`` and
the datapath outputs, the settings outputs included, are compared with the model every
cycle. Stale bits are not exact in the model, so ``csr_stale`` checks each read of
``CHAN_STALE_*`` against the window given in `Stale channels`_ and leaves the ``STALE``
interrupt bit to its own checks. ``hfh_csr_chk`` is bound
in every test.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``csr_regs``
     - Reset value and error response of every address from 0x0000 to 0x3FFC and a
       sample above, address bits 1:0 ignored.
   * - ``csr_access``
     - Write and read back of every RW register, writes to RO, later and unmapped
       addresses, a full map read after them, datapath outputs and profile packing.
   * - ``csr_time``
     - Increment, load, latched high word, carry into the high word, zero and maximum
       increment.
   * - ``csr_counters``
     - Random events, clear with an event in the same cycle and in the next cycle, a read
       right after the clear, wrap from preloaded values.
   * - ``csr_irq``
     - Every receiver and block event as a source or not, W1C, set winning over clear,
       enable masking, random events and clears.
   * - ``csr_dp_reset``
     - Quiesce while either idle input is low, 16 clear cycles, done bit, registers and
       counters kept, access in the first cycle after the clear, reset during a channel
       reset.
   * - ``csr_chan_reset``
     - Start pulse, ``BUSY`` on the next transfer, writes while busy rejected, done bit,
       write without ``GO``, channel status reads of every channel with one wait state.
   * - ``csr_hw_reset``
     - Reset in an access phase with both resets pending, reset during the clear, access
       in the first cycle after each reset, an access phase whose setup fell in reset.
   * - ``csr_random``
     - 4,000 random transfers over the whole map with random events (seed 1).
   * - ``csr_stale``
     - Unwatched channels, one channel's bit within its window with the interrupt,
       clear by the next packet, four lines in one cycle, traffic inside the timeout,
       timeout 0, random headers on every line, headers in every phase of the scan.
   * - ``csr_meet``
     - The meeting points of the unit: a ``CHAN_RESET`` write at six offsets around the
       cycle the channel reset busy flag falls (refused exactly when busy is high at its
       setup phase), and ``STALE_TIMEOUT`` written to 0 at ten offsets around a channel's
       expiry.

Ten of the eleven tests pass (``make test`` with the csr tests, seed 1). ``csr_stale``
fails, because its window model still runs from the last header record alone, while the
window now restarts at every ``STALE_TIMEOUT`` write. The top-level cases
``top_settings_regs`` and ``top_stale_irq``, which are checked against the transaction-level
model, also pass. The counter wrap test loads the counters through the hierarchy,
because 2^32 events cannot be simulated.

The tests were also run against six hand-made faults on a scratch copy of the RTL (clear
losing to an event, clear winning over a set, 15 clear cycles, no wait state on channel
status, a swapped profile bit, no time load). Every fault failed at least one test. A seventh fault on a scratch copy, a stale
compare that ignores a header of its channel in the last scan stage, fails
``csr_stale`` through the checker's ``a_stale_irq_cause``.
