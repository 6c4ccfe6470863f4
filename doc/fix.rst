Correction datapath (hfh_fix)
=============================

hfh_fix turns the syndromes of a frozen or decoded block into rebuilt packets. It
reads one 1,024-bit syndrome word (8 columns) of a slot per cycle and forms 8 dot
products of 16 terms with 128 GF(2^8) multipliers, which gives the bytes of one
position for 8 columns. A packet therefore takes 185 cycles to rebuild. Each rebuilt
word goes into the slot's rebuild buffer with the CRC-32 state before it. Once the
trailer word is in, the packet's length and CRC-32 are checked, and a packet that
passes is offered to the arbiter as a header and streamed to the fix lane and the hold
store at one beat per cycle. A packet that fails is reported to hfh_gap and never
released.

The 16 products of a column and their XOR tree fill one stage. The suspect byte and the
slow-path pair value are registered beside the sum and added to it after the register,
so ``fix_out_data`` is the XOR of two registers.

The rebuild of position p in column j is:

* fast path, empty position: e_j = sum over i of w_{p,i} S_{j,i}, with the weights from
  hfh_era;
* fast path, suspect position: the stored byte from the hold store XOR e_j;
* slow path, lost position of rank r among the lost positions: byte r of the column as
  hfh_kes rewrote it (we feed the dot product a unit weight vector);
* slow path, suspect position: the stored byte XOR the value of the column's
  (position, value) pair for p, or the stored byte when the column has no pair for p.

Positions
---------

The job record from hfh_syn names the data positions to rebuild (``REBUILD``). hfh_syn
leaves out parity positions, positions still adding at the freeze and positions whose
copy on a line has passed its frame check. While the job runs, ``syn_fix_skip`` marks
positions of a slot whose line copy passed its check later. hfh_fix reads it when it
starts a position and skips a marked one. A rebuilt copy that still loses the race is
dropped by the arbiter as a duplicate.

A slot works through its ``REBUILD`` positions lowest first. A fast-path position
starts once its weights have arrived. A slow-path slot starts after ``kes_fix_done``.

Scheduling
----------

One word is read per cycle, for one slot. Every slot has its own word index, current
position, CRC-32 state and two rebuild buffers, so the datapath can leave a slot after
any word and come back to it later without losing anything.

* A slot whose job has not yet produced a word takes the datapath as soon as its first
  position starts, interrupting the slot in progress after its current word. This keeps
  the first rebuilt word of every block within its budget while another block is being
  rebuilt.
* Otherwise the slot in progress keeps the datapath until its packet is complete, and
  then the oldest ready slot (by job arrival) goes next.
* A slot is ready when it has a position to rebuild, its weights or its decode are in,
  a rebuild buffer is free and, for a suspect position, the next suspect word has been
  read.

The suspect words of the current position are read ahead through a response queue of
four words of 32 columns. When the datapath switches slots, responses still due for the
old slot are discarded and the old slot reads them again when it resumes.

Each slot also has a generation bit that toggles when it starts a position, and the
read-ahead flushes when the bit it was started with differs from its slot's. This
compare never decides a flush on its own, because a slot's position valid is low for at
least one cycle between two positions and the read-ahead flushes in that cycle. We keep
the bit as a second guard. Mutant M42 holds the bit on a start from the weight store and
is equivalent at the ports:

* ``dv/mutants/eqy/fix_sched.eqy`` proves hfh_fix_sched and its mutant equivalent with
  eqy from reset. The flush partition gets the gold logic of the position valid bits and
  of the start terms, so that a start can toggle the bit only while the slot has no
  position, and it is proved with PDR.
* ``dv/mutants/eqy/fix_gen.sby`` proves with PDR, on the design and on the mutant, that
  the compare never decides a flush.

Check and release
-----------------

The buffer keeps, per word, the CRC-32 state before the word and the 8 rebuilt bytes.
The trailer word (columns 1,472 to 1,477) gives the length L (big endian) and the
stored CRC-32. A packet passes when all of these hold:

* L is from 1 to 1,472;
* every rebuilt byte from L to 1,471 is zero;
* the CRC-32 (IEEE 802.3) of bytes 0 to L - 1 equals the stored value;
* on the slow path, no failed column lies below L or in the trailer;
* on the slow path with n - k - e = 0, the position is not a suspect.

The last rule is needed because hfh_kes passes every column as received when the erasures
take all the parity, and a suspect's trailer was computed from its own bytes, so its
CRC-32 passes whatever they are. hfh_fix_rel keeps the suspect mask of such a job per
slot, taken from the job record (n - k against the number of erased positions), and a
suspect still takes its turn in the datapath before it fails.

