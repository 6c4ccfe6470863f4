Erasure locator and weights (hfh_era)
=====================================

hfh_era works once per block. It takes the job record of a frozen or closed block from
hfh_syn, builds the erasure locator of the block's erased positions and then, on the
fast path, folds the locator, its derivative and the Forney denominator of every erased
data position into 16 weights. hfh_fix multiplies these weights with the syndromes of
each column, so every rebuilt byte of the block is a 16-term dot product. On the slow
path hfh_era stops after the locator and hands it to hfh_kes.

Arithmetic
----------

Position p of a block of length n has the locator X_p = alpha^(n-1-p), and we write
y_p = X_p^-1 = alpha^(p-n+1). The field and the syndromes are those of the codeword
layout in ``doc/interface.rst``: S_i = sum over p of r_p X_p^(b+i).

For the erased positions E (``ERASE`` of the job, e of them) the locator is

   Lambda2(x) = product over p in E of (1 + X_p x),

with Lambda2_0 = 1 and degree e. We evaluate it at y_p through the terms
t_d = Lambda2_d y_p^d. Their odd part gives the derivative, because
y Lambda2'(y) = sum over odd d of t_d in characteristic 2.

With no errors, Omega(x) = Lambda2(x) S(x) mod x^e and Forney's formula with the first
root b gives the value of erased position p as

   E_p = X_p^(1-b) Omega(y_p) / Lambda2'(y_p) = y_p^b Omega(y_p) / odd_p,

where odd_p = sum over odd d of t_d is the Forney denominator. Omega(y_p) is linear in
the syndromes, Omega(y_p) = sum over i of y_p^i P_(e-1-i) S_i, where P_r is the partial
sum t_0 + ... + t_r. So the weights are

   w_(p,i) = y_p^(b+i) P_(e-1-i) / odd_p   for i < e,   w_(p,i) = 0   for i >= e,

and hfh_fix forms E_p = sum over i of w_(p,i) S_i for every column. Syndromes with
i >= n - k never meet a non-zero weight, because e <= n - k.

Jobs
----

hfh_syn sends one job per slot on ``syn_job_*`` and sends no further job for that slot
until hfh_fix has finished it, so hfh_era keeps one pending record per slot (N, K, B,
SLOW and ERASE) and has no ready. A job that arrives while the locator builder is idle
starts in the same cycle and is never written to its record. Otherwise the builder takes
the next job when it is free. Pending fast jobs go first, lowest slot first. A slow job
starts only when the output register toward hfh_kes is empty, so a slow block never
makes a fast block wait for hfh_kes.

Locator builder
---------------

The builder takes two erased positions per cycle, the lowest and the highest left in
the mask, so every block needs at most 8 steps. The schedule is:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - L0
     - Job selected, mask, n, k, b and slot registered, Lambda2 set to 1.
   * - L1
     - Lowest and highest erased position found and cleared, their exponents n-1-p,
       X_lo and X_hi from the power table, their sum, and their product as the power
       of the summed exponents.
   * - L2
     - Lambda2_d += (X_lo + X_hi) Lambda2_(d-1) + X_lo X_hi Lambda2_(d-2), 16
       coefficients, two multiplies and a three-input XOR each.

L1 runs ceil(e/2) cycles (one cycle when e = 0) and L2 trails it by one. The locator
leaves in the cycle of its last update, toward the weight pipeline for a fast job or
into the output register ``era_kes_*`` for a slow job. When the weight pipeline cannot
take it yet, the builder holds the locator and waits. The builder takes its next job in
the cycle after the hand-off.

Weight pipeline
---------------

The weight pipeline takes one erased data position (``ERASE`` and p < K) per cycle,
lowest first, and needs 7 stages. Each position carries its slot, a last flag and the
bank of its job, so the pipeline never stalls. The job's n, b, e and locator sit in one
of two banks. A new fast job enters when the previous job has issued its last position
and the other bank is free, that is when no position of the job before the previous one
is still in W0 to W3.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - W0
     - Lowest erased data position found and cleared, exponent of y_p as (p - n + 1)
       mod 255.
   * - W1
     - Exponents of y^d for d from 1 to 16 (constant products of the exponent, reduced
       mod 255), product of the exponent and b.
   * - W2
     - y^d from 16 power tables, the b product reduced mod 255.
   * - W3
     - Terms t_d = Lambda2_d y^d, and y^b from the power table.
   * - W4
     - odd_p and the 16 partial sums P_(e-1-i) as masked XOR trees, y^(b+i) = y^i y^b.
   * - W5
     - Inverse of odd_p from the table, y^(b+i) P_(e-1-i).
   * - W6
     - w_(p,i) = y^(b+i) P_(e-1-i) / odd_p, registered on ``era_fix_wgt_*``.

