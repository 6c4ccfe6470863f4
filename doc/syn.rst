Syndrome unit (hfh_syn)
=======================

hfh_syn turns the radio blocks of the FEC-enabled channels into syndromes. It watches
the beat, header and frame-check streams of lines A, B and R, places every copy at its
block position, and adds each position to the 16 syndromes of all 1,478 columns of its
block exactly once, whichever line brought it. Four blocks can be in flight, one per
slot. When k positions of a block are in, the slot freezes and a fast-path job goes to
hfh_era and hfh_fix. A block that closes before that gets a slow-path job, or is given
up when too many positions are lost.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_syn``
     - Wiring, counter events.
   * - ``hfh_syn_ring`` (x3)
     - Staging ring of one line, packet records, header and frame-check pairing, record
       events, drops and release.
   * - ``hfh_syn_cursor``
     - The ring's cursor that feeds the engine, the admission plan, read port sharing and
       the write guard of a running add.
   * - ``hfh_syn_queues``
     - Header, frame-check and placement request queues of a ring, the packet serials and
       pairing conditions, and the beat counts of the header at the head.
   * - ``hfh_syn_place``
     - Header pick, per-channel tracker, last finished and refused blocks, slot
       allocation, decision stage.
   * - ``hfh_syn_candidate``
     - Candidate block and position of a header, slot lookup and the tracker update.
   * - ``hfh_syn_power``
     - The 16 locator powers of a placed copy.
   * - ``hfh_syn_known``
     - First and end sequence of every known data position of the live blocks, and the
       neighbour compare.
   * - ``hfh_syn_slots``
     - Slot table, timers, freeze and close, suspect row numbers, jobs, slot release
       and ``fec_busy``.
   * - ``hfh_syn_table``
     - Position states, skip marks and suspect rows of the four slots.
   * - ``hfh_syn_engine``
     - Line arbitration, realignment, length and CRC-32 trailer, 128 multipliers, the
       read-modify-write of the slot words, the slot RAMs and the read ports of hfh_fix
       and hfh_kes.
   * - ``hfh_syn_align``
     - Realignment of raw beats into column beats, shared by the engine and the copier.
   * - ``hfh_syn_sus``
     - Suspect copier from a ring into a hold-store row.

Staging rings
-------------

Each line has a ring of 384 raw beats (two radio frames of 1,536 bytes) in an
``hfh_ram_1r1w``. A line beat is written in the cycle it arrives and is never stalled,
and only a beat that would write over the first beat of the copy being added is
discarded (see below). Every packet gets one of eight records at its first beat. Headers and frame checks are
paired with the records in line order, and a header that comes before its packet's first
beat waits for it. A record stays until nothing needs its beats: a copy that is not added
leaves once its frame check is known, an added copy when its add is done and its check is
known, and a suspect copy when its row has been written.

A cursor whose next step reads a raw beat reads the ring in every cycle, whether or not
the engine takes the step, and the suspect copier reads in the other cycles. When the
engine leaves such a step waiting and the copier asks for the port, the port goes to the
copier in the next cycle and the step waits for that cycle, so a copy that waits at the
cursor never starves a suspect copy. The copier registers its grant and issues its next
step without waiting for it. A read that the engine took is dropped in the copier's
first stage and issued again in the next cycle.

The engine adds one column beat per cycle. A copy of R raw beats takes R + 1 steps, and
a data packet one more for its trailer (see Accumulation). Three lines at full rate bring
more than the engine takes, so it can fall behind and a ring can be overrun.

