FEC verification
================

The FEC units are checked against a Python reference written from the interface
specification and the decoding paper, and against ``reedsolo`` as a second decoder. The
reference lives in ``dv/fec`` and knows nothing of the RTL. Each unit has its own
testbench (``hfh_era``, ``hfh_kes``, ``hfh_syn``, ``hfh_fix``), and ``hfh_fec`` has one
more for the latency figures. Every testbench is module-based SystemVerilog on Verilator
and follows the same three steps as the top-level testbench: Python writes the stimulus
and the expected values, the simulator plays the stimulus and logs every output transfer,
and Python compares the log with the expected values and writes ``verdict.txt``.

Reference model
---------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gf.py``
     - GF(2^8) with x^8+x^4+x^3+x^2+1 and alpha = 0x02, built from the polynomial, and
       polynomial helpers.
   * - ``rs.py``
     - Syndromes (position p is the coefficient of x^(n-1-p), roots alpha^b to
       alpha^(b+n-k-1)), the erasure locator, the errors-and-erasures column decoder,
       the slow-path column format and the fast-path weights.
   * - ``block.py``
     - Codeword layout of a block, slot words of 1,024 bits, fast-path and slow-path
       rebuild of a whole block, the length and CRC-32 check, and the block decode by
       ``reedsolo``.
   * - ``jobs.py``
     - Job records, packed profiles, suspect rows, venue payloads and the header fields
       of a rebuilt packet.
   * - ``placement.py``
     - Transaction-level model of the syndrome unit: tracker, neighbour placement,
       slots, last finished block (a finish report of an older block leaves it), freeze,
       close, jobs and failures.

The column decoder keeps the erasure locator apart from the error locator. With e
erasures and t = floor((n-k-e)/2), it forms H = Lambda2 S mod x^(n-k), runs n-k-e
Berlekamp-Massey iterations over H_e to H_(n-k-1), searches the n positions and applies
Forney's formula with general b. A column fails when the locator degree exceeds t, when
the roots among the n positions do not number the degree, when a root lies on an erased
position, or when the corrected word is not a codeword. Every syndrome left after the
erasures is used, odd n-k-e included. With n-k-e = 2t + 1 the last iteration only checks
H_(n-k-1): a column that t or fewer errors cannot explain leaves a locator of degree t + 1
or more and fails, so with t = 0 every column whose one check symbol is not zero fails.
The codeword check is a second statement of the same rule, and in the self-test it never
decides a column that the locator checks pass.

The weight of erased position p and syndrome i is

   w_(p,i) = y_p^(b+i) P_(e-1-i) / odd_p for i < e, and 0 otherwise,

with y_p = alpha^-(n-1-p), P_r the partial sums of Lambda2_d y_p^d and odd_p their odd
part. The unit tests compare weights exactly, and ``rs.weights_are_valid`` also checks that
a set of weights gives every erasure value of every codeword.

``reedsolo`` (``RSCodec`` with nsym = n-k, fcr = b, prim = 0x11D, generator 2) encodes
the parity (``dv/stim/radio.py``) and decodes every column a second time with the erasure
positions as ``erase_pos``. Its decoder bounds the error locator degree L by
2(L-e) + e <= n-k rather than 2L + e <= n-k, so with erasures it can return a codeword
more than t errors away from the received word. The slow path fails such a column. The
self-test therefore requires the two decoders to agree wherever ``reedsolo`` stays within
t errors, and requires every column that ``reedsolo`` takes further to fail in the
reference.

Self-test
~~~~~~~~~

``fec_selftest`` runs ``python3 -m pytest dv/fec``:

* every product of the field against shift-and-add and ``reedsolo``;
* syndromes of ``reedsolo`` codewords vanish for random n, k and b;
* 400 random columns within the bound (n from 2 to 64, n-k up to 16, any b, e erasures
  and up to t errors): the decoder returns the codeword, the same error positions and the
  same result as ``reedsolo``;
