Key-equation solver (hfh_kes)
=============================

hfh_kes decodes the columns of a slow-path block. The block's lost positions are
erasures with a known locator from hfh_era, and its suspect positions are kept as
received values that may be wrong. Every column is decoded on its own: hfh_kes reads its
16 syndromes from the slot in hfh_syn, solves the key equation for the errors, finds
their positions with a Chien search, computes every erasure and error value with
Forney's formula and writes the results back over the column's syndromes. hfh_fix then
assembles the rebuilt packets from the rewritten words.

Four lanes work in lockstep. Lane l takes columns 2l and 2l + 1 of each 8-column slot
word, so one word is read, decoded and written per step.

Algorithm
---------

We follow the errors-and-erasures decoder of Mateer, "Efficient algorithms for
decoding Reed-Solomon codes with erasures" (Algorithm 5, with the inverse-free solver of
Algorithm 4 and its optional Omega code). The erasure locator stays apart from the error
locator. Position p has X_p = alpha^(n-1-p) and y_p = X_p^-1, as in ``doc/era.rst``.
For a column with syndromes S_0 to S_15 of a block with n, k, b and e erased positions:

#. N = n - k - e is the number of syndromes left after the erasures, and
   t = floor(N / 2). Syndromes S_i with i >= n - k are taken as zero.
#. H(x) = Lambda2(x) S(x) mod x^(n-k).
#. N iterations of the inverse-free solver on H. We run it in the Berlekamp-Massey
   orientation, which the reference shows gives the same polynomials as its Euclidean
   form, reversed, and which shifts by x once per iteration instead of moving
   pointers. Starting from Lambda = B = 1, Omega_Lambda = Omega_B = H, L = 0 and
   gamma = 1, iteration r (0 to N - 1) does:

   * D = sum over j of Lambda_j H_(e+r-j), for j from 0 to 8 and e + r - j >= 0;
   * Lambda <- gamma Lambda + D x B and Omega_Lambda <- gamma Omega_Lambda + D x Omega_B
     (mod x^(n-k));
   * if D is not zero and 2L <= r: B <- old Lambda, Omega_B <- old Omega_Lambda,
     L <- r + 1 - L, gamma <- D;
   * otherwise B <- x B and Omega_B <- x Omega_B (mod x^(n-k)).

   The result is Lambda1 = Lambda and Omega = Omega_Lambda = Lambda1 H mod x^(n-k), both
   scaled by the same non-zero constant, which cancels in Forney's formula. Lambda is
   kept to degree 8, which loses nothing when L <= t.
#. Chien search over positions 0 to n - 1. A root is a position with
   Lambda1(y_p) = 0.
#. Forney with general b, using the odd parts odd1_p = y Lambda1'(y) and
   odd2_p = y Lambda2'(y) at y = y_p:

   * error at a root p that is not erased: E_p = y_p^b Omega(y_p) / (odd1_p Lambda2(y_p));
   * erased position p: E_p = y_p^b Omega(y_p) / (Lambda1(y_p) odd2_p).

The column fails when any of these holds:

* 2L > N;
* the number of roots among positions 0 to n - 1 differs from L;
* a root lies on an erased position.

A column that does not fail is rewritten as its e erasure values in increasing position
order, then its L error pairs (``HFH_FEC_PAIR_FLAG`` OR position, E_p) in increasing
position order, then zero bytes. An erasure value is the byte itself, because a lost
position added nothing to the syndromes. An error value is the magnitude, so the
corrected byte is the received byte XOR E_p. A failed column is rewritten as 16 zero
bytes and reported on ``kes_fix_fail_*``.

The reference states the algorithm for n - k = 2t + e and runs 2t iterations. We run
one iteration per syndrome left after the erasures, so with N odd the last syndrome is
used as well. After N iterations the coefficients of Lambda1 H from degree e + L to
n - k - 1 are zero, so Omega has degree below e + L. When the column passes, Lambda1
Lambda2 has e + L distinct roots on the block's positions, and the values from Forney's
formula form the error pattern whose syndromes are S_0 to S_(n-k-1). The corrected
column is therefore a codeword, and it is the only codeword that differs from the
received column in at most t positions that are not erased. Conversely, a column with at
most t errors outside the erasures passes with exactly those errors. So a column fails
exactly when no such codeword exists, for every N:

