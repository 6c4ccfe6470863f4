Layout
======

The whole design synthesizes to about a million cells, far more than the stock OpenROAD
flow can place and route on our build machines, so we lay it out unit by unit. Each unit
is the top of its own run of the flow for ASAP7, built from the sources of
``rtl/hfh_top.f`` with the same libraries, macros and constraints as ``make synth``:

* one config, ``syn/config.mk``, which with ``UNIT`` set makes that module the top and
  reads its floorplan settings from ``syn/units/<unit>.mk``;
* one SDC, ``syn/constraint.sdc``: the 2.78 ns clock with 50 ps of uncertainty, a maximum
  input and output delay of a fifth of the period on every port, a minimum input delay of
  30 ps and a minimum output delay of zero. Input delays are taken from the clock pin of a
  flop of the design;
* ``rst_n`` timed like any other input, with recovery and removal checks at every flop it
  clears. In a unit it is the synchronized reset, driven by a flop on the core clock. Only
  at ``hfh_top`` is there an exception, a false path from ``rst_n`` to the clear pins of
  the reset synchronizer ``hfh_rst_sync``, whose release is asynchronous by design;
* both corners of ``CORNERS``, WC (slow) and BC (fast), timed together by the flow.

Units are laid out at full size (64 channels, 8 profiles). The flow's own steps run
unchanged: synthesis, floorplan with macro placement, placement, clock tree synthesis
with timing repair, global and detailed routing, fill and the final report. A unit's file
sets only what the unit needs, such as its die or utilization, placement density or
parameters.

Running a unit
--------------

::

   make pnr UNIT=hfh_req
   make layout-table

``make pnr`` runs the flow at ``nice -n 10`` with ``PNR_CORES`` threads (4 by default)
under ``build/pnr/<unit>/``, in the flow's usual ``logs``, ``reports``, ``results`` and
``objects`` folders. A run that stops part way resumes from its last finished step when
the command is repeated. ``make layout-table`` prints one row for every unit with a run,
from the flow's logs and reports:

* the die box from the floorplan log;
* cells and standard-cell area from the cell type report of the final report
  (``6_report.log``), without fill and tap cells, and the utilization of the core area
  of its metrics (``6_report.json``) by those cells and the macros;
* the detailed router's DRC count from its metrics (``5_2_route.json``);
* the size of the run, the routing state and the worst setup and hold slack of each
  corner from ``reports/.../6_corners.rpt``.

The flow reports slack over both corners together, so ``syn/pnr_report.tcl`` is hooked in
after the final report (``POST_FINAL_REPORT_TCL``) and writes the slack of each corner
and the result of ``design_is_routed`` to ``6_corners.rpt``. It uses the parasitics of the
final report, which are extracted from the routed layout.

A missing log, report, section or figure fails the table and names what is missing and
the last log the run wrote. It never prints a blank or a zero in its place, so a run that
is still going, or that stopped, fails the table too.

Pass criteria
-------------

A unit passes when:

* every net is routed;
* the detailed router leaves no DRC violation;
* no setup or hold slack is negative at WC or at BC.

``make pnr`` ends with the unit's row and fails unless all three hold. A timing failure is
fixed in the unit's RTL, never by a longer clock or a timing exception.

Results
-------

``make pnr UNIT=hfh_req`` stops in clock tree synthesis, so no unit passes yet and
``make layout-table`` has no row to print. Its figures at the point where it stopped:

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Die (um)
     - Cells after placement
     - Std-cell area (um^2)
     - Utilization
     - Setup WNS after placement
     - Hold WNS at CTS
     - Result
     - Measured by
   * - ``hfh_req``
     - 64 channels, 8 profiles
     - 75.5 x 75.5
     - 15,940 + 2 macros
     - 1,754
     - 43%
     - +1,110 ps
     - -271 ps before repair, -187 ps after 3,229 hold buffers
     - stops in CTS (RSZ-0060, maximum buffer count)
     - ``make pnr UNIT=hfh_req``

The setup and hold figures are the flow's own, over both corners. Cells include the flow's
tap, tie and repair cells.

The repair of ``make pnr UNIT=hfh_req`` finds 1,495 endpoints that fail hold after clock
tree synthesis, and its worst path runs from the input ``gap_req_first[33]`` to
``first_q[33]``. We listed the failing paths of each corner once by hand, with the flow's
clock tree synthesis run again on the placed design and no repair. All of them at WC
(1,367) and all but 36 at BC (1,487) start at an input port. The 36 others start at flops
and miss by at most 21 ps.

The SDC gives inputs a minimum delay of zero from the ideal clock edge, while the flops
that capture them see the propagated clock about 160 ps (BC) to 250 ps (WC) later, plus
50 ps of uncertainty and their hold time. An input that reaches a flop through a few cells
therefore needs 200 to 270 ps of added delay, and the repair stops at its limit on
inserted buffers. The RTL cannot remove this, because the flop that launches such an
input sits outside the unit on the same clock tree, with a latency the SDC does not
describe. The minimum input and output delays of ``syn/constraint.sdc`` have to give the
flops outside the unit a clock latency before any unit can pass hold.

``syn/units/hfh_rx.mk`` holds the floorplan of the radio receiver, which has not been run.

Limits
------

* A unit's ports are timed against the SDC of the whole block. In the block they connect
  to other units, whose own logic shares the period, so the port paths of a unit's run
  are a budget and not the block's timing.
* The pins of a unit are placed by the flow's pin placer around the die. Units with wide
  configuration ports (the channel table of ``hfh_rx``) get a die sized by their pins.
* The fast-corner library of the platform gives the XOR, XNOR and half-adder cells an
  extra non-unate arc per input, which the slow-corner library lacks (warning STA-1111 in
  every log). STA builds its timing graph from the slow-corner cells, so these extra arcs
  are left out at BC. The positive and negative unate arcs it times are in both libraries.
* ``hfh_top`` as a whole, and the connections between units, are not laid out.