.. list-table:: Engine rate and ring depth
   :header-rows: 1

   * - Figure
     - Value
     - Source
   * - Sustained add rate
     - 0.989 raw beats per cycle with data copies of maximum size (185 raw beats in 187
       steps), 0.995 with parity copies (185 in 186)
     - Derived from the step counts
   * - Measured add rate, three lines adding at once
     - At least 0.975 raw beats per cycle: six copies of maximum size, 1,110 raw beats,
       from the first beat to the last ``syn_fix_skip`` bit in 1,138 cycles
     - ``make test``, ``syn_overrun`` and ``syn_overrun_mid`` (``FIGURE engine rate``)
   * - Ring depth
     - 384 raw beats, which is 885 cycles of input at the full line rate of 0.434 beats
       per cycle (10 Gb/s in 64-bit beats at 360 MHz)
     - Derived
   * - Ring depth with frames of maximum size back to back
     - 919 cycles on A and B (185 ring beats per 1,514-byte frame) and 933 cycles on R
       (185 per 1,536-byte frame), with 24 bytes of FCS, preamble and gap per frame
     - Derived
   * - Input of three lines
     - 1.30 raw beats per cycle at the full line rate, 1.25 with frames of maximum size
     - Derived
   * - Longest hold of an added copy
     - 370 of the 384 ring beats
     - ``make test``, ``syn_overrun`` (``FIGURE longest hold``)

A copy enters the syndromes whole or not at all. The engine begins an add only when the
copy can be finished before its line reaches its first beat (see Accumulation), and from
the first step to the last the line never writes over that beat. A beat that would do so
is discarded and the record of its packet is dropped. The admission is sized for line
rate, so the discard mainly guards against faster input.

A held record whose first beat is written over before its add begins is dropped whole,
and nothing of it enters the syndromes. The ring reports the drop to the slot table in
the cycle after the overwrite, or after the placement result if that comes later, one
drop per ring and cycle. The position returns to empty if its slot still accumulates, so
a later copy of the position on another line can be added. If none comes, the position
is lost when the block closes: it is erased by the job, it is rebuilt when it is a data
position not marked in ``syn_fix_skip``, and it counts against n - k at the close. A
drop that reaches a frozen or closed slot leaves the position adding, as for a copy
still adding at the freeze. A record written over after its last step keeps its add, and
its event resolves with its frame check as usual. A row that was being copied is
finished with zero beats and is not used. A packet that finds all eight records in use
gets none and is not placed.