* 200 random columns past the bound: a column that passes lands on a codeword within the
  decoding radius and equals the ``reedsolo`` result, and a column that fails is failed by
  ``reedsolo`` too or taken by it more than t errors away;
* 200 columns with n-k-e odd and t + 1 errors (60 of them with t = 0): the code left after
  the erasures has distance 2t + 2, so every one must fail;
* 60 columns with n-k-e odd and at most t errors: each is corrected to the sent codeword;
* weights against the decoder's erasure values, and a planted wrong weight is rejected;
* whole blocks through the fast path with suspects and the slow path with failed
  columns, against ``reedsolo``.

Unit testbenches
----------------

Each test is a make test name registered in the unit's ``unit.mk``. Build and run logs,
stimulus and ``check.log`` are in ``$(BUILD)/<unit>/<test>/``.

hfh_era
~~~~~~~

``tb_era`` sends job records and logs weights, done pulses and locator hand-offs, with
random backpressure on ``kes_era_ready``. Weights must equal the reference for exactly
the erased data positions, lowest first, with the done pulse one cycle after the last
weight. The locator and the fields of a slow job must equal the reference and hold while
they wait. The time from job to first weights is checked against the idle figure of
``doc/era.rst`` (ceil(e/2) + 17) for jobs that find the unit idle.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``era_fast_each_e``
     - Fast jobs with e from 0 to 16.
   * - ``era_fast_edges``
     - Only parity erased, all data erased, n = 2, b of 0 and 255, e at the top.
   * - ``era_slow``
     - Slow jobs with e from 0 to 16, ``kes_era_ready`` high 30 % of cycles.
   * - ``era_mixed``
     - Fast and slow jobs of four slots meet, hfh_kes takes the locator late.
   * - ``era_back_to_back``
     - Jobs of all four slots in consecutive cycles.
   * - ``era_clear``
     - ``clear`` while a fast job is in the weight pipeline and a slow locator waits.
   * - ``era_random``
     - 60 random jobs.

hfh_kes
~~~~~~~

``tb_kes`` offers slow jobs with the reference locator on ``era_kes_*`` and stands in for
the slot memory (reads return data two cycles later). Every written word must equal the
reference column bytes, failed columns are written as zero bytes and must be reported in
increasing order after their word's write, and each job gets exactly one done pulse. The
columns are codewords with random data, the lost positions zeroed and errors added per
column, so the syndromes above n-k are not zero and must be ignored.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``kes_e0_t8``, ``kes_e14_t1``, ``kes_e16``
     - n = 64, k = 48 at the bound in every column.
   * - ``kes_slow_path``
     - The four largest decodable cases at n-k = 16 queued back to back.
   * - ``kes_lanes``
     - Columns 2l and 2l+1 of each word carry different error counts, so the two columns
       of a lane finish their solver in different iterations.
   * - ``kes_odd``
     - n-k-e of 9 with t errors, and n-k-e of 4.
   * - ``kes_odd_fail``
     - n-k-e odd with t + 1 errors in some columns and at most t in the others: n = 12,
       k = 10, one erasure and errors only on two suspect positions (t = 0), n = 64, k = 48,
       15 erasures (t = 0), n = 20, k = 15, two erasures (t = 1), and n = 64, k = 48, one
       erasure (t = 7). Every column with t + 1 errors must fail.
   * - ``kes_odd_correct``
     - n-k-e odd with at most t errors: n = 12, k = 10 and n = 3, k = 1 with one erasure
       (t = 0), n = 64, k = 48 with one erasure and 7 errors, and n = 33, k = 28 with no
       erasure.
   * - ``kes_past_bound``
     - 30 % and 50 % of the columns have t+1 to t+3 errors: failed and miscorrected columns
       must both match the reference.
   * - ``kes_small``
     - n = 2 and 3, k = 1, e at n-k.
   * - ``kes_queue``
     - Four random blocks waiting at ``era_kes``.
   * - ``kes_abandon``
     - Abandon of the block being decoded and of a block not taken yet.
   * - ``kes_clear``
     - Datapath clear in the middle of a block. No write or done follows for it, and the
       next block decodes in full.
   * - ``kes_random``
     - Random n, k, b, e and error counts.
   * - ``kes_era_slow_path``
     - hfh_era in front of hfh_kes (``-DKES_WITH_ERA``), each block started idle.

