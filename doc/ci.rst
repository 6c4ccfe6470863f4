Continuous integration
======================

CI runs ``.ci/run`` on a fresh clone. It must finish within 90 minutes on a 2-core
machine, with a hard limit of 120 minutes, and it aims at half an hour. On two cores the
run is bound by CPU time, so the flow is planned by CPU seconds rather than by the
wall-clock time of a large machine.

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

Formal is single-threaded and holds one core for most of the run. The lower priority of the
other steps leaves that core to it, because the sby time-outs are wall-clock. Every step
runs to the end, and the run fails if any step fails. A failing, undecided or unparsed
formal result fails ``make formal``, and so does a time-out.

Order of make test
------------------

``make test`` runs its goals with ``make -k -j$(JOBS)``, and make starts them in the order
given:

#. the top-level testbench build, then every unit testbench build;
#. the top-level cases of ``TOP_LONG_CASES`` (``dv/top/top.mk``), longest first;
#. the other top-level cases;
#. the unit tests.

A top-level case waits for the one top-level build, which is the longest build, so it
starts first. The long cases follow so that none of them is left running alone at the end
of the step, and the short unit tests fill the end on every core. A ``TESTS`` list given
on the command line runs in its own order and builds only what it needs.

``TOP_LONG_CASES`` holds the cases whose stimulus reaches past cycle 60,000, ordered by
the due cycle of their last frame, because a case costs about its cycle count (see below).
Every top-level case writes ``times.txt`` in its run folder with the wall, user and system
seconds of stimulus, simulation and check, and ``make case-times`` lists the cases of the
last run by the CPU seconds of their simulation, to keep the list by.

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

Every testbench of ``make test`` is built once, with coverage and assertions, and serves
both the verdicts and ``make coverage``. The C++ is compiled through ccache, in
``build/ccache`` unless ``CCACHE_DIR`` is set. Verilator is called with
``--output-groups 0``: with ``-j`` it would otherwise join its C++ files into one file per
job, and a copy of the tree with one changed module would then recompile everything.

The evaluation code is compiled at ``SIM_OPT`` (``-O1``), and constructors and coverage
registration at ``-O0``, because they run once. ``-O2`` costs 1.7 times the compile time
and gains nothing at run time (see below), so it is not used.

The arbiter testbench (``dv/unit/arb/tb_arb.sv``) starts each test in a ``fork ... join``
of its own, so each test is a C++ coroutine of its own, in its own file. Called from one
process, the tests become one coroutine of about 540,000 lines, which takes the C++
compiler several minutes and 6 to 9 GB.

``.ci/run`` keeps the compiler cache outside the clone (``$HOME/.cache/hfh-ccache``, at
most 10 GB), so that a later run on the same machine compiles only the C++ that changed.
It prints the cache's hits and misses after ``make test``. The limits above hold for a
fresh machine, where the cache starts empty.

Mutants
-------