* N = 0 (e = n - k): every column passes, because the erasures take all the parity and
  any received column has exactly one completion;
* N = 1 (t = 0): one iteration, which fails the column (L = 1) whenever H_(n-k-1), the
  one check that the erasures leave, is not zero;
* N odd: the N-th iteration can raise L to (N + 1) / 2 and fail the column.

A suspect's own trailer was computed by its receiver from the corrupted payload, so the
CRC check in hfh_fix cannot find errors in a suspect, and only this check fails them.
With N = 0 nothing checks a suspect, so hfh_fix never releases the suspects of such a
block. The erasure values are still written, because the lost packets rebuilt from them
have a CRC-32 that checks them.

Forney factors
--------------

The factors y_p^b / Lambda2(y_p) (positions that are not erased) and y_p^b / odd2_p
(erased positions) are the same for every column, so they are computed once per block,
before the first word is read. One position per cycle is evaluated from n - 1 down to
0, with the terms Lambda2_d y^d stepped by constant multipliers and y^b stepped by
alpha^-b. This takes n + 3 cycles and fills a 64-entry factor table that the four
lanes share.

Steps
-----

A block runs as 189 steps through five stages, so up to five words are in flight:

.. list-table::
   :header-rows: 1

   * - Stage
     - Word in step s
     - Work
     - Cycles
   * - Read
     - s
     - Read the word from hfh_syn
     - 1 + ``HFH_FEC_SYN_RD_LAT``, so 3
   * - Product
     - s - 1
     - H for the lane's two columns, one after the other, by Horner's rule over
       Lambda2_e down to Lambda2_0 with 16 multipliers
     - 2(e + 1)
   * - Solver
     - s - 2
     - N iterations of two stages for both columns, interleaved
     - 2N + 1
   * - Chien
     - s - 3
     - Chien search and Forney, four positions per cycle, first column then second
     - 2 ceil(n / 4) + 3
   * - Write
     - s - 4
     - Write the word, then report its failed columns one per cycle
     - 2 plus the number of failures

Stage times count from the edge that starts the step. A step ends when every stage is
done, and the next starts one cycle later, so the step length is the largest stage time
plus one.

Solver stages
~~~~~~~~~~~~~

A solver iteration takes two stages:

* discrepancy: nine products Lambda_j H_(e+r-j) and their XOR, registered;
* update: gamma Lambda_j + D B_(j-1) and gamma Omega_j + D Omega_B(j-1) for every
  coefficient, and the choice of B, L and gamma.

The lane interleaves its two columns, so the first column's update runs in the same
cycle as the second column's discrepancy and every multiplier is busy in every cycle.
An iteration of both columns takes two cycles.

Chien stages
~~~~~~~~~~~~

Positions are visited from n - 1 down to 0, four per cycle, so the scan starts at
y = 1 and every term register is stepped by a constant multiplier (alpha^-4d). The
stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - C0
     - Terms of the four positions by constant multipliers (alpha^-dm), then
       Lambda1(y), odd1 and Omega(y) as XOR trees.
   * - C1
     - Root test, the denominator (Lambda1(y) for an erased position, odd1
       otherwise) inverted with ``hfh_gf_inv``, Omega(y) times the Forney factor.
   * - C2
     - The two results multiplied.
   * - C3
     - Values placed in the column's output bytes, roots and erasures counted.

Cycle counts
------------

At n = 64 the Chien stage sets the step length: 2 x 16 + 3 + 1 = 36 cycles, so every lane
spends 18 cycles per column whatever e is. The solver needs 33 cycles at N = 16 and the
product stage 30 at e = 14, both within the step. A block takes the factor table
(n + 3 cycles), 189 steps and the final reports.