hfh_syn
~~~~~~~

``tb_syn`` plays the beat, header and frame-check streams of A, B and R at line rate, as
``hfh_rx`` presents them. It stands in for hfh_fix (every job's 185 slot words are read
back, then the slot is released) and for the hold store (suspect rows are taken and
acknowledged). The expected jobs, syndromes and events come from ``placement.py`` and
``block.py``. The checker compares every job record field, every slot word with the
syndromes of the positions that entered once each, every suspect row, the counter events
and the failure pulses. Scenarios keep at least a few tens of cycles between events whose
order decides an outcome, because the model is not cycle-accurate.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``syn_once``
     - Every data position on A, B and R. Position 3 is lost everywhere and 5 on A and R.
   * - ``syn_suspect``
     - R leads, A and B lose 2 and 6, R's copies of them fail their check.
   * - ``syn_radio_lead``
     - k = 16, n = 20, R leads and loses 3, 5, 7, 9 and 11, A's copies are placed from
       their neighbours and 11 is rebuilt.
   * - ``syn_ab_lead``
     - A and B lose 4 and 9 and R delivers 4 after them.
   * - ``syn_ab_lead_blocks``
     - A and B run four packets ahead of R across a block boundary, so their copies of the
       new block come before any R header of it. Each line loses a different position.
   * - ``syn_late_parity``
     - Parity after a complete block, and after a fast-path rebuild with all four slots
       in use.
   * - ``syn_no_slot``
     - Five blocks at once, the fifth refused once and its later positions discarded.
   * - ``syn_slow``
     - Slow-path close when R moves on, and failure at the block timer.
   * - ``syn_older_finish``
     - Block 0 freezes on the fast path and its slot is released 1,200 cycles later. Block 1
       is complete from R before that, so block 0 finishes after block 1. R's parity of
       block 1 that follows must be discarded without a slot, and no failure pulse may
       come from a slot that the 1,500-cycle block timer would close.
   * - ``syn_four_freeze``
     - Four blocks of four channels, three reach k positions within a cycle on A, B and R.
   * - ``syn_chan_clear``
     - Channel reset of a block with positions in and no job. R's later copies start a new
       slot, and another channel's frozen block keeps its job.
   * - ``syn_clear``
     - Datapath clear between frames while a block accumulates. The block starts over and
       fails at its timer, and a later block freezes as usual.
   * - ``syn_clear_place``
     - Nine rounds of one radio copy whose header and check come 4 cycles after its last
       beat, with a datapath clear 1 to 9 cycles after the header, so the clear meets the
       header in every stage of the placement pipeline. ``fec_busy`` must read 0 from 4
       cycles after each clear until the next header, and four blocks that follow must
       each get a slot.
   * - ``syn_reset_place``
     - The same with a 3-cycle hardware reset in place of each clear.

hfh_fix
~~~~~~~