Checked packets are released one at a time, in the order their rebuilds completed.
hfh_fix reads the first 64 bytes from the buffer and extracts session, sequence and
count with ``hfh_rx_fields`` at the channel's profile. The profile index and then the
profile are looked up in the first two read cycles, one table per cycle. The kind
follows the receivers: end of session when the profile enables it and the count matches,
heartbeat for a zero count, data otherwise, and drop when L is below the profile's
first-message offset. The header is offered on ``fix_hdr_*`` and the ceil(L / 8) beats
on ``fix_beat_*``, both at once. The next packet starts after the header has been taken
and the last beat sent.

Every packet that fails, whatever the reason, raises ``CRC_FAIL`` and pulses
``fec_fail_valid`` with its channel. ``DECODE_FAIL`` counts blocks: a slow-path block
with at least one failed column counts once when ``kes_fix_done`` arrives, and a block
that hfh_syn reports on ``syn_fail`` counts once when the report arrives. When every position of a job
has been released, failed or skipped, and ``era_fix_done`` or ``kes_fix_done`` has
arrived, hfh_fix pulses ``fix_slot_done``.

Latency and rate
----------------

The first rebuilt word of a fast-path block leaves the correction datapath
(``fix_out_valid``) 3 cycles after the first weights of the block arrive from hfh_era,
whether hfh_fix is idle or busy with another block. Weights for the lowest remaining
position of a waiting slot start it in the cycle they arrive, and for a block that has
not produced a word yet the syndrome read of its word 0 is issued in that same cycle,
ahead of the slot in progress. The parts are: syndrome read 2 (``HFH_FEC_SYN_RD_LAT``),
dot product and output register 1. A position that starts from the weight store instead
(a later position, or one whose weights came while its slot was busy) takes 3 more
cycles. When the first position is a suspect, it starts from the store and the first
suspect word must come back from the hold store as well, which gives 12 cycles when the
store answers in 3. How these cycles fit the block's 64-cycle budget is in
``doc/fec.rst``.

To keep the syndrome read address short, the read of word 0 is claimed whenever weights
arrive for a live slot that has issued no word and has no position in progress, before
the start conditions are known. If the start does not happen (the position is not the
lowest remaining one, it is a suspect, or it is marked in ``syn_fix_skip``), the read is
dropped and the slot in progress loses that cycle. Every other read address comes from
registers.

.. list-table:: First rebuilt word after the first weights, measured by ``make test``
   :header-rows: 1

   * - Tests
     - First position
     - Cycles
   * - ``fix_smoke_basic``, ``fix_smoke_busy``, ``fix_fast_four``, ``fix_preempt``
     - empty, hfh_fix idle or busy with another block
     - 3
   * - ``fix_fast``
     - suspect, store answers in 3 cycles
     - 12
   * - ``fix_fast_four``, ``fix_random``
     - suspect, store with random ready
     - 12 to 15

Later words of the same packet follow one per cycle while the slot keeps the datapath.
A suspect position needs one suspect word every 4 cycles, which the hold store gives
only from the share of its port left by the lines and the release reader, so a suspect
position can be rebuilt more slowly than 8 bytes a cycle when the store is busy.

A release reads one buffer word for the CRC-32 check and eight for the field window,
which are also the first eight beats, so a packet of b beats holds the buffer read port
for b + 1 cycles plus about 5 cycles of check pipeline. A block whose packets are all of
maximum length is therefore released a few percent slower than it is rebuilt, and the
datapath then waits for a free buffer of that slot.

Special cases
-------------

* ``quiesce``: the packet being released finishes (header and every beat), and no other
  is started. ``fix_idle`` is high when no packet is partly released.
* ``arb_chan_clear_valid``: every job of that channel is abandoned. Its queued packets
  are dropped without a failure report and the packet being released finishes. A slow
  job whose decode has not finished is reported to hfh_kes on ``fix_kes_abandon``.
  ``fix_slot_done`` follows once no word or suspect read of the slot is in flight and
  ``era_fix_done`` or ``kes_fix_done`` has arrived, so that no late write reaches a
  reused slot.
* Failure reports of the check, of a position that never got weights and of hfh_syn
  (``syn_fail``, a block with too many lost positions) can meet. They are kept as one
  pending bit per channel and sent one per cycle, lowest channel first. Two reports of
  one channel that are pending together come out as one pulse, while the counter events
  stay exact.
* ``clear``: every slot, buffer and queue returns to reset in one cycle.

Ports
-----