The unit tests ``syn_overrun`` and ``syn_overrun_mid`` (``make test``, testbench in
``dv/unit/syn``) show that an overrun never adds a partial or overwritten copy. Three
blocks of n = 64 and k = 48 with copies of maximum size are sent on A, B and R, 16
copies back to back on each line (20, 12 and 12 in ``syn_overrun_mid``, where B and R
stop early so that the engine is left with A's copies alone). The tests check, for every
job:

* the 185 slot words equal exactly the syndromes of the positions that the job reports
  in, so a lost copy that left any word, whole or partial, fails the test, and so does a
  word that is no sum of the copies sent (overwritten data);
* every sent position that the job reports lost is a copy whose line had written 384
  beats past its first beat before the job;
* decoding every column with the job's erasures gives the true rows.

In the last run ``syn_overrun`` lost 8 copies, all while copies of other lines were in
flight, and ``syn_overrun_mid`` lost 5. One of these (channel 50, position 15
on A) was written over 173 cycles after the engine was left with no other copy, and it
left no word in the syndromes. The five drop tests under Verification show with a
placement model that the position of a lost copy then counts as not received: a later
copy on another line is added, and otherwise the position is erased or counts against
n - k.

Columns
-------

Column beat i of a copy holds columns 8i to 8i + 7 in bytes 0 to 7. Bytes at or past
the payload length, and bytes a truncated frame did not bring, are zero. A data packet
(A, B, and R data) has its 16-bit length and CRC-32 in columns 1,472 to 1,477 (beat
184), both big endian. The CRC-32 is IEEE 802.3 over the payload bytes as they entered.
A parity packet supplies all 185 column beats itself. Column beats between the payload
and beat 184 are zero and are not added, and payload bytes past column 1,471 are cut.

Positions
---------

Headers of the three lines are placed one per cycle, A before B before R within a cycle.
A header of a channel whose earlier header is still in the placement pipeline waits.
Only channels with ``csr_chan_fec`` set and headers of kind data, heartbeat, end of
session and parity are placed. R copies are placed by their FEC header. A and B copies
are placed in this order:

* at the tracker, when its sequence is known, s equals it, and k and n of its block have
  come from an R header. The tracker then moves to the next position, and after position
  k - 1 to position 0 of the next block;
* where s equals the end of a known data position p of a live block of the channel
  (position p + 1), or s + c equals the start of one (position p - 1).

A copy that equals the tracker's sequence moves it even when k and n are not known, and
then it only counts positions. An R header sets the tracker as follows:

* an R data header at position p + 1 of its block with sequence s + c, when the tracker
  is invalid or behind that point;
* an R parity header at position 0 of the next block with an unknown sequence, when the
  tracker is invalid or in an older block;
* an R header of the tracker's own block gives k and n when they were not known. If the
  tracker has already counted past k, it moves to the next block.

Blocks are compared modulo 256, a later block being 1 to 127 ahead. Every placed data
copy records its first sequence and end (s + c) at its position, and a parity header
records those of position 0, which it carries. The neighbour compare uses the low 32
bits of the sequences, which is exact because the positions of one block span less than
2^22 messages.

A placed copy is discarded when its block is the channel's last finished block or an
older one, or the block that found no slot. Otherwise it finds the slot of its block or
takes a free slot with k and n of its placement and b from ``FEC_B``. When no slot is
free, the block is refused and counted once (``SLOT_SHORTAGE``), and its later positions
are discarded too. An R copy whose k or n differ from its slot's, or any copy whose
position is not below n, is not placed.

Position states
---------------

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - empty
     - Nothing added.
   * - adding
     - A copy is being added, or was added and its frame check is open.
   * - in
     - Added, and the frame check was good.
   * - suspect
     - Added, and the frame check was bad. The copy stays in the syndromes.

Only an empty position of an accumulating slot starts adding, which makes every position
enter the syndromes once. An adding position returns to empty only through the drop of a
copy that wrote nothing (see Staging rings). A placed copy that is not added (position
not empty, or slot frozen or closed) still counts: when its frame check is good, the
position is marked in ``syn_fix_skip``, as is every position that becomes in.

A suspect takes the slot's next suspect row, up to 16, while the slot accumulates or
waits for its job. Its column beats 0 to 184 are copied from the ring to the hold store
as row ``{slot, index}``. A suspect with no row, or whose row the store dropped, is
never rebuilt.

Every slot has an epoch that changes when the slot is freed. A record keeps the epoch of
its placement, and its beats and events are dropped when the epoch no longer matches, so
a copy that waited in a ring never writes into the next block of its slot.

Accumulation
------------

The engine takes one column beat per cycle from the lines in turn. For position p it
adds byte j times alpha^((b+i)(n-1-p)) into syndrome i of column 8w + j of word w of the
slot. The 16 powers are computed once per copy, after its placement.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Pick a line, read the ring.
   * - 1
     - Register the ring word.
   * - 2
     - Realign and cut, update the line's CRC-32, form the trailer, read the slot word.
   * - 3
     - 128 multiplies, register the slot word.
   * - 4
     - XOR and write the slot word.

A copy of R raw beats takes R + 1 steps (the first only loads the realigner), plus one
for the trailer of a data packet. The engine serves first the copy with the fewest raw
beats still to arrive, and among equals it stays with the line it served last, so the
copy that completes a block has little left to add when its last beat comes. A beat is
not picked while another beat of the same slot word is in stages 1 or 2, so a read never
meets a write of the same word. A slot word that has not been written since the slot was
taken reads as zero, through one valid bit per word, so a freed slot is ready again at
once.

An add begins only when the new copy and every running add can still finish before their
lines reach their first beats. For each record the ring registers its room (the beats
its line can write before it reaches the record's first beat) and the steps left. With
L the steps of the new copy and W the steps left of the running adds whose raw beats are
all in, the new copy and every running add must have::

   room >= ceil(7/16 x (W + L + 4)) + 6

where 7/16 beat per cycle is just above line rate, 4 steps cover the pipeline to the done
report, and 6 beats cover the age of the plan, the spacing of line beats and rounding. A
running copy that is still arriving is left out of W, because the engine serves complete
copies first. The plan is two cycles old, so no add begins while a first step is in
stage 1 or 2. When every line with a record at its cursor has a room of at least 254
beats, enough for three adds of 187 steps, the add begins without the test and without
that wait, so the plan's age adds no latency while the rings are nearly empty. A record
that fails the test waits at the cursor, and is dropped whole if its line writes over its
first beat first.

Each slot is an ``hfh_ram_1r1w`` of 185 words of 1,024 bits, which maps to a row of 16
``fakeregfile_128x64`` macros for words 0 to 127 over a row of 16 ``fakeregfile_64x64``
for the other 57. The read and write ports
work in the same cycle, so one beat per cycle of read-modify-write is sustained. The
ports of an accumulating slot belong to the engine, and those of the other slots to
hfh_fix and hfh_kes, so hfh_fix reads a frozen slot at one word per cycle while the
others accumulate.

Freeze and close
----------------

The slot freezes in the cycle its k-th position comes in, and beats still adding to it
are dropped. If every data position is in, the block is complete (``BLOCKS_COMPLETE``)
and its slot is freed. Otherwise a fast-path job is sent (``BLOCKS_FAST``).

A copy still adding at the freeze keeps in the syndromes the words it wrote before the
freeze. Its position is an erasure, so every rebuilt value is unchanged, but the words
are not the syndromes of the complete positions alone. A testbench must either compare
only words that no adding copy reached, or solve the erasures and check the spare
syndromes.

An accumulating block closes when an R header of a later block of its channel was placed
``FEC_SETTLE`` cycles ago, or ``BLOCK_TIMEOUT`` cycles after it took its slot. With lost
= n - in - suspect, adding positions counted as lost:

* lost at most n - k: a slow-path job is sent (``BLOCKS_SLOW``);
* otherwise ``syn_fail_valid`` pulses with the channel and the slot is freed.

A job waits until every suspect row of its slot is stored or dropped, and goes out one
per cycle. A freed slot first reports its block as the channel's last finished block,
then returns its stored rows on ``sus_free_*`` one per cycle, and is free after 16
cycles. This keeps the slot busy until placement knows the block has finished.

Blocks of one channel can finish out of order, for example when a block completes while
an earlier block is still being rebuilt. The record of the last finished block therefore
only moves forward: a report of a block that is not later than the recorded one (modulo
256, as above) leaves it alone, so the later block's copies are still discarded.

``fix_slot_done`` frees a slot that has a job. ``arb_chan_clear_valid`` clears the
channel's tracker, last finished block and refusal, and frees its slots that have no job
yet. A slot of the channel that has a job is freed by ``fix_slot_done`` as usual, but
no longer becomes the last finished block. ``clear`` returns every ring, record,
tracker, slot and queue to reset in one cycle.

Job record
----------

The job is the ``HFH_JOB_*`` record of ``rtl/include/hfh_fec_defs.vh``, sent once per
slot with no ready.

* ``ERASE`` holds every position below n that is not in (fast), or every position below
  n that is neither in nor suspect (slow).
* ``SUSPECT`` holds the suspect positions.
* ``REBUILD`` holds the data positions that are empty, or suspect with a row in
  ``SUS_USED``, and not marked in ``syn_fix_skip``. Positions still adding are never in
  it.
* ``SUS_POS`` gives the position of each row taken, and ``SUS_USED`` marks the rows that
  the store kept and that were copied whole.

Latency
-------

The job of a fast-path block leaves at most 11 cycles after the last beat of its k-th
position reaches hfh_syn, when that beat's frame check comes with it and the engine is
free. That is the share the architecture gives to the last add and the freeze. The path
is the ring write, the step of the last raw beat, a step for the last column beat when
the payload ends in the last raw beat, the trailer step, engine stages 1 to 4, the record
event together with the freeze, the job selection and the job register. ``make test``
target ``syn_smoke`` measured 9 and 8 cycles for its two fast-path blocks.

The engine takes one beat per cycle, and three lines at line rate bring 1.3. When
copies on A, B and R complete blocks at the same moment, the last of them waits for the
beats of the others. ``make test`` target ``fix_smoke_fec_burst`` (three such blocks
and a fourth one packet later) gave 9, 10, 23 and 9 cycles.

A job also waits for its suspect rows, so a block whose last suspect row is still being
copied misses this figure by the rest of the copy (185 beats or more).

Ports
-----

Line buses are flat, A in the low bits, then B and R. Widths are in
``rtl/include/hfh_defs.vh`` and ``rtl/include/hfh_fec_defs.vh``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``, ``clear``
     - in
     - 1, 1, 1
     - Clock, asynchronous active-low reset, datapath clear.
   * - ``rx_beat_valid``, ``rx_beat_data``, ``rx_beat_first``, ``rx_beat_last``
     - in
     - 3, 3 x 64, 3, 3
     - Beat streams of A, B and R as in ``rx_beat_*``.
   * - ``rx_hdr_valid``, ``rx_hdr_kind``, ``rx_hdr_channel``, ``rx_hdr_seq``, ``rx_hdr_count``, ``rx_hdr_plen``, ``rx_hdr_poff``
     - in
     - 3, 3 x 3, 3 x 6, 3 x 64, 3 x 16, 3 x 11, 3 x 3
     - Header records of A, B and R.
   * - ``rx_hdr_fec``
     - in
     - 32
     - FEC field of the R header record.
   * - ``rx_fc_valid``, ``rx_fc_bad``
     - in
     - 3, 3
     - Frame checks of A, B and R, paired with packets in line order.
   * - ``csr_chan_fec``
     - in
     - 64
     - FEC enable per channel.
   * - ``csr_fec_b``, ``csr_fec_settle``, ``csr_block_timeout``
     - in
     - 8, 16, 24
     - ``FEC_B``, ``FEC_SETTLE``, ``BLOCK_TIMEOUT``.
   * - ``arb_chan_clear_valid``, ``arb_chan_clear_channel``
     - in
     - 1, 6
     - A channel reset completed.
   * - ``syn_job_valid``, ``syn_job_slot``, ``syn_job_data``
     - out
     - 1, 2, ``HFH_FEC_JOB_W``
     - Job of a frozen or closed block, a one-cycle pulse, once per slot until
       ``fix_slot_done`` for it.
   * - ``syn_fix_skip``
     - out
     - 4 x 64
     - Slot s position p at ``[s*64 + p]``: a placed copy of the position passed its
       frame check. Cleared when the slot is taken.
   * - ``syn_fail_valid``, ``syn_fail_channel``
     - out
     - 1, 6
     - A block closed with more than n - k positions lost. Its packets need
       retransmission.
   * - ``fix_slot_done_valid``, ``fix_slot_done_slot``
     - in
     - 1, 2
     - The slot's job is finished. The slot and its rows are freed.
   * - ``fix_syn_rd_valid``, ``fix_syn_rd_slot``, ``fix_syn_rd_word``
     - in
     - 1, 2, 8
     - Read of a slot word by hfh_fix. No ready.
   * - ``syn_fix_rd_data``
     - out
     - 1,024
     - Word read by hfh_fix, 2 cycles after the read (``HFH_FEC_SYN_RD_LAT``), from a
       register. Column j in ``[128j +: 128]``, syndrome i in ``[128j + 8i +: 8]``.
   * - ``kes_syn_rd_valid``, ``kes_syn_rd_slot``, ``kes_syn_rd_word``
     - in
     - 1, 2, 8
     - Read of a slot word by hfh_kes. No ready.
   * - ``syn_kes_rd_data``
     - out
     - 1,024
     - Word read by hfh_kes, 2 cycles after the read, from a register.
   * - ``kes_syn_wr_valid``, ``kes_syn_wr_slot``, ``kes_syn_wr_word``, ``kes_syn_wr_data``
     - in
     - 1, 2, 8, 1,024
     - Write of a slot word by hfh_kes. No ready.
   * - ``sus_wr_valid``, ``sus_wr_ready``, ``sus_wr_row``, ``sus_wr_data``, ``sus_wr_last``
     - out, in, out, out, out
     - 1, 1, 6, 64, 1
     - Suspect row beats 0 to 184 in order, column 8i in bits 7:0 of beat i.
   * - ``sus_done_valid``, ``sus_done_row``, ``sus_done_ok``
     - in
     - 1, 6, 1
     - A row is stored (``ok`` 1) or dropped.
   * - ``sus_free_valid``, ``sus_free_row``
     - out
     - 1, 6
     - Return a stored row.
   * - ``fec_busy``
     - out
     - 64
     - The channel has a block in a slot.
   * - ``syn_event``
     - out
     - ``HFH_FX_EV_N`` x 3
     - ``SLOT_SHORTAGE``, ``BLOCKS_COMPLETE``, ``BLOCKS_FAST``, ``BLOCKS_SLOW``. Other
       fields are zero.

Rules for the users of the slot ports:

* hfh_fix and hfh_kes read and write only slots whose job has been sent and whose
  ``fix_slot_done`` has not come.
* hfh_fix and hfh_kes never use the same slot in one cycle, and hfh_kes never reads and
  writes one word in one cycle.

Assertions
----------

``hfh_syn_chk`` is bound to hfh_syn. The invariant that every position enters the
syndromes exactly once is checked in three parts: a position starts adding only when it
is empty in an accumulating slot, every column beat written to a slot belongs to a
position in state adding whose adding line is the beat's line, and a copy whose add wrote
a word of its slot is never reported as not received while the slot accumulates
(``a_whole_copy``). A drop must reach an accumulating slot only at a position that its
line adds and has not written (``a_drop_unwritten``), the position must be empty in the
next cycle (``a_drop_empty``), and a dropped record must report its drop within 8 cycles
(``a_drop_prompt``). It also checks that no
header, frame check or copy request is lost to a full queue, that a slot is taken only
when free, that a slot gets one job until ``fix_slot_done``, the rules for the slot
ports above, and the ``sus_wr`` handshake.

Verification
------------

The designer smoke tests are in ``dv/unit/syn_smoke`` and run with ``make test``. They
were written with the RTL and do not replace the unit testbench of the FEC units. The
syndromes they expect come from the column bytes in Python, independently of the RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``syn_smoke``
     - Three blocks of k = 4, n = 6, b = 1: a fast path where A's copy is placed from its
       neighbour, a fast path with a suspect R copy and its row, and a slow path closed by
       R moving on. Job records, all 185 words of each job, both rows, the counter events
       and the freeze latency are compared.
   * - ``syn_finish_order``
     - Block 8 of the same channel completes while the fast-path job of block 7 is held
       open, so block 8 is reported finished first. A parity copy of block 8 that comes
       after block 7's report must take no slot, and the R header of block 9 must then
       close nothing (no failure, one fast and one complete block). With a record that
       took every report, the copy took a slot that failed.
   * - ``syn_stress_1`` to ``syn_stress_6``
     - Three FEC channels and one plain channel on A, B and R with random k, n, loss,
       skew between the lines and bad frame checks whose copies carry corrupted bytes,
       blocks numbered across 255 to 0. Test 3 has more blocks, test 4 sends a beat every
       cycle on every line (ring overruns), test 5 has a datapath clear and test 6 a
       reset in mid-traffic. ``check_stress.py`` solves every job's erasures from its
       syndromes, checks that the spare syndromes agree, and that every position in
       ``REBUILD`` comes out as its true row.
   * - ``syn_macro_smoke``, ``syn_macro_stress``
     - ``syn_smoke`` and a burst case of ``syn_stress`` with ``HFH_ASAP7_MACROS``, on the
       macro models of ``dv/common_models``.

All ten pass (``make test``), and so do the tests of the FEC unit testbench in
``dv/unit/syn``. The burst cases overrun the rings (4 to 26 times in a run) and pass.

Five tests of the unit testbench check that a copy the engine drops counts as not
received. Three lines send bursts of large copies that overrun the rings, then copies
come one at a time. Which copies were dropped cannot be known in advance, so
``syn_check.py`` reads them from the jobs. A copy may be taken as dropped only if its line
wrote over its first beat, or one of its beats would have written over the first beat of
an older copy, while an engine of 0.95 steps per cycle would still owe more than 64 steps.
The placement model of ``dv/fec`` is then run with those copies placed but not added, and
the job records, slot words, suspect rows, counter events and failures must equal its
results. A dropped copy with a good frame check marks ``syn_fix_skip`` as any placed copy
does, and one with a bad check leaves an empty position that is rebuilt.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``syn_overrun_refill``
     - Blocks of n = 64, k = 48 on A, B and R, 16 burst copies per line. Every burst
       position is sent again later on another line. Bad frame checks on every third burst
       copy, and on the refill of the copy after it, so an added refill shows its burst copy
       was dropped.
   * - ``syn_overrun_erasure``
     - The same bursts with no copy sent again. One block freezes with its dropped positions
       erased, one stays below k through bad parity and gets a slow-path job, and one fails
       when any of its copies is dropped.
   * - ``syn_overrun_random_1`` to ``syn_overrun_random_3``
     - Four blocks in the four slots with random n, k, sizes, bursts, bad checks, refills,
       positions never sent and parity, on three seeds.

All five pass. Each run drops 3 to 5 copies of blocks that get a job, and
``syn_overrun_erasure`` also fails one block. In ``syn_overrun_refill``, refills of both
frame-check kinds come in. On an RTL that kept a dropped copy's position adding
until the job, these tests failed: a copy of the position that came later on another line
was not added (``syn_overrun_refill``, ``syn_overrun_random_1`` and
``syn_overrun_random_2``), and a dropped copy with a bad frame check was left out of
``REBUILD`` (``syn_overrun_erasure`` and ``syn_overrun_random_2``). The recovery line is
not an input of hfh_syn, so these tests send no copy on it. No test sends a copy of a
position while an earlier copy of it is still held in a ring.

Yosys elaboration of hfh_syn alone (``scripts/elab.sh`` on a list of the common blocks
and the hfh_syn files, and ``proc``, ``flatten`` and ``check``) finds no latch, loop,
undriven or multiply driven net. ``make unit-timing UNIT=hfh_syn`` synthesizes the unit
alone (258,632 cells, 37,888 um^2) and gives a worst setup slack of +1,090.2 ps at the
slow corner before placement (see Timing structure). On a shared host its synthesis took
601 s and its timing 357 s in the last run, and up to 1,491 s and 1,318 s under heavier
load.

Timing structure
----------------

* The position states, ``syn_fix_skip`` and the suspect rows of the slot table are
  written through one-hot enables. The slot, position and row of each source (the add,
  three line events, a take, a row report) are decoded once, and every entry ANDs its
  own bits, so no entry sits behind a priority chain of index compares.
* The tracker's end sequence s + c is added in two halves. Stage 2 holds the low 32
  bits and the carry, which the neighbour compare needs, and the high half is added on
  the way into stage 3, so no stage holds a 64-bit add.
* The ring compares the engine's and the copier's read addresses with the write pointer
  before selecting between them, which keeps the compare off the path from the cursor to
  the read enable.
* The ring reads for its cursor's read step before the engine picks a line, and gives the
  port to the copier from a registered lend bit, so the engine's pick drives neither the
  ring's read port nor the copier's grant. The copier registers the grant and repeats a
  read the engine took, so its step register does not wait for the grant.
* The engine compares the raw beats still to arrive of each pair of lines in parallel
  instead of through a running minimum.
* With these, the worst path of ``make unit-timing UNIT=hfh_syn`` (+1,090.2 ps) runs from
  the cursor of R's ring through the engine's line pick to the step register of B's
  cursor, and the next endpoints are the engine's stage-1 locator powers (+1,092.9 ps).

Limits
------

* The neighbour compare uses 32 sequence bits and no session. A copy of a previous
  session whose sequence meets a known position can be placed. Its block then fails the
  CRC-32 check in hfh_fix and goes to retransmission.
* A and B copies are placed at the tracker only after an R header of their block has
  given k and n. While A and B lead R into a new block, the positions R then loses are
  lost unless a neighbour places them.
* Only 16 suspects of a slot get rows.
* The recovery line is not watched, so a retransmitted copy never enters the syndromes.
* With three lines adding at line rate the engine falls behind (see Staging rings), and a
  ring can be overrun, which costs the positions whose records are dropped.
* A copy that is placed while an earlier copy of its position still adds is not added,
  and it stays not added if the earlier copy is dropped afterwards. The position is then
  lost unless a third copy comes after the drop.
* The admission leaves out running copies that are still arriving. A copy that the engine
  starves while it arrives can run short of room after its end, and its line then
  discards the beats of the next packet instead.