``tb_fix`` stands in for hfh_syn (slot memory with the reference syndromes or slow-path
columns, with a second bank per slot for a slot that takes a second block), hfh_era (reference weights, one per cycle across slots), hfh_kes (failed columns
and done), the hold store (suspect rows, random ready) and the arbiter (random ready on
header and beats). Every word on ``fix_out_*`` must equal the reference row, every
packet that passes the checks of ``doc/fix.rst`` must be released once with the right
header and payload, in rebuild order, and every packet that fails must be counted and
never released. ``CRC_FAIL`` counts every rebuilt packet that is not released and
``DECODE_FAIL`` every slow-path block with a failed column. A ``WAITDONE`` event holds the
rest of the stimulus until a slot has finished a given number of jobs, so a second block
can take the slot in the cycle after its ``fix_slot_done``. Each job owns the cycles from
its job record to the next job record of its slot, and the checker sorts rebuilt words,
done pulses and first-word latency by those windows.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``fix_fast``
     - Fast path with two lost and two suspect positions.
   * - ``fix_fast_four``
     - Four slots of different n, k and b with backpressure.
   * - ``fix_crc_fail``
     - Stored suspect bytes that differ from what entered, so one packet fails its CRC-32
       and one its length.
   * - ``fix_slow``, ``fix_slow_fail``
     - Slow path with suspects in error, and failed columns in a payload and in padding.
   * - ``fix_slow_zero``
     - Slow path with k = 10, n = 12 and data 4 and parity 11 lost (n - k - e = 0), and a
       suspect with two changed body bytes and its receiver's trailer. The suspect and the
       lost packet fail. The same shape with one syndrome left releases both.
   * - ``fix_preempt``
     - A newer block freezes while a packet is being rebuilt and takes the datapath.
   * - ``fix_skip``
     - ``syn_fix_skip`` set before and during the job.
   * - ``fix_extra_weights``
     - Weights for a position the job does not rebuild.
   * - ``fix_chan_clear``
     - Channel reset while the first packet is released and the second is rebuilt. The
       first finishes, the others are dropped with no failure report.
   * - ``fix_clear``
     - Datapath clear during a rebuild. Nothing of that job follows, and a later job is
       rebuilt in full.
   * - ``fix_random``
     - Random blocks with backpressure.
   * - ``fix_slot_reuse``
     - A slot takes a second block right after its first is done. The first left weights
       of used, unused (still adding) and skipped positions, and the second block's weights
       come 150 cycles late and 40 cycles apart, so no position may start early.
   * - ``fix_slot_reuse_abandon``, ``fix_slot_reuse_queued``
     - Channel reset while a packet is released (and a second is rebuilt, or waits in the
       release queue), then a new block on the same slot at once.
   * - ``fix_slot_reuse_slow``
     - A slow-path block, then a fast-path block with late weights on the same slot.
   * - ``fix_sus_preempt``
     - Suspect reads answered 400 cycles late. A newer block takes the datapath and gives
       it back before the answers of the old reads return.

hfh_fec
~~~~~~~

``tb_fec`` drives ``hfh_fec`` with the line streams of ``syn_gen.py`` and stands in for the
hold store and the arbiter. It samples ``u_fix.fix_out_*`` and the ``syn_job`` nets, the
taps that ``doc/fec.rst`` names, to find the first rebuilt word of every block. Every
rebuilt packet released on ``fix_hdr_*`` and ``fix_beat_*`` must be one lost packet of its
block, released once.

Figures
-------

The figures were measured against the RTL of this revision with
``make BUILD=... fec-figures``, which runs the tests below and prints their ``FIGURE``
lines. A test fails when its figure is missing or misses the target.

.. list-table::
   :header-rows: 1

   * - Target
     - Boundary
     - Make test
     - Measured
   * - Slow path, 1,478 columns in 9,000 cycles
     - From the job record into hfh_era to ``kes_fix_done``, n = 64, k = 48, with
       (e, errors) of (0, 8), (14, 1), (15, 0) and (6, 5) in every column. The close of the
       block in hfh_syn is not included.
     - ``kes_era_slow_path``
     - 6,885 cycles
   * - First rebuilt beat within 64 cycles of the k-th position, one block
     - From the input handshake of the last beat of the k-th position (the ``rx_beat_*``
       cycle plus the 3 cycles of hfh_rx) to ``u_fix.fix_out_valid``, the tap named in
       ``doc/fec.rst``.
     - ``fec_first_beat``
     - 26 cycles
   * - The same, four blocks in flight
     - Three blocks of three channels complete their k-th positions within 3 cycles on A,
       B and R while hfh_fix rebuilds a fourth block.
     - ``fec_first_beat_four``
     - 54 cycles
   * - The same, worst case found
     - As above, with 14 or 15 erased data positions (e = 16) in each of the three blocks.
     - ``fec_first_beat_worst``
     - 63 cycles
   * - Slow path, 1,478 columns in 9,000 cycles, two blocks closed together
     - From the cycle a block is closed (its ``BLOCK_TIMEOUT`` or ``FEC_SETTLE`` expiry, as
       the placement model of ``dv/fec`` gives it) to the block's first rebuilt word on
       ``u_fix.fix_out_valid``. Two blocks of n = 64, k = 48 and 1,472-byte packets close
       in the same cycle, one at its timeout and one at its settle time. Each has 14 lost
       data positions and 3 suspects, one of them wrong in every column after the header.
     - ``fec_slow_two_blocks``
     - 13,773 cycles (6,898 for the first block), misses

