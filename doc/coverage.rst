Code coverage
=============

Every simulation of ``make test`` is built with Verilator's line and user coverage
(``COVERAGE=1``, the default), so the test binaries are built once and serve both the
verdicts and the coverage. Each test run writes its own ``build/coverage/<test>.dat``.
``make coverage`` merges them with ``verilator_coverage --write``, writes annotated
sources with ``verilator_coverage --annotate`` and counts the result per unit with
``scripts/coverage.py``. It runs ``make test`` first when there are no results.

Only RTL under ``rtl/`` is counted. ``dv/coverage_off.vlt`` turns line coverage off for
every file under ``dv/`` (testbenches, bound checkers, macro models), which also keeps the
testbench builds small. The ``cover property`` statements of the bound checkers stay
counted, because ``coverage_off`` leaves them alone. The mutant copies build with the same
flags as ``make test``, so ccache serves them every file their mutant leaves unchanged
(``doc/ci.rst``).

The target is 90% of the lines and 90% of the branches of every unit. A unit below it is
listed as a miss, never given a lower target. ``make coverage`` fails when a test of the
list has no data file, when a data file cannot be parsed, or when an RTL module maps to no
unit, or when ``dv/known_issues.txt`` cannot be read. A listed test that fails before
writing its data, with a verdict that matches its row's pattern, is reported and not
counted. Any other failure of it without data fails the target. A miss of the target is
reported and does not fail the target.

How points are counted
----------------------

Verilator 5.052 gives two kinds of code points with ``--coverage-line``:

* line points (``t=line``), one per group of statements that execute together. The
  point's ``o`` field says what opened the group: ``block`` (the body of an ``always`` or
  ``initial``), ``if``, ``elsif``, ``else`` or ``case`` (one arm of a decision). Its ``S``
  field lists the source lines of the statements in the group.
* branch points (``t=branch``), the two arms ``cond_then`` and ``cond_else`` of every
  conditional operator ``?:`` in procedural code and in continuous assignments.

``scripts/coverage.py`` counts them as follows:

* A point counts once per module. It is hit when any instance of the module executed it,
  so the four receivers count as one ``hfh_rx``. Code of an include file counts in every
  module that includes it.
* A line is a source line listed in the ``S`` field of a line point. It is hit when every
  line point that lists it was executed at least once. Continuous assignments carry no
  line point, so they count only through their ``?:`` arms.
* A branch is an arm: every ``if``, ``elsif``, ``else`` and ``case`` line point (a
  ``default`` is a ``case`` arm) and every ``cond_then`` and ``cond_else`` branch point.
  An ``if`` without ``else`` has no point for the path that skips it, so that path is not
  counted.

Toggle, expression and FSM coverage are not collected.

Units
-----

Points are grouped by the file of their module:

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
   * - rx, arb, msg, hold, gap, req, csr, common
     - every module in ``rtl/<unit>/`` (``hold`` includes the hold store)
   * - syn, era, kes, fix
     - ``rtl/fec/hfh_<unit>*.v``
   * - top
     - ``rtl/top/hfh_top.v`` and the FEC wrapper ``rtl/fec/hfh_fec.v``

Exclusions
----------

Exclusions are kept in ``dv/coverage_exclusions.tsv``, one a line with the file, the lines
and the reason. Only code that cannot be reached in a correct design, or that exists only
for simulation, is excluded, for example a default arm of a full case or a branch that
only an assertion would reach. A hole that a test could reach stays in the figures. Every
exclusion is printed in the report with the number of points it removed and how many of
them were hit anyway.

Reading the report
------------------

``make coverage`` prints and writes ``build/coverage/report.txt``:

* the per-unit table of lines and branches hit and total, and ``met`` or ``MISS``;
* the exclusions;
* the cover points of the bound checkers with their hit counts, summed over every
  instance and test;
* the top-level cover points of ``cover.txt``, with the number of cases that hit each one
  and the sum over the cases. The top-level checker already fails a case that misses its
  minimums.

The points that were never hit are listed per unit in ``build/coverage/holes_<unit>.txt``
as file, line, kind of point and module. In ``build/coverage/annotate/`` every source line
carries its count, and a line with a point that was never hit starts with ``%``.

Results
-------

The table was measured with ``make coverage`` on part of the test list: the 46 tests of
the arbiter testbench (``arb_*`` and ``arb_fix_*``), the eight ``common_*`` tests and
``hold_store_smoke``. The other units have not been measured yet, so their figures are
open. The hold figure covers the hold store modules only, because the hold unit tests
had not run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit / total
     - Lines
     - Branches hit / total
     - Branches
     - Target 90%
   * - arb
     - 1,050 / 1,052
     - 99.8%
     - 356 / 364
     - 97.8%
     - met
   * - hold (store modules only)
     - 454 / 454
     - 100.0%
     - 311 / 314
     - 99.0%
     - met on the store
   * - common
     - 845 / 845
     - 100.0%
     - 806 / 806
     - 100.0%
     - met
   * - rx, msg, gap, syn, era, kes, fix, req, csr, top
     - not measured
     -
     -
     -
     - open

Holes of the measured units:

* arb: the ``?:`` then-arms at ``hfh_arb_decide_hdr.v`` line 319, ``hfh_arb_out.v``
  line 414 and ``hfh_arb_res.v`` lines 275 and 277, the ``if`` arms at
  ``hfh_arb_decide_hdr.v`` line 489 and ``hfh_arb_fields.v`` line 95, and two ``case``
  arms at ``hfh_arb_forward.v`` lines 285 and 286.
* hold store: the ``else`` arm at ``hfh_hold_store_gather.v`` line 402 and the ``if``
  arms at ``hfh_hold_store_read.v`` lines 247 and 497.

The exclusions in force are all constant functions of ``rtl/common`` that Verilator
evaluates during elaboration (``state_masks`` of both CRC modules, ``ceil_log2`` of the
FIFO and the macro choice of both RAM wrappers). They hold 54 points, none of them hit.

The cover points of the bound checkers are the five of ``hfh_gap_chk`` (``c_request``,
``c_retry``, ``c_release_timeout``, ``c_release_retries``, ``c_release_overflow``) and the
two of ``hfh_req_chk`` (``c_backpressure``, ``c_gap_wait``). Their counts come with the
gap, request and top-level runs, which were not part of the measured list.
