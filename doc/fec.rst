FEC units (hfh_fec)
===================

``hfh_fec`` holds the four units that rebuild lost packets from the radio line's parity.
hfh_syn watches lines A, B and R, places every copy in its block and adds it to the
block's syndromes. When a block freezes (fast path) or closes (slow path) it sends one
job record to hfh_era and hfh_fix. hfh_era turns the erasure pattern into Forney weights
(fast path) or an erasure locator for hfh_kes (slow path). hfh_kes decodes every column
of a slow-path block and overwrites the column's syndromes with its results. hfh_fix
rebuilds the packets, checks them and releases them to the arbiter as the fifth line.

::

   rx A, B, R ──► hfh_syn ──job──┬──► hfh_era ──weights──────────► hfh_fix ──► fix_hdr, fix_beat
                   │  ▲          │        └──locator──► hfh_kes ──fails, done──┘ ▲   │
                   │  │ words    └────────────────────────────────────────────────┘   │
                   │  └──────── reads (fix, kes), writes (kes) ───────────────────────┘
                   └──► sus_wr to the hold store            sus_rd from the hold store ◄┘

Each unit has its own note: ``doc/syn.rst``, ``doc/era.rst``, ``doc/kes.rst`` and
``doc/fix.rst``. The widths and record layouts they share are in
``rtl/include/hfh_fec_defs.vh``.

Life of a block
---------------

* hfh_syn gives the block a slot when its first position arrives and adds every placed
  copy once. A copy whose frame check fails becomes a suspect, and hfh_syn writes its
  column bytes to the hold store as row ``{slot, index}``.
* Fast path: when k positions are in, the slot freezes. The job lists every position not
  in as erased. hfh_era sends 16 weights per erased data position, lowest first, then
  ``era_fix_done``. hfh_fix starts a position as soon as its weights are in.
* Slow path: when the block closes with fewer than k positions in but no more than n - k
  lost, the job erases only the lost positions and keeps the suspects as unknowns.
  hfh_era hands the locator to hfh_kes, which rewrites every column and reports failed
  columns, then ``kes_fix_done``. hfh_fix starts after that. When the lost positions take
  all n - k parity symbols, no syndrome is left to check the suspects, and hfh_fix fails
  them instead of releasing them.
* hfh_fix pulses ``fix_slot_done`` once per job, after its last packet is released or
  failed and after ``era_fix_done`` or ``kes_fix_done``. hfh_syn then frees the slot and
  its suspect rows, and the block becomes the channel's last finished block.
* A block that closes with more than n - k lost gets no job. hfh_syn reports it on
  ``syn_fail``, which hfh_fix merges into ``fec_fail``.

Instances
---------

The instances inside ``hfh_fec`` are ``u_syn``, ``u_era``, ``u_kes`` and ``u_fix``.
Testbenches that measure the first rebuilt beat sample ``u_fix.fix_out_valid``,
``u_fix.fix_out_slot``, ``u_fix.fix_out_pos`` and ``u_fix.fix_out_word``, and map a slot to
its block from ``syn_job_valid``, ``syn_job_slot`` and ``syn_job_data``. These taps are not
ports of ``hfh_fec``, because nothing at the top level uses them.

Channel reset and datapath reset
--------------------------------

``arb_chan_clear`` reaches every unit. hfh_syn clears the channel's tracker and blocks
that have no job. hfh_fix abandons the channel's jobs, tells hfh_kes of an abandoned
slow job on ``fix_kes_abandon``, and still waits for ``era_fix_done`` or
``kes_fix_done`` before it sends ``fix_slot_done``, so no late weight or syndrome write
can reach a slot that hfh_syn has already given to a new block. A packet that is being
released when the reset arrives is finished, because the message lane must be able to
finish its message.

Under ``quiesce`` hfh_fix finishes the packet it is releasing and starts no other, and
``fec_idle`` goes high once no rebuilt packet is partly sent. ``clear`` then returns
every unit to reset in one cycle.

Counters
--------