The slow path decodes one block at a time, so the second of two blocks closed together
waits for the whole first decode and misses the target. ``fec_slow_two_blocks`` fails on
that miss alone. Its correctness checks (every rebuilt packet released once with the right
bytes, the expected failure pulses, the first rebuilt position) are reported first, so any
other fault gives a different verdict.

At the hfh_kes boundary alone (job taken to done) every n-k = 16 block takes 6,875
cycles, or 18 cycles per column per lane (``kes_slow_path``). The first-word figures are
dominated by hfh_syn sending the jobs of blocks that freeze together one after another,
so the worst case is within one cycle of the target.

Results
-------

The unit tests below were run against the RTL of this revision, one result target each
(``make BUILD=... JOBS=2 COVERAGE=0 <BUILD>/results/<test>.res``) for every test name of
the units' ``unit.mk``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
     - Result
   * - Reference
     - ``fec_selftest`` (946 pytest cases), and ``python3 -m pytest dv/tlm`` (113 cases,
       ``fec_bind_test`` included)
     - pass
   * - hfh_era
     - 7
     - pass
   * - hfh_kes
     - 15
     - 12 pass. ``kes_odd_fail``, ``kes_queue`` and ``kes_random`` fail: hfh_kes passes
       columns with n-k-e odd that are not codewords, for example every column of a t = 0
       block whose one check symbol is not zero.
   * - hfh_syn
     - 21
     - 20 pass. ``syn_older_finish`` fails: the late copy of block 1 takes a slot, which
       the block timer closes with a failure pulse.
   * - hfh_fix
     - 16
     - pass
   * - hfh_fec
     - 3
     - pass

Mutants
-------

Two rows of ``dv/mutants/mutants.tsv`` survived every test of their units, and the tests
above were written for them. Each was applied to a copy of the tree (the row's text on its
line, never in the product) and run against the new tests.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - M38 (``hfh_syn_place.v``)
     - A placement-pipeline valid set instead of cleared by ``clear``
     - killed by ``syn_clear_place``: a clear 5 cycles after a late header leaves
       ``fec_busy`` set for the cleared block. ``syn_reset_place`` does not kill it.
   * - M42 (``hfh_fix_sched.v``)
     - A per-slot generation bit held instead of toggled
     - survives ``fix_slot_reuse``, ``fix_slot_reuse_abandon``, ``fix_slot_reuse_queued``,
       ``fix_slot_reuse_slow``, ``fix_sus_preempt``, ``fix_random``, ``fix_skip``,
       ``fix_extra_weights``, ``fix_chan_clear`` and the three ``fec_first_beat`` tests.
       It is equivalent, because a read-ahead that compares the bit is
       flushed whenever a slot changes position. ``fix_sched.eqy`` proves it equivalent
       with eqy from reset, and ``fix_gen.sby`` proves on the design and on the mutant
       that the generation compare never decides a flush.

Top-level hook
--------------