``era_fix_done_*`` follows the last weight of a job by one cycle. A fast job with no
erased data position still produces its done pulse, through the same pipeline.

Latency
-------

We count cycles from the cycle in which ``syn_job_valid`` is high (cycle 0) to the
first cycle in which ``era_fix_wgt_valid`` is high for that job. The fast-path budget
gives hfh_era 37 cycles (era locator 17, first weights 20).

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - hfh_era idle, e from 1 to 16
     - ceil(e/2) + 9, so 17 at e = 16
   * - Later weights of the same job
     - one per cycle
   * - Done pulse
     - one cycle after the last weight
   * - Extra wait behind one slow job's locator
     - at most 10
   * - Extra wait behind another fast job with w weights
     - at most its locator (10) plus w, and 4 more when a third job still holds the
       other bank

The idle figure at e = 16 (17 cycles) is measured by ``make kes_smoke`` (test
``kes_smoke``, job ``fast0``). The waits follow from the schedule and are not measured
by that test.

Ports
-----

Widths come from ``rtl/include/hfh_defs.vh`` and ``rtl/include/hfh_fec_defs.vh``. Every
event is a one-cycle pulse, and every output comes from a flop.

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
   * - ``syn_job_valid``, ``syn_job_slot``, ``syn_job_data``
     - in
     - 1, 2, ``HFH_FEC_JOB_W``
     - Job record (``HFH_JOB_*`` fields). At most one job per slot is outstanding. No
       ready.
   * - ``era_fix_wgt_valid``, ``era_fix_wgt_slot``, ``era_fix_wgt_pos``
     - out
     - 1, 2, 6
     - The weights of one erased data position of a fast job. Positions of a job come
       lowest first, at most one per cycle.
   * - ``era_fix_wgt_data``
     - out
     - 128
     - w_(p,i) in ``[8i +: 8]``, i from 0 to 15.
   * - ``era_fix_done_valid``, ``era_fix_done_slot``
     - out
     - 1, 2
     - Every weight of the slot's fast job has been sent.
   * - ``era_kes_valid``, ``kes_era_ready``
     - out, in
     - 1, 1
     - Locator of a slow job for hfh_kes. Held with its fields until taken.
   * - ``era_kes_slot``, ``era_kes_n``, ``era_kes_k``, ``era_kes_b``
     - out
     - 2, 7, 7, 8
     - Slot and code parameters of the job.
   * - ``era_kes_e``
     - out
     - 5
     - Number of erased (lost) positions, 0 to 16.
   * - ``era_kes_erase``
     - out
     - 64
     - The job's ``ERASE`` mask, position p at bit p.
   * - ``era_kes_locator``
     - out
     - 128
     - Lambda2_d in ``[8(d-1) +: 8]`` for d from 1 to 16. Lambda2_0 is 1.
   * - ``era_idle``
     - out
     - 1
     - No job is pending or in progress.

``clear`` drops every pending job, the locator, the pipeline contents and the output
toward hfh_kes in one cycle. Apart from ``clear``, every job gets exactly one
``era_fix_done`` (fast) or one hand-off on ``era_kes_*`` (slow), also when its channel is
reset while hfh_era works on it, because hfh_fix waits for it before it frees the slot.

A job whose ERASE has more than n - k positions, or positions at or above n, breaks the
job record rules and is flagged by the checker. hfh_era does not repair it.

Assertions
----------

``dv/checkers/hfh_era_chk.sv`` is bound to hfh_era. It checks:

* no job arrives for a slot whose previous job is still open in hfh_era;
* a job has n <= 64, k < n, n - k <= 16 and at most n - k erased positions, all below n;
* weights come only for erased data positions of an open fast job, in increasing
  position order, and the done pulse comes after every expected weight and never in
  the cycle of a weight of the same slot;
* a hand-off on ``era_kes_*`` belongs to an open slow job, holds until taken and carries
  e <= 16;
* controls are known outside reset and ``era_idle`` is never high with a job open.

Verification
------------

The unit testbench is written independently from this document, with its own decoder
and ``reedsolo`` as references. ``make kes_smoke`` runs the designer smoke test in
``dv/unit/kes_smoke``. It is a smoke test and does not replace the unit testbench. Its
fast jobs compare every weight row with a Python model of the formulas above, and the
generator checks that the model's weights rebuild every erased data byte of every
column. The jobs are n = 64, k = 48, b = 0 with 16 erasures, a job whose two erasures
are both parity positions (done pulse and no weights), and two fast jobs sent 3 cycles
apart while a slow block is being decoded. The slow-path jobs of the same test are
described in ``doc/kes.rst``.