The block figures below count from the cycle of ``syn_job_valid`` into hfh_era to the
cycle of ``kes_fix_done_valid``, with ``HFH_FEC_SYN_RD_LAT`` at 2. They are measured by
``make kes_smoke`` (test ``kes_smoke``). The target is 1,478 columns in 9,000 cycles
from block close to the last column written back, and the test fails above 9,000.

.. list-table::
   :header-rows: 1

   * - Block
     - Step
     - Per column per lane
     - Per block (1,478 columns)
   * - n = 64, n - k = 16, e = 0, t = 8
     - 36
     - 18
     - 6,878
   * - n = 64, n - k = 16, e = 14, t = 1
     - 36
     - 18
     - 6,884
   * - n = 21, n - k = 9, e = 4, t = 2
     - 16
     - 8
     - 3,056

The two blocks at n - k = 16 differ only in hfh_era's locator (one step for e = 0,
seven for e = 14).

hfh_kes decodes one block at a time, so the target holds only for a block that finds
hfh_kes free. A second slow block that closes while another is being decoded waits for
it. In the same test a block of n = 64 and n - k = 4, offered 5 cycles after a block of
n = 40, was done 11,456 cycles after its job, above the target. The test applies the
target only to blocks that found no other slow job open.

Starting the next block's reads, products and solver while the previous block finishes
its last Chien and write steps would not close this gap. The two blocks share the lanes,
and the overlap saves at most the four drain steps and the factor table, about 160
cycles here, against a miss of 2,456. The first block's 4,587 cycles are lane time that
the second block must wait for. Two blocks that close together meet the target only with
about twice the decode rate, which means more lanes or more Chien positions per cycle,
and even eight Chien positions per cycle leave two blocks of n - k = 16 bound by the
solver at 34 cycles per step. We keep one block at a time and list the case as a known
issue.

Jobs and slots
--------------

hfh_kes decodes one block at a time. ``kes_era_ready`` rises in the cycle of the
previous block's done pulse, so the next job can be taken in that cycle. The job's
locator, erase mask and factor table are held for the whole block. hfh_era holds one
more slow job in its output register, and hfh_kes reads and writes only the slot of its
current job.

``fix_kes_abandon_valid`` names a slot whose slow job is given up (a channel reset).
hfh_fix sends it as a one-cycle pulse only for a slot whose job is slow and whose done it
has not yet seen, so the pulse may cross the done pulse of that slot by at most one
cycle.

* If the slot is being decoded, hfh_kes reads, writes and reports nothing more for it
  from the next cycle on, and sends its done pulse.
* If the job has not reached hfh_kes yet, hfh_kes remembers the slot, takes the job
  without reading or writing and sends its done pulse.
* An abandon that arrives in the cycle of the slot's done pulse, in the cycle after it,
  or while the done pulse is being sent, is dropped.

Either way a slow job gets exactly one done pulse.

Ports
-----

Widths come from ``rtl/include/hfh_defs.vh`` and ``rtl/include/hfh_fec_defs.vh``. Every
event is a one-cycle pulse, and every output comes from a flop. The ``era_kes`` port
transfers when valid and ready are both high, and valid and the fields hold until then.
The ports toward hfh_syn have no ready.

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
   * - ``era_kes_valid``, ``kes_era_ready``
     - in, out
     - 1, 1
     - Slow job with its locator (see ``doc/era.rst``).
   * - ``era_kes_slot``, ``era_kes_n``, ``era_kes_k``, ``era_kes_b``, ``era_kes_e``
     - in
     - 2, 7, 7, 8, 5
     - Slot, code parameters, number of erased positions.
   * - ``era_kes_erase``, ``era_kes_locator``
     - in
     - 64, 128
     - Erased positions, Lambda2_1 to Lambda2_16.
   * - ``kes_syn_rd_valid``
     - out
     - 1
     - Read one slot word.
   * - ``kes_syn_rd_slot``, ``kes_syn_rd_word``
     - out
     - 2, 8
     - Slot and word index (columns 8w to 8w + 7).
   * - ``syn_kes_rd_data``
     - in
     - 1,024
     - Word data ``HFH_FEC_SYN_RD_LAT`` cycles after the read. Column j in
       ``[128j +: 128]``, syndrome i of it in ``[128j + 8i +: 8]``.
   * - ``kes_syn_wr_valid``
     - out
     - 1
     - Write one whole slot word.
   * - ``kes_syn_wr_slot``, ``kes_syn_wr_word``, ``kes_syn_wr_data``
     - out
     - 2, 8, 1,024
     - Slot, word index and the rewritten columns, laid out like the read data.
   * - ``kes_fix_fail_valid``, ``kes_fix_fail_slot``, ``kes_fix_fail_column``
     - out
     - 1, 2, 11
     - A column failed. Columns come in increasing order, each after its word's write
       was taken. Columns 1,478 and 1,479 of the last word are never reported.
   * - ``kes_fix_done_valid``, ``kes_fix_done_slot``
     - out
     - 1, 2
     - Every word of the slot is written and every failure reported, or the job was
       abandoned.
   * - ``fix_kes_abandon_valid``, ``fix_kes_abandon_slot``
     - in
     - 1, 2
     - Give up the slow job of the slot.
   * - ``kes_idle``
     - out
     - 1
     - No job is in progress.