``make mutants`` first asks make for the result of every catching test in the tree itself.
After ``make test`` these results are up to date, so nothing is built or run again; run
alone, it builds and runs the catching tests. A row then gets a hard-linked copy of the
sources with its one line changed, and the copy builds its unit's testbench with the same
flags as ``make test`` and runs the row's catching test. Two copies run at a time, and
they start in the order of ``MUTANT_UNITS``, which names the largest testbenches first so
that no long copy is left running alone at the end. Only the C++ files that the mutant
changes miss the cache. A change that alters a class header (a new or removed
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
one assertion (``g_lane[0].a_done_known_packet``) can miss its slice pass after pass.

Where the time goes
-------------------

These figures were measured on the shared 8-core machine at a load average of 20 to 50, so
CPU seconds are given rather than wall-clock time, and they are higher than on an idle
machine.

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
     - Measured by
   * - Top-level testbench build, empty compiler cache
     - 1,319 CPU s, of which Verilator 126 s, 1.7 GB
     - GNU time of ``make top-build JOBS=2``
   * - Its 78 files of evaluation code at ``-O1``
     - 1,066 CPU s
     - GNU time of the generated makefile, cache off
   * - Evaluation code at ``-O2`` against ``-O1``
     - 29.7 against 16.9 s and 31.0 against 18.7 s (two files)
     - GNU time of the compiler on one file
   * - Five files compiled as one against one by one
     - 36.4 against 39.8 CPU s
     - GNU time of the compiler
   * - Where a top-level case spends its simulation
     - 90% in the evaluation code (43% combinational logic after the NBA region, 25%
       sequential logic in the active region, 22% sequential logic in the NBA region),
       3% in libc
     - ``perf record`` of ``random_soak``
   * - Share of the bound checkers in the evaluation code
     - about 5 to 10%
     - signal references of the 30 hottest functions of that profile
   * - ``-O2`` against ``-O1`` at run time
     - no gain: the functions of 30 of the 78 evaluation files took 4% more samples at
       ``-O2``, against the rest of the model in the same runs
     - ``perf record`` of ``random_soak`` on two binaries run side by side
   * - Stimulus of all 113 cases
     - 79 CPU s, at most 2.1 s for one case
     - GNU time of ``dv/stim/gen.py``
   * - Check against simulation
     - 2.7 against 37 CPU s (``random_soak``), 0.4 against 18.9 CPU s (``basic_ab``)
     - GNU time, and ``times.txt`` of ``make test``
   * - Start-up of a top-level run
     - 0.7 CPU s up to cycle 200
     - ``basic_ab`` with ``+max_cycles=200`` first

A top-level case thus costs its cycle count times the evaluation of the model, about 1,500
cycles per CPU second here. The stimulus, the check and the start-up are a few percent of
it, and a higher compiler level does not make the model faster. Joining the C++ files into
groups would save about 8% of a cold compile, but a mutant copy would then recompile its
whole group, so ``--output-groups 0`` stays.

The samples of the same profile, split by unit (a function shared by several units is
split by its signal references, and 7% could not be placed):

.. list-table::
   :header-rows: 1

   * - Unit
     - Share of the simulation
   * - ``hfh_arb_cmp`` (58 instances)
     - 23%
   * - ``hfh_fec``
     - 21%
   * - rest of ``hfh_arb``
     - 16%
   * - ``hfh_hold``
     - 10%
   * - ``hfh_gap``
     - 6%
   * - ``hfh_rx`` (four instances)
     - 5%
   * - ``hfh_msg``
     - 4%
   * - ``hfh_csr`` and ``hfh_req``
     - 4%

``hfh_arb_cmp`` builds its Kogge-Stone carries from one ``assign`` per bit and level.
Verilator evaluates each as a separate bit operation, 4,615 lines of C++ per instance, so
this 97-line comparator costs more than the whole FEC datapath.

Two cores
---------

No run of this tree on two cores has finished. The previous tree, on a fresh clone with
HOME unset, an empty compiler cache and ``taskset -c 6,7``, passed in 7,163 s: tools 14 s,
lint 113 s, elab 139 s, test 5,880 s, coverage 10 s and mutants 1,007 s, with formal beside
them for 1,379 s. Its top-level cases took 5,476 s of simulation, the longest
(``heartbeat_span_copy``) 227 s.

On two cores the run is bound by CPU time, so we plan it in CPU seconds. The split below
extrapolates that run to the 113 cases of this tree, from the 106 that the README counts
for it. The unit builds are the sum of the
GNU time figures of their build recipes, measured before on the loaded machine, and the
unit tests are what remains of the test step.

.. list-table::
   :header-rows: 1

   * - Work
     - CPU s
     - Source
   * - ``make formal``, on one core beside the rest
     - 1,380
     - previous 2-core run
   * - ``make lint`` and ``make elab``
     - 250
     - previous 2-core run
   * - Top-level build
     - 1,300
     - ``make top-build`` above
   * - Unit builds
     - about 3,000
     - GNU time of the build recipes
   * - Top-level cases
     - 5,476 to 5,800
     - previous 2-core run, scaled by cases
   * - Unit tests and idle time
     - about 850
     - remainder of the previous test step
   * - ``make mutants``
     - about 2,000
     - 1,007 s on two cores
   * - Total
     - 14,300 to 14,600, that is 7,150 to 7,300 s on two cores
     -

The order of ``make test`` and of the mutant copies removes idle time at the ends of both
steps, which is at most a few hundred seconds, and it has not been measured. This
extrapolation is above the 90-minute limit and near the 120-minute one. About 4,300 CPU s
of it are C++ compiles that a warm cache serves, so a second run on the same machine is
expected at about 5,000 s, which has not been measured either. On a fresh machine the
simulation of the top-level cases and the cold compiles remain, and neither depends on the
compiler level. These would cut it without dropping a check:

* A faster model. The top-level cases are 40% of the CPU time, and nearly all of it is
  the evaluation of the RTL itself. Each level of the prefix network in ``hfh_arb_cmp``
  can be written as one 64-bit expression (generate ``g | (p & (g << 2**level))``, with
  the low bits of the propagate term passed through a mask). A Yosys SAT miter proved
  such a version equivalent to the current module over all inputs, and eight instances of
  it simulated 2,000,000 cycles in 2.5 CPU s against 25.5 s for the current module, with
  the same outputs. That would save about a fifth of the top-level simulation. The
  change touches an arbiter timing path and an input of the M22 equivalence proof, so it
  needs ``make latency``, ``make unit-timing UNIT=hfh_arb`` and the M22 proof again.
* Fewer testbench builds. The 21 unit builds compile several units more than once
  (``arb``, ``arb_fix`` and ``arb_smoke``, the four ``fix`` and ``fec`` benches, ``kes``,
  ``kes_era`` and ``kes_smoke``, and three hold benches).
* One Yosys front end for both formal tasks. ``prove`` and ``bmc`` each read and flatten
  the harness, about 4 CPU minutes each.
