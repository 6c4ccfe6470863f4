Top-level testbench
===================

The top-level testbench is module-based SystemVerilog on Verilator. Python builds the
stimulus with scapy and reedsolo, the testbench plays it through bus-functional models,
and Python checks the captured output against the transaction-level model. Each test
is a scenario file in ``dv/tests/cases/`` and runs in three steps:

#. ``python3 dv/stim/gen.py --case dv/tests/cases/NAME.yaml --out DIR`` writes the
   stimulus files below.
#. ``build/top/Vtb_top +dir=DIR`` plays them and writes the capture files.
#. ``python3 dv/tlm/check.py --dir DIR`` compares, checks the invariants and the
   latency, prints a report and writes ``DIR/verdict.txt`` (first line ``PASS`` or
   ``FAIL <reason>``).

Cycles are counted from the first rising edge of ``clk`` after time 0, starting at 0.
Hex strings are lower case without a prefix. Byte strings are written first byte first.

Stimulus files
--------------

``line_a.txt``, ``line_b.txt``, ``line_r.txt``, ``line_rec.txt``
   One frame per line: ``<earliest_cycle> <fcs_bad> <frame_hex>``. The line model sends
   frames in file order. A frame starts at the later of its earliest cycle and the end of
   the previous frame plus the inter-frame gap (20 byte times). Beats are paced at
   10 Gb/s (156.25 M beats/s against 360 MHz, a beat every 2 or 3 cycles, from a
   phase accumulator that carries over between frames). ``fcs_bad`` is driven on
   ``tuser`` with the last beat. A beat offered while ``tready`` is low (only in reset)
   waits, which delays the rest of the line's frames.

``apb.txt``
   One operation per line, run in order, each no earlier than its cycle:

   * ``<cycle> W <addr_hex> <data_hex>``: APB write, expects ``pslverr`` 0.
   * ``<cycle> WE <addr_hex> <data_hex>``: APB write, expects ``pslverr`` 1.
   * ``<cycle> R <addr_hex> <expect_hex> <mask_hex>``: APB read, checks
     ``(prdata & mask) == expect`` and logs the value.
   * ``<cycle> POLL <addr_hex> <expect_hex> <mask_hex> <max_cycles>``: repeat the read
     until it matches, fail after ``max_cycles``.
   * ``<cycle> RST <cycles>``: hold ``rst_n`` low for that many cycles.
   * ``<cycle> GO``: release the line models (traffic starts after configuration).

``plusargs.txt``
   Extra run-time options on one line, for example ``+ready_pct=70 +seed=5
   +max_cycles=200000``. ``ready_pct`` is the sink's chance of ``tready`` per cycle
   (100 means always ready). ``max_cycles`` is the watchdog.

``case.json``
   Everything the checker needs that is not in the capture: profiles, channel tables,
   the venue's per-channel truth (sequence to message bytes and session), the frames
   per line with their metadata, and the checks the case asks for.

Capture files
-------------

``in_beats.txt``
   One input handshake per line: ``<cycle> <line> <frame_index> <beat_index>``, with
   line 0 A, 1 B, 2 R, 3 recovery and indexes counted from 0 per line.

``out_beats.txt``
   One output handshake per line: ``<cycle> <tid> <tkeep_hex> <tlast> <tuser_hex>
   <tdata_hex>``, with TDATA and TUSER as hex of the whole vector, most significant
   digit first.

``req_beats.txt``
   One request-output handshake per line, same format without ``tid`` and ``tuser``.

``apb_log.txt``
   One completed APB transfer per line: ``<cycle> <R|W> <addr_hex> <data_hex>
   <pslverr>``.

``tb_status.txt``
   ``PASS`` or ``FAIL <reason>`` from the testbench's own checks (watchdog, APB
   expectations, protocol assertions). A failing bound assertion stops the simulation
   with a non-zero exit code.
