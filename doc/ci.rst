Continuous integration
======================

CI runs ``.ci/run`` on a fresh clone. It must finish within 90 minutes on a 2-core
machine, so the flow is planned by CPU time, not by the wall-clock time of one large
machine.

Flow
----

``.ci/run`` installs the tools, then starts ``make formal`` in the background and runs the
other steps one after another at ``nice 5``:

.. list-table::
   :header-rows: 1

   * - Order
     - Step
     - What it does
   * - beside all
     - ``make formal``
     - ``prove`` (abc pdr) and ``bmc`` (abc bmc3, depth 16) of the arbiter harness
   * - 1
     - ``make lint``
     - Verilator ``-Wall`` and slang on the shipped build
   * - 2
     - ``make elab``
     - Yosys reads the whole design and checks latches, loops and drivers
   * - 3
     - ``make test``
     - every unit and top-level test, built once with coverage
   * - 4
     - ``make coverage``
     - merges the coverage data of ``make test``
   * - 5
     - ``make mutants``
     - the rows of ``dv/mutants/mutants.tsv`` of the units listed in the Makefile

The proofs hold one core for most of the run, and the lower priority of the other steps
leaves that core to them. Every step runs to the end, and the run fails if any step fails.
A failing, undecided or unparsed formal result fails ``make formal``, and so does a time-out.

Known issues
------------

A test that fails and stays in the suite has a row in ``dv/known_issues.txt``: its name,
a Python regular expression and the reason, separated by `` | ``. ``scripts/summary.py``
searches the pattern in the first line of the test's verdict. A listed test whose verdict
matches is counted as known and does not fail ``make test``. Any other failing verdict of
it fails, like that of an unlisted test. A listed test that passes counts as passing, and
the summary names its row for removal. A row without a pattern or reason, a pattern that
does not compile or that matches a bare ``FAIL`` or a missing result, and a test listed
twice fail ``make test`` and ``make coverage``, and so does a missing file.
``make coverage`` excuses the missing data of a listed test only when its verdict matches.

Simulation builds
-----------------

Every testbench of ``make test`` is built once, with coverage, and serves both the
verdicts and ``make coverage``. The C++ is compiled through ccache
(``build/ccache``). Verilator is called with ``--output-groups 0``: with ``-j`` it would
otherwise join its C++ files into one file per job, and a tree with one changed module
would then recompile everything.

The arbiter testbench (``dv/unit/arb/tb_arb.sv``) inlines every task of a test into the
process that calls it. When all 40 tests were called from one process, Verilator emitted
them as one C++ coroutine of about 540,000 lines, which took the C++ compiler several
minutes and 6 to 9 GB. ``run_test`` now starts each test in a ``fork ... join`` of its own,
so each test is a coroutine of its own, in its own file. The stimulus, checks and expected
values are unchanged.

Mutants
-------

``make mutants`` first asks make for the result of every catching test in the tree itself.
After ``make test`` these results are up to date, so nothing is built or run again; run
alone, it builds and runs the catching tests. A row then gets a hard-linked copy of the
sources with its one line changed, and the copy builds its unit's testbench with the same
flags as ``make test`` and runs the row's catching test. Only the C++ files that the
mutant changes miss the cache. A change that alters a class header (a new or removed
temporary) still recompiles the whole testbench, because every file includes it through
the precompiled header.

A row counts as killed only when its catching test fails with the mutant and passes
without it. A row whose test fails or gives no result without the mutant is reported as
``UNCHECKED`` and fails the step, like a survivor. A build error or a wall-clock time-out
is never a kill. Each row's CPU time is printed (``wait4`` of its make), and the last lines
give the CPU seconds of the catching tests and of the copies.

A row listed in ``dv/mutants/equivalent.tsv`` is not simulated while its proof is current.
Its ``inputs`` column holds the SHA-256 of what the proof read: the ``.eqy`` or ``.sby``
file, every RTL file named on its ``read_verilog`` lines with the headers these include,
and the row's file, line, old and new text (``scripts/mutants.py digest ID FILE`` prints
it). ``dv/mutants/eqy/prove.sh`` takes the digest before it copies the sources and records
it when the proof passes. ``make mutants`` recomputes the digest of every listed row of
the units it runs, in well under a second. A row with a matching digest is reported as
``EQUIVALENT``. A row whose digest differs or is missing is reported as ``STALE PROOF``
with the command that runs its proof again, and it fails the step like a survivor. It is
not simulated, because a mutant that a proof showed equivalent survives its test.

Formal
------

The ``prove`` task has a wall-clock time-out of 2,700 s. abc pdr gives each assertion a
time slice and retries the ones it did not finish in the next pass. Alone it proves all 44
assertions in about 1.5 CPU minutes after about 4 minutes of Yosys, but on a shared core
one assertion (``g_lane[0].a_done_known_packet``) can miss its slice pass after pass: a run
beside seven other builds on this machine stopped at the former 900 s limit with 43 of 44
proven.