Widths come from ``rtl/include/hfh_defs.vh`` and ``rtl/include/hfh_fec_defs.vh``. Every
event is a one-cycle pulse. A port with a ready transfers when valid and ready are both
high.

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
   * - ``quiesce``
     - in
     - 1
     - Datapath reset requested: start no new release.
   * - ``csr_chan_prof``
     - in
     - 64 x 3
     - Profile index per channel.
   * - ``csr_prof``
     - in
     - 8 x ``HFH_PROF_W``
     - Packed profiles.
   * - ``csr_time``
     - in
     - 64
     - Time counter.
   * - ``arb_chan_clear_valid``, ``arb_chan_clear_channel``
     - in
     - 1, 6
     - A channel reset completed. The slot holding that channel's block is abandoned.
   * - ``syn_job_valid``, ``syn_job_slot``, ``syn_job_data``
     - in
     - 1, 2, ``HFH_FEC_JOB_W``
     - Job record of a frozen (fast) or closed (slow) block, one per slot until
       ``fix_slot_done`` for it. Layout in the next table.
   * - ``syn_fix_skip``
     - in
     - 4 x 64
     - Slot s position p at ``[s*64 + p]``: a line copy of the position passed its check.
   * - ``fix_slot_done_valid``, ``fix_slot_done_slot``
     - out
     - 1, 2
     - The job of the slot is finished (rebuilt, failed or abandoned). hfh_syn frees the
       slot and its suspect rows.
   * - ``fix_syn_rd_valid``, ``fix_syn_rd_slot``, ``fix_syn_rd_word``
     - out
     - 1, 2, 8
     - Read syndrome word w (columns 8w to 8w + 7) of a slot. No ready.
   * - ``syn_fix_rd_data``
     - in
     - 1,024
     - Read data, ``HFH_FEC_SYN_RD_LAT`` cycles after the read, from a register.
       Column j in ``[128j +: 128]``, syndrome i of it in ``[128j + 8i +: 8]``.
   * - ``era_fix_wgt_valid``, ``era_fix_wgt_slot``, ``era_fix_wgt_pos``, ``era_fix_wgt_data``
     - in
     - 1, 2, 6, 128
     - The 16 weights of one erased data position, w_i in ``[8i +: 8]``. Positions of a
       slot come lowest first, at most one per cycle, no ready.
   * - ``era_fix_done_valid``, ``era_fix_done_slot``
     - in
     - 1, 2
     - Every weight of the slot's fast-path job has been sent. Exactly one per fast job. A
       position of ``REBUILD`` that has no weights by then is failed.
   * - ``kes_fix_fail_valid``, ``kes_fix_fail_slot``, ``kes_fix_fail_column``
     - in
     - 1, 2, 11
     - A column of a slow-path slot failed to decode. At most one per cycle.
   * - ``kes_fix_done_valid``, ``kes_fix_done_slot``
     - in
     - 1, 2
     - Every column of the slot is rewritten and every failure reported. Exactly one per
       slow job, also after an abandon.
   * - ``fix_kes_abandon_valid``, ``fix_kes_abandon_slot``
     - out
     - 1, 2
     - A slow job was abandoned before ``kes_fix_done``. One pulse per slot, from a flop.
   * - ``syn_fail_valid``, ``syn_fail_channel``
     - in
     - 1, 6
     - A block of the channel closed with more than n - k lost. Merged into ``fec_fail``.
   * - ``sus_rd_valid``, ``sus_rd_ready``, ``sus_rd_row``, ``sus_rd_word``
     - out, in, out, out
     - 1, 1, 6, 6
     - Read word w (columns 32w to 32w + 31) of suspect row ``{slot, index}``.
   * - ``sus_rsp_valid``, ``sus_rsp_data``
     - in
     - 1, 256
     - Suspect read data in request order, column 32w in bits 7:0.
   * - ``fix_hdr_valid``, ``fix_hdr_ready``
     - out, in
     - 1, 1
     - Header of a checked rebuilt packet for the arbiter.
   * - ``fix_hdr_kind``, ``fix_hdr_channel``, ``fix_hdr_session``, ``fix_hdr_seq``, ``fix_hdr_count``, ``fix_hdr_plen``, ``fix_hdr_time``
     - out
     - 3, 6, 80, 64, 16, 11, 64
     - As ``rx_hdr_*``. The time is ``csr_time`` in the cycle the packet passed its check.
   * - ``fix_beat_valid``, ``fix_beat_ready``, ``fix_beat_data``, ``fix_beat_keep``, ``fix_beat_first``, ``fix_beat_last``
     - out, in, out, out, out, out
     - 1, 1, 64, 8, 1, 1
     - Payload beats from byte 0 (``poff`` 0). The last beat keeps the low L mod 8 (or 8)
       bytes.
   * - ``fec_fail_valid``, ``fec_fail_channel``
     - out
     - 1, 6
     - A rebuilt packet of the channel failed its check, or hfh_syn reported a failed
       block.
   * - ``fix_event``
     - out
     - ``HFH_FX_EV_N`` x 3
     - ``REBUILT`` (header taken), ``CRC_FAIL`` (a rebuilt packet not released, including
       a position that never got weights), ``DECODE_FAIL`` (a slow-path block with a failed
       column, or a ``syn_fail`` block). Other fields are zero.
   * - ``fix_idle``
     - out
     - 1
     - No rebuilt packet is partly released.
   * - ``fix_out_valid``, ``fix_out_slot``, ``fix_out_pos``, ``fix_out_word``, ``fix_out_data``
     - out
     - 1, 2, 6, 8, 64
     - A rebuilt word leaves the correction datapath, before the check. For testbenches and
       the latency measurement.