``clear`` ends the current job without a done pulse and forgets remembered abandons in
one cycle. hfh_kes never reads and writes the same word in one cycle, and it issues at
most one read and one write per step. ``kes_era_ready`` is low in reset, in the cycle
after it and while a job is in progress.

Assertions
----------

``dv/checkers/hfh_kes_chk.sv`` is bound to hfh_kes and to every solver. It checks:

* a job has n <= 64, k < n, n - k <= 16, e <= n - k and e erased positions below n, it
  is taken only when no job is active, and the offer holds until taken;
* words are read and written in increasing order, each exactly once per job, only in
  the job's slot, a word is written only after it was read, and no word is read and
  written in one cycle;
* failed columns rise, stay below 1,478 and come after their word's write;
* the done pulse follows 185 writes unless the job was abandoned, and nothing is read,
  written or reported after an abandon of the current slot;
* the discrepancy of every iteration equals Omega_Lambda at degree e + r while L <= 8;
* controls are known outside reset, and nothing is read or written while idle.

Verification
------------

The unit testbench of hfh_era and hfh_kes is written independently from this document,
with its own decoder and ``reedsolo`` as references. ``make kes_smoke`` runs the
designer smoke test in ``dv/unit/kes_smoke``, which stands in for hfh_syn with a
behavioral slot memory. It is a smoke test and does not replace the unit testbench.
Its Python model of the algorithm above is checked, column by column, against the
encoded codeword wherever the column has at most t errors, and the RTL must then match
the model on every column, failed ones included. It runs these slow jobs:

* n = 64, k = 48, b = 1, e = 0, 0 to 8 errors per column and 9 in every 97th column,
  with random bytes in the unused syndromes;
* n = 64, k = 48, b = 120, e = 14, 0 or 1 error per column and 2 in every 50th column;
* n = 21, k = 12, b = 200, e = 4, 0 to 3 errors per column;
* n = 64, k = 56, e = 2, abandoned 2,000 cycles after its job, which must end with one
  done pulse and fewer than 185 writes;
* two overlapping slow jobs (n = 40, k = 28, e = 3, then n = 64, k = 60, b = 255,
  e = 0), with two fast jobs sent while the first is decoded;
* a slow job cut by ``clear`` after 1,500 cycles and one cut by ``rst_n`` after 700
  cycles, each followed by a job in the first cycle after the clear or the reset, which
  must then run normally;
* n - k - e of 1 (n = 12, k = 10, e = 1, 0 or 1 error per column), 3 (n = 40, k = 33,
  e = 4, 0 to 3 errors) and 0 (n = 20, k = 16, e = 4, 0 or 1 error), where the errors
  past t show only in the unpaired syndrome or not at all.

The generator also checks its model: every column that the model passes must have all
n - k syndromes zero after the correction. A model that ran 2t iterations fails this
check on the blocks with n - k - e odd.

The test checks no result of a job that was abandoned, cleared or reset, apart from its
done pulse and write count where stated.
