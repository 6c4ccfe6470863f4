Layout
======

The whole design synthesizes to about 2.4 million cells, far more than the stock OpenROAD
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

No unit passes yet. ``make pnr UNIT=hfh_req`` (with ``PNR_CORES=2``) routed every net with
no router DRC violation and met setup at both corners and hold at WC (+29.1 ps), but it
misses hold at BC by 13.8 ps, on the path from the input ``gap_req_channel[2]`` to the
register-file macro of ``u_last_start``, so ``make layout-table`` fails it. Why the hold
repair left that path has not been analysed. The figures of the run before, which was
stopped in detailed routing:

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
     - After global routing
     - Result
     - Measured by
   * - ``hfh_req``
     - 64 channels, 8 profiles
     - 70.8 x 70.8
     - 12,801 + 2 macros
     - 1,487
     - 43%
     - +1,049.8 ps
     - -32.8 ps before repair, +0.002 ps after 1,204 hold buffers
     - setup +995.5 ps, hold +0.08 ps after 17 more hold buffers
     - stopped in detailed routing
     - ``make pnr UNIT=hfh_req``

The setup and hold figures are the flow's own, over both corners. Cells include the flow's
tap, tie and repair cells.

The repair after clock tree synthesis finds 834 endpoints that fail hold. The worst is the
removal check of ``first_q[42]`` at its clear pin, by 32.8 ps. The input delays of
``syn/constraint.sdc`` are taken from a flop's clock pin, so an input arrives with the
same clock latency as the flops that capture it, and the repair only has to cover the
clock skew between them, the 50 ps of uncertainty and the hold time.

``syn/units/hfh_rx.mk`` holds the floorplan of the radio receiver. The die is given by its
pins, so the unit file clears the utilization that ``syn/config.mk`` sets, because the flow
accepts only one of the two. ``make pnr UNIT=hfh_rx`` placed 33,442 cells (3,633.5 um^2, 22%
of the 130 um die) with +676.3 ps of setup slack after detailed placement. Clock tree
synthesis inserted 937 hold buffers and left no hold violation, with +674.5 ps of setup
slack, and global routing ended at +589.7 ps. Detailed routing was stopped in its first
iteration, at 60% with 3,488 violations and 10.3 GB of memory, beside other runs on the
machine, so no routed result exists.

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