``dv/tlm/fec_bind.py`` gives the hold checker the rebuilt packets of a top-level case. It
rebuilds every radio block of the case from the copies with a good frame check (R by its
FEC header, A and B from known neighbours by sequence) and decodes it with ``reedsolo``.
When the good copies leave more than n - k positions but the positions with no copy fit,
R's copies with a bad check, parity included, stay in the codeword as unknowns and their
errors are corrected, as the slow path does. A packet with a failed column below its length or in
its trailer is left out. Every data position of a decodable block is offered, not only the
lost ones, because a line copy can arrive after its block froze, and the unit then
rebuilds that position too. The checker binds every message on the fix lane, and every
hold lane message with no line copy, to one of these packets by bytes and sequence, so a
rebuilt message must carry the bytes of a packet whose CRC-32 passes. The time a rebuild
passes its check cannot be predicted, so the message's own timestamp is taken as the
packet's arrival.

The two invariants of the FEC units are checked at the top level as follows:

* each position enters the syndromes once: ``hfh_syn_chk`` is bound in every top-level
  build and stops the run on a second add;
* nothing rebuilt is released without a passing CRC: ``hfh_fix_chk`` runs its own CRC-32
  over the released beats, and the scoreboard binds every rebuilt message as above.

Top-level cases
---------------

Every case needs the hold unit at the top level (``requires``), and the counters named in
its ``apb_end`` reads are exact. The results below are of one run of
``make BUILD=... test TESTS=top_<case>`` against the working tree with hfh_hold wired into
hfh_top. Cases whose outcome depends on a race (``fec_late_copy_race``, the random cases
and the resets) read only the counters that the race cannot change, and rely on the
scoreboard for the rest. ``fec_slow_suspect_odd`` and ``fec_finished_order`` were run
on the RTL of this revision with ``make BUILD=... JOBS=2 COVERAGE=0
<BUILD>/results/top_<case>.res``, and the other cases were not run again for it.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and final reads
     - Result
   * - ``fec_loss_all_lines``
     - Four packets of three blocks (k = 4, n = 6, b = 3) lost on A, B and R. ``BLOCKS_FAST``
       3, ``REBUILT`` 4, ``GAP`` 0.
     - pass
   * - ``fec_loss_ab``
     - Losses on A and B only, R trails by 800 cycles. ``BLOCKS_COMPLETE`` 4, ``REBUILT`` 0.
     - pass
   * - ``fec_loss_r``
     - Losses on R only, R leads by 1,000 cycles. A's copies complete three blocks, the
       last position of block 2 is rebuilt before A's copy comes. ``BLOCKS_COMPLETE`` 3,
       ``BLOCKS_FAST`` 1, ``REBUILT`` 1.
     - pass
   * - ``fec_parity_first``
     - R leads by 8,000 cycles and loses four data packets, so parity comes long before A
       and B bring the data. ``BLOCKS_FAST`` 3, ``REBUILT`` 4, ``GAP`` 0.
     - pass
   * - ``fec_radio_lead``
     - R leads by 100 cycles and loses three of four data packets of a block, which A
       delivers. ``BLOCKS_COMPLETE`` 4, ``REBUILT`` 0.
     - pass
   * - ``fec_suspect``
     - R's copies of two packets fail their check and A and B lose them. They are cancelled,
       erased as suspects and rebuilt. ``BLOCKS_FAST`` 2, ``REBUILT`` 2, ``CANCEL`` 2.
     - pass
   * - ``fec_late_copy_race``
     - R loses the last data packet of each block, and A and B bring it 500 to 950 cycles
       later, around the release of the rebuilt copy. ``GAP`` 0, no failure.
     - pass
   * - ``fec_late_parity``
     - Block 0 completes from R and A before R's packet 3 and parity arrive 3,000 cycles
       late. ``BLOCKS_COMPLETE`` 4, ``SLOT_SHORTAGE`` 0, ``DECODE_FAIL`` 0.
     - pass
   * - ``fec_no_slot``
     - Five channels in step, four slots. ``SLOT_SHORTAGE`` 4, four rebuilds and one gap.
     - pass
   * - ``fec_chan_reset``
     - Channel reset while a block accumulates and another channel rebuilds.
     - pass
   * - ``fec_dp_reset``
     - Datapath reset with a suspect row stored and a rebuild due on another channel,
       ``HOLD_FREE`` full right after.
     - pass
   * - ``fec_random_1``, ``fec_random_2``
     - Random losses and bad checks on three channels with k, n of (14, 20), (30, 40),
       (5, 7) and b = 7, and on two channels with (48, 64), (9, 12) and b = 200.
       ``CRC_FAIL`` 0.
     - pass
   * - ``fec_slow``
     - Lost plus suspect above n - k, lost alone within it (k = 6, n = 10). ``BLOCKS_SLOW``
       1, ``REBUILT`` 5, ``CANCEL`` 1.
     - pass
   * - ``fec_slow_correct``
     - Slow path with t = 2 and two suspects carrying a changed byte each. ``REBUILT`` 7,
       ``DECODE_FAIL`` 0.
     - pass
   * - ``fec_slow_fail``
     - Two suspects changed in the same column, beyond t. ``DECODE_FAIL`` 1, ``CRC_FAIL`` 5,
       ``REBUILT`` 0, and the packets come from the recovery server.
     - pass
   * - ``fec_slow_suspect_odd``
     - k = 10, n = 12, data 4 lost, R's data 6 and parity 11 suspects, two changed body
       bytes in data 6, so the slow path has one erasure and one check symbol (t = 0). The
       two body columns and the four CRC-32 columns fail. ``DECODE_FAIL`` 1, ``BLOCKS_SLOW``
       1, ``CRC_FAIL`` 2, ``REBUILT`` 0, ``IRQ_STATUS.DECODE_FAIL`` set, and data 4 and 6 come
       from the recovery server.
     - fails: ``DECODE_FAIL`` reads 0, and data 6 goes out on the hold lane with the two
       changed bytes
   * - ``fec_finished_order``
     - Block 1 is complete while block 0 (k = 10, n = 13, slow path) is still decoded, and
       R's copy of a block 1 data packet comes after block 0 finished. Mid-run reads check
       that order. ``DECODE_FAIL`` 0, ``REBUILT`` 4, ``IRQ_STATUS.DECODE_FAIL`` clear.
     - fails: the late copy takes a slot, which closes with ``DECODE_FAIL`` 1 and the
       interrupt