``fx_event`` is the OR of the units' event vectors. hfh_syn raises ``SLOT_SHORTAGE``,
``BLOCKS_COMPLETE``, ``BLOCKS_FAST`` and ``BLOCKS_SLOW``. hfh_fix raises ``REBUILT``,
``CRC_FAIL`` and ``DECODE_FAIL``, the last also for the blocks that hfh_syn reports on
``syn_fail``. hfh_era and hfh_kes raise none.

First rebuilt beat
------------------

The requirement is that the first rebuilt beat of a block leaves the correction
datapath within 64 cycles after its k-th position completes, then 8 bytes a cycle. We
count from the input handshake of the last beat of the block's k-th position at the top
level, so the 3 cycles of hfh_rx are included, to the cycle of the block's first
``fix_out_valid`` in hfh_fix, the output of the dot products. The beat is taken there
because the CRC-32 check must see the whole packet before anything is released.

.. list-table:: Budget, fast path, units idle
   :header-rows: 1

   * - Part
     - Budget
     - Design
   * - Receiver pipeline (hfh_rx)
     - 3
     - 3
   * - Last add and freeze to job (hfh_syn)
     - 11
     - 10
   * - Locator and first weights (hfh_era, e up to 16)
     - 37
     - ceil(e/2) + 9, at most 17
   * - Syndrome read and dot product (hfh_fix, empty position)
     - 5
     - 3
   * - Margin
     - 8
     - 31
   * - Total
     - 64
     - at most 33

The design figures are the units' own pipeline counts in ``doc/rx.rst``,
``doc/syn.rst``, ``doc/era.rst`` and ``doc/fix.rst``. The architecture's budget has no
receiver row, so the receiver's 3 cycles are taken from its margin of 11.

Measured results
----------------

The designer smoke tests of ``dv/unit/fix_smoke`` drive hfh_fec with the real hfh_syn,
hfh_era, hfh_kes and hfh_fix from the receiver outputs (``make test``, tests
``fix_smoke_fec_spread``, ``fix_smoke_fec_burst`` and ``fix_smoke_fec_burst5``). They
count from the cycle of the last beat of the k-th position at the input of hfh_fec.
Four blocks of k = 8 and n = 11 on four channels are in flight, every block after the
first freezes while hfh_fix is rebuilding an earlier block's packets, and one block has
a suspect position. The top level figure adds the receiver's 3 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Freezes
     - Per block: job, first weights, first word
     - Largest at hfh_fec
     - At the top level
   * - ``fix_smoke_fec_spread``
     - 70 to 180 cycles apart, every copy on R
     - 9, 20, 23 to 10, 21, 24
     - 24
     - 27
   * - ``fix_smoke_fec_burst``
     - last positions on A, B and R together, three within 38 cycles
     - 9, 20, 23 / 10, 21, 24 / 23, 34, 37 / 9, 20, 23
     - 37
     - 40
   * - ``fix_smoke_fec_burst5``
     - as above with other losses (generator seed 5), three within 26 cycles
     - 10, 21, 24 / 13, 24, 27 / 34, 45, 48 / 13, 24, 27
     - 48
     - 51

hfh_fix adds 3 cycles in every block. The largest figures come from the block whose
k-th position arrives on B while A and R beats also reach hfh_syn, where the job waits
up to 34 cycles for the engine (its budget is 11). Generator seeds 1 to 6 of both
scenarios, run by hand outside ``make test``, gave at most 33 (spread) and 48 (burst)
at hfh_fec. We have not searched for the worst case of that wait or of hfh_era's
queue, so a tighter burst than these may come closer to the target.

Cases that add to the figure:

* hfh_fix issues the first syndrome read of a newly frozen block in the cycle its first
  weights arrive, so being busy with another block adds nothing.
* A suspect first position waits for its first suspect word from the hold store, which
  is 3 cycles after the read when the memory port is free, and hfh_fix then needs 12
  cycles from the first weights instead of 3. Line writes and the release reader have
  priority on that port, so each cycle they take adds one.
* hfh_era may be busy with another job when the block freezes, and the job then waits
  for the locator builder and the weight pipeline (``doc/era.rst``).

Later words of a packet follow at one per cycle (8 bytes) while the block has the
datapath. A newer block takes the datapath for its first packet, so an older block's
packet pauses for about 185 cycles.