Costs
-----

These figures were measured on the shared 8-core machine under heavy load, so only CPU
times are given. A full ``make test`` and ``make mutants`` of the current flow did not
finish in the time available, so the totals of the table are still open.

.. list-table::
   :header-rows: 1

   * - Item
     - Before
     - After
     - Measured by
   * - Arbiter testbench build (Verilator and C++)
     - over 792 CPU s and 8.9 GB, then stopped by the kernel for lack of memory
     - 610 CPU s (105 in Verilator), 0.7 GB
     - ``make test``, GNU time of the build recipe
   * - Arbiter mutant copy (M19)
     - 400 to 1,200 CPU s
     - 118 CPU s, 82 of 83 C++ files from ccache
     - one copy made by ``scripts/mutants.py``, ``wait4`` of its make, ccache statistics log
   * - Catching tests without a mutant
     - 37 CPU min, a separate build without coverage
     - none after ``make test``, which already ran them
     - ``make mutants``
   * - ``common`` mutant copies (M01 to M04)
     - 5 to 100 CPU s each
     - 6 to 51 CPU s each
     - ``make mutants MUTANT_UNITS=common``
   * - ``prove`` engine (abc pdr) on the harness model
     - stopped by the 900 s time-out with 43 of 44 proven
     - 44 of 44 proven in 93 CPU s (149 s wall) in a second run on the same loaded machine
     - the engine command of ``make formal`` on the model of the stopped run

The C++ compiler takes most of a testbench build. These builds of ``make test`` (GNU time
of each build recipe, Verilator's own share from its report) were the largest when the
run was stopped, before the top-level and syndrome builds:

.. list-table::
   :header-rows: 1

   * - Testbench
     - CPU s
     - Of which Verilator
   * - ``arb``
     - 610
     - 105
   * - ``hold``
     - 560
     - 24
   * - ``fec`` (``dv/unit/fix``)
     - 415
     - 36
   * - ``arb_fix``
     - 289
     - 78
   * - ``kes_smoke``, ``fec_smoke``, ``kes_era``
     - 228 to 270 each
     - 18 to 36
   * - ``arb_smoke``, ``csr``, ``gap``, ``hold_smoke``, ``kes``
     - 150 to 187 each
     - 4 to 70

All 40 tests of the arbiter testbench give the same verdict and the same result line with
tests in processes of their own as before (``arb_first_shadow`` and ``arb_random_reset``
failed in both).
The 11 ``arb_fix`` tests, whose sources did not change, pass except ``arb_fix_random_2``,
which is listed there too. No earlier result lines of them were at hand to compare.

Two cores
---------

CI must finish within 90 minutes on a 2-core machine, that is 180 CPU minutes with both
cores busy all the time. The last full run of ``.ci/run`` (README, Use) took 300 CPU
minutes on six cores. No 2-core run has finished. The split below is taken from that run
and from the figures above. Only formal and the mutant copies were counted apart, so the
rest of the test step is the remainder.

.. list-table::
   :header-rows: 1

   * - Step
     - CPU minutes
     - Source
   * - ``make formal``
     - 55 (``prove`` 8, ``bmc`` 46)
     - the last CI run, on one core beside the other steps
   * - ``make lint`` and ``make elab``
     - about 7 (193 s and 241 s of wall clock, one process each)
     - the last CI run
   * - ``make test`` and ``make coverage``
     - about 180, the remainder, of which the testbench builds listed above take about 58
     - the last CI run, and GNU time of the build recipes
   * - ``make mutants``
     - 56 in the copies, none for the catching tests
     - ``wait4`` of each copy's make

On two cores formal holds one core for about an hour, so the other core would have to do
about 245 CPU minutes. These would cut it without dropping a check:

* A compiler cache kept between CI runs. Every testbench build and mutant copy compiles
  through ccache, and a fresh clone starts with an empty cache, so the builds (about 58
  CPU minutes listed, plus the top-level and syndrome testbenches) and most of the 56 CPU
  minutes of the copies are compiled again on every run. A warm cache leaves only the C++
  files that changed.
* Mutant copies that keep the class header of their testbench. A mutant that adds or
  removes a temporary recompiles every file through the precompiled header, which is the
  largest part of a copy's time.
* The bounded proof's depth. ``bmc`` is 46 of the 55 formal minutes, and each step about
  doubles its time, so its depth sets whether formal fits beside the rest on one core.
  A strengthening invariant that lets ``prove`` take the 40 assertions checked only to
  depth 16 would leave ``bmc`` only the covers, which are reached at steps 4 to 9.

Even with all three, the simulations of ``make test`` stay, and whether they fit on two
cores is not known until a 2-core run finishes.

