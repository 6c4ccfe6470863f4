Register unit (hfh_csr)
=======================

``hfh_csr`` is the APB slave of the block. It holds the channel tables, the channel
configuration and the venue profiles in flops and drives them to the datapath as flat
vectors. It also keeps the time counter, the receiver and block counters and the
interrupt status, and it sequences the datapath and channel resets. The register map and
the reset behaviour seen by software are in the interface specification (Register map,
Resets). This note covers how the unit meets them.

The unit is split in two modules:

* ``hfh_csr`` holds the APB logic, the read multiplexer, the control registers, the
  tables, the profiles, the time counter, the interrupts and both reset sequencers.
* ``hfh_csr_counters`` holds the 56 receiver counters and the 13 block counters with
  their read port.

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

Counters are flops. Each is a 32-bit incrementer, and the read path is a 69-to-1
multiplexer inside the setup-phase read.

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

``STALE``, ``DECODE_FAIL`` and ``SLOT_SHORTAGE`` read 0 until their units exist. Their
enable bits are stored. ``irq`` is registered from ``IRQ_STATUS & IRQ_ENABLE``, so it
follows the status one cycle later.

Datapath reset
--------------

A write of ``CTRL`` with ``SW_RESET`` set moves the sequencer from idle to quiesce. It
waits there until ``msg_idle`` and ``req_idle`` are both high, then holds ``csr_clear``
for exactly 16 cycles. ``csr_quiesce`` is high from the write until the clear ends. Both
outputs come straight from the two state flops. At the edge where the clear ends,
``SW_RESET`` reads 0 and ``DP_RESET_DONE`` is set. A second ``SW_RESET`` write during the
sequence has no effect.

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
the datapath outputs are compared with the model every cycle. ``hfh_csr_chk`` is bound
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

All nine tests pass. The counter wrap test loads the counters through the hierarchy,
because 2^32 events cannot be simulated.

The tests were also run against six hand-made faults on a scratch copy of the RTL (clear
losing to an event, clear winning over a set, 15 clear cycles, no wait state on channel
status, a swapped profile bit, no time load). Every fault failed at least one test.