Job record
----------

``syn_job_data`` fields, named ``HFH_JOB_*`` in ``rtl/include/hfh_fec_defs.vh``:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``CHANNEL``
     - 5:0
     - Channel of the block.
   * - ``BLOCK``
     - 13:6
     - Block number.
   * - ``N``, ``K``
     - 20:14, 27:21
     - Code length and data positions.
   * - ``B``
     - 35:28
     - First consecutive root, from ``FEC_B``.
   * - ``SLOW``
     - 36
     - 0 fast path, 1 slow path.
   * - ``ERASE``
     - 100:37
     - Positions erased: every position not in (fast), the lost positions (slow).
   * - ``SUSPECT``
     - 164:101
     - Suspect positions.
   * - ``REBUILD``
     - 228:165
     - Data positions hfh_fix rebuilds.
   * - ``SUS_POS``
     - 324:229
     - Position held in suspect row ``{slot, i}`` at ``[6i +: 6]``, i from 0 to 15.
   * - ``SUS_USED``
     - 340:325
     - Row i holds a stored copy. A suspect whose row was dropped because the hold store
       was full must be left out of ``REBUILD``, because its received bytes are gone.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Wrapper
   * - Rebuild buffers, 4 slots x 2 buffers x 185 words of {CRC-32 state, 8 bytes}
     - 2,048 x 96
     - ``hfh_ram_1r1w``
   * - Weights, 4 slots x 64 positions x 16 weights
     - 256 x 128
     - ``hfh_ram_1r1w``

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_fix``
     - Instances, rebuild buffer RAM and the queue of packets waiting for release.
   * - ``hfh_fix_sched``
     - Jobs, position starts, weight bypass, the current slot and word issue.
   * - ``hfh_fix_load``
     - Weight store and the load stage of a started position (rank and suspect row).
   * - ``hfh_fix_flight``
     - Issued words from the syndrome read to the buffer write, and the slots in flight.
   * - ``hfh_fix_ahead``
     - Suspect read-ahead for the current slot and its response queue.
   * - ``hfh_fix_count``
     - Set bits of a position mask, as a tree of adders (erasure count and rank).
   * - ``hfh_fix_dot``
     - 128 multipliers, the XOR trees, suspect bytes and slow-path pairs, output register.
   * - ``hfh_fix_fill``
     - Buffer writes, running CRC-32 per slot, trailer of each packet.
   * - ``hfh_fix_rel``
     - Check reads, suspects left unchecked per slot, field extraction, header and beat
       release, failure reports and events.

Assertions
----------

``dv/checkers/hfh_fix_chk.sv`` is bound to every ``hfh_fix``. It holds the header, beat
and suspect-read handshakes stable until taken, allows syndrome reads only of live
slots, bounds the suspect read-ahead, and checks slot done and buffer frees. For the
rule that nothing rebuilt is released without a passing CRC-32, it runs its own CRC-32
over the released beats and compares it, at the last beat, with the CRC-32 and length
in the packet's trailer.

Smoke tests
-----------

``dv/unit/fix_smoke`` holds designer smoke tests, not the unit testbench.

* ``fix_smoke_basic``, ``fix_smoke_busy``, ``fix_smoke_reset`` and ``fix_smoke_quiesce``
  drive hfh_fix alone.
  Models of hfh_syn, hfh_era, hfh_kes and the hold store feed it from vectors that
  ``gen.py`` computes with reedsolo and its own GF(2^8) arithmetic, and the sink compares
  every released packet with the original. They cover empty and suspect positions, a
  skipped position, a newer block interrupting a rebuild, a wrong weight (caught by the
  length check), a stored suspect row that changed in one payload byte (caught only by
  the CRC-32 check), a slow-path block with pairs and a failed column, four blocks in
  turn, channel resets during a fast rebuild and before a slow decode finishes, and a
  datapath reset requested while a packet is being released (``fix_smoke_quiesce``).
* ``fix_smoke_fec_spread``, ``fix_smoke_fec_burst`` and ``fix_smoke_fec_burst5`` drive
  hfh_fec with its real units from radio blocks on the lines (``gen_fec.py``) and
  measure the first rebuilt word of every block against the 64-cycle target
  (``doc/fec.rst``).