A reply that arrives after FEC filled its gap is the top-level case ``reply_after_fec``
(``doc/testbench.rst``), which passed in the same run.

Not covered yet
---------------

* ``fec_bind.py`` decodes with ``reedsolo``, which can take a column more than t errors
  away when the block has erasures (see `Reference model`_). A top-level case in which
  the slow path wrongly passes such a column, and ``reedsolo`` lands on the same codeword,
  is caught only by the ``DECODE_FAIL`` and ``CRC_FAIL`` reads of the case, not by the
  scoreboard.

* A changed suspect byte also changes that copy's trailer, because the receiver computes
  the CRC-32 of the bytes it got. Each changed suspect therefore costs one error in the
  trailer columns as well, which the slow-path cases take into account.
* In ``hfh_syn`` a datapath ``clear`` meets a frame only after its last beat (the header and
  check come late), never a frame still arriving, and ``quiesce`` of ``hfh_fix`` is not
  driven by its unit testbench.
* ``hfh_syn`` is not driven with truncated frames, VLAN or IP options, heartbeats, more
  than 16 suspects, a dropped suspect row or backpressure on ``sus_wr``.
* ``placement.py`` is a transaction-level model. Tests keep at least a few tens of cycles
  between events whose order decides an outcome, and no test depends on the order of two
  events a few cycles apart.
* A copy still adding when its block freezes leaves part of its words in the slot. The
  ``hfh_syn`` checker accepts any prefix of such a copy's words and then decodes every
  column from the words read back, which must give the true rows of every rebuilt
  position.
* The worst-case first-beat figure comes from the cases above. Three lines can complete
  at most three k-th positions in one cycle, and no search over timing was run.
