# Hecho-FH feed handler

Hecho-FH is a market-data feed handler block in Verilog-2005. It takes venue multicast
on lines A and B, the radio line R and a recovery line, as 64-bit AXI4-Stream from
cut-through 10GbE MAC receivers, keeps sequence state for 64 channels, holds packets
that arrive ahead of a gap, rebuilds lost packets from the packet-level Reed-Solomon
code of the radio line, asks the venue to retransmit what FEC cannot rebuild, and
delivers each channel's messages in order on one 64-bit AXI4-Stream output. It runs on
one clock, with a 360 MHz target on ASAP7, and is configured over APB.

```
 s_a   ─► hfh_rx ─┐ beats ─────────────────────────────┬─► hfh_msg lane 0 ─┐
 s_b   ─► hfh_rx ─┤ beats ─────────────────────────────┼─► hfh_msg lane 1 ─┤
 s_r   ─► hfh_rx ─┤ beats ─────────────────────────────┼─► hfh_msg lane 2 ─┤
 s_rec ─► hfh_rx ─┤ beats ─────────────────────────────┼─► hfh_msg lane 3 ─┼─► m_msg
                  │ headers, frame checks              │   ▲               │  (TID = lane)
                  ├──────────────► hfh_arb ── decisions┼───┤               │
                  │            ▲ ▲ ▲  │ handles, grants│   │ lane 4        │
                  │  rebuilt ──┘ │ │  ▼                ▼   │               │
                  └─► hfh_fec ───┼─┼─► hfh_hold (256 KiB store) ─► lane 5 ─┘
                   (syn, era,    │ └ offers, releases  │ ranges
                    kes, fix)    │                     ▼
                                 └── req_chan_open ── hfh_gap ─► hfh_req ─────► m_req
 APB ◄──────────► hfh_csr (tables, profiles, settings, time, counters, resets) ─► irq
```

## Features

- Ethernet II with an optional 802.1Q tag, IPv4 with options and a checked header
  checksum, UDP. Fragments, other protocols and bad checksums are dropped and counted.
- A 64-entry channel table per line, exact match on destination address and port.
- Eight venue profiles give the offsets, widths and byte order of session, sequence,
  message count and message length.
- Radio FEC header decode with its CRC checked before any field is used. Parity packets
  are recognised and counted.
- Per-channel arbitration: first copy wins, duplicates and previous-session packets are
  dropped, partial overlaps skip their leading messages.
- Late frame checks: a delivered packet whose frame check fails is retracted with a
  cancel record, its channel returns to the state it had before it, and a copy kept as
  its shadow takes its place. Every pending winner takes shadows, the first packet after
  a reset and a heartbeat that moved E included, and a failed first packet's shadow is
  delivered as the channel's first packet with the session flag.
- Hold store (`hfh_hold`): 256 KiB of single-port SRAM in pages, a handle per kept packet,
  up to four segments and four ranges per channel, release in sequence order on lane 5
  while a packet is still being written, shadows of pending winners, session switches
  with held packets, overflow handling, and the rest of a packet whose message did not
  fit a lane buffer, together with the packets of its channel already queued behind it
  on the same lane.
- Gap handling (`hfh_gap`): a skew window before a range is declared, waiting for FEC on
  FEC-enabled channels, retransmission requests with retries, and release with the gap
  flag on retry exhaustion, timeout, overflow, a fifth range, or a held packet a quarter
  of the sequence space ahead of the channel's next expected sequence.
- Retransmission (`hfh_req`): Ethernet, IPv4 and UDP request frames with a pipelined
  header checksum, a rate limit, a table of outstanding requests, and replies on the
  recovery line matched by channel.
- FEC over GF(2^8) with n up to 64 and n - k up to 16 (`hfh_fec`): per-line staging
  rings, a per-channel position tracker with neighbour placement, four slots of 16
  syndromes per column accumulated at one beat per cycle, suspect copies kept in the
  hold store's memory, a fast path (erasure locator and Forney weights once per block,
  128 multipliers rebuilding 8 bytes a cycle) and a slow path (four inverse-free
  key-equation lanes with Chien search and Forney). Every rebuilt packet has its length
  and CRC-32 checked before the arbiter takes it as a fifth source on lane 4 with the
  recovered flag.
- Message splitting onto byte lane 0, one lane per source, interleaved beat by beat on
  the output with channel, sequence, arrival timestamp and flags in TUSER.
- APB registers with channel tables, profiles, the settings of the hold, gap, FEC and
  request units, a 64-bit time counter, every counter of the register map, stale-channel
  detection, interrupts, a software datapath reset that never cuts an output message or
  request frame, and per-channel reset. `sw/hfh_regs.h` is compared with the register
  map by `make lint`.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL per unit, `rtl/include/` localparams and register map, `rtl/hfh_top.f` file list |
| `sw/hfh_regs.h` | Register header for software |
| `dv/` | Unit testbenches, bound checkers, top-level testbench, Python model and stimulus, FEC reference (`dv/fec`), scenario cases, mutant table |
| `doc/` | Interface specification, microarchitecture, unit notes, design review, verification plans |
| `model/` | Murphi models of the ordering protocol |
| `formal/` | Bounded proof of the arbiter's checker properties |
| `syn/` | OpenROAD flow configuration, constraints and timing scripts for ASAP7 |

## Use

```
make lint elab test coverage  # what CI runs, with make formal and make mutants
make latency              # 12-cycle in-order latency measurement
make request-latency      # request frame after the gap unit's decision, top level
make req-latency          # the same on the gap and request units
make fec-figures          # fast-path and slow-path FEC figures
make model                # rumur models of the ordering protocol (outside CI)
make mutants              # mutant table rows of units whose tests pass
make unit-timing UNIT=m   # one unit synthesized alone, slow-corner timing before placement
make synth timing         # OpenROAD synthesis of the whole design and its timing
make pnr UNIT=m           # one unit laid out by the OpenROAD flow (syn/units/m.mk)
make layout-table         # layout figures of every unit laid out so far
make formal               # arbiter proofs: abc pdr, then a bounded run with covers
make formal-prove         # abc pdr on every arbiter assertion, up to an hour (outside CI)
make formal-cover         # cover traces from smtbmc (outside CI)
make coverage             # line, branch and cover-point coverage of the last make test
```

`.ci/run` installs the Python packages (scapy, reedsolo, PyYAML, pytest), tshark and
ccache, starts `make formal` in the background and runs `make lint`, `make elab`,
`make test`, `make coverage` and `make mutants` beside it at a lower priority. It prints the
core count, the load, the time of each step and the compiler cache's hits. `make test`
starts the testbench builds first, then the longest top-level cases, and ends with the unit
tests. The simulation builds carry coverage, so `make coverage` only merges and reports.
`make mutants` takes the verdicts without a mutant from `make test`, and its copies build
with the same flags, starting with the largest testbenches. The compiler cache is kept in
`$HOME/.cache/hfh-ccache`, outside the clone, so a later run on the same machine compiles
only the C++ that changed (`doc/ci.rst`). A run of `.ci/run` of the previous tree on a fresh
clone with HOME unset, on two cores of this machine with a cold compiler cache, passed in
7,163 s (see Known issues). On the eight cores of this machine with a warm compiler cache
this tree's run passed in 910 s: lint 37 s, elab 87 s, test 516 s, coverage 7 s and
mutants 93 s, then 168 s more for formal, which runs beside them. It used 5,164 CPU seconds
(user and system, `/usr/bin/time`), so two cores need at least 2,582 s for it. A run of the
tree before the last arbiter change, with less of the cache warm, used 7,829 CPU seconds. The tools used are Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, eqy, OpenROAD and rumur.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| In-order latency per byte, B and R carrying copies (`latency`) | 12 cycles | 9 cycles | `make latency` |
| Same, R and A carrying unique first copies (`unique_first_copies`) | 12 cycles | 9 cycles | `make latency` |
| Same, with and without VLAN, every message offset mod 8 (`vlan_offsets`) | 12 cycles | 8 cycles | `make latency` |
| Same, A, B and R headers completing in one cycle (`same_cycle_headers`) | 12 cycles | 12 cycles | `make latency` |
| Same, a channel that leaves hold and returns to its direct lane (`latency_hold_return`) | 12 cycles | 9 cycles | `make latency` |
| First rebuilt word after the k-th position, one block (`fec_first_beat`) | 64 cycles | 26 cycles | `make fec-figures` |
| Same, three blocks completing within 3 cycles while a fourth is rebuilt (`fec_first_beat_four`) | 64 cycles | 54 cycles | `make fec-figures` |
| Same, with 14 to 15 erased data positions per block (`fec_first_beat_worst`) | 64 cycles | 63 cycles | `make fec-figures` |
| Slow path, 1,478 columns at n = 64, k = 48 (`kes_era_slow_path`) | 9,000 cycles | 6,885 cycles | `make fec-figures` |
| Slow path, two blocks at n = 64, k = 48 closed in one cycle, close to first rebuilt word (`fec_slow_two_blocks`) | 9,000 cycles | 6,898 and 13,773 cycles (misses) | `make fec-figures` |
| First request beat after the gap unit's decision, four channels declared together (`request_latency`) | 32 cycles | 16 cycles | `make request-latency` |
| Same on the gap and request units, 56 requests in bursts with `REQ_RATE` 0 (`req_latency`) | 32 cycles | 25 cycles | `make req-latency` |
| Ordering protocol model, two lines, 3-bit sequences | no error, under 5 minutes | no error, 6,818,297 states, 156 s | `make model` |
| Arbiter pipeline model, with heartbeats, diversions and first-packet promotion | no error, under 5 minutes | no error, 4,428,670 states, 282 s (before the lost shadow reports) | `make model` |

Latency is measured per byte, from the input handshake of the beat that brought it to the
output handshake of the beat that carries it, with the output ready. The three-lane burst
case meets the target with no cycle to spare.

The FEC figures are measured on `hfh_fec` with the receiver's 3 cycles added, from the
input handshake of the last beat of the position that completes the block's k-th to the
first rebuilt word leaving the dot-product datapath of `hfh_fix`. The worst case has one
cycle of margin. It was constructed by hand and not found by a search. The slow-path
figure runs from the job record into `hfh_era` to the last column written back, and
leaves out the time `hfh_syn` takes from the close to the job. The two-block figure runs
from the cycle the block is closed by its `BLOCK_TIMEOUT` or `FEC_SETTLE` to its first
rebuilt word leaving `hfh_fix`. The request figures run
from the gap unit's decision, an internal pulse that the testbench probes, to the first
beat of the request frame on `m_req`.

### Synthesis and timing

`make unit-timing UNIT=<module>` synthesizes one unit alone with the flow's own synthesis
step (the front end, ABC speed script, kept hierarchy and macros of `make synth`), buffers
high-fanout nets before placement, and times it at the slow corner at 2.78 ns with 50 ps of
uncertainty and the port delays of `syn/constraint.sdc` (a fifth of the period on every
port, taken from a launching flop's clock pin). Setup, recovery and removal are timed, the
reset release included. No wire load or placement is included, so every figure below is
optimistic by the wiring. Every row was measured on the RTL of this tree.

| Unit | Cells | Area (um^2), macros | Worst setup slack | Removal slack | Measured by |
| --- | --- | --- | --- | --- | --- |
| `hfh_rx` | 27,524 | 3,321 | +1,062.5 ps | -29.5 ps | `make unit-timing UNIT=hfh_rx` |
| `hfh_msg` | 287,483 | 64,347, 96 macros 26,418 | +30.9 ps | +4.5 ps | `make unit-timing UNIT=hfh_msg` |
| `hfh_csr` | 116,312 | 15,492 | +1,336.5 ps | +39.1 ps | `make unit-timing UNIT=hfh_csr` |
| `hfh_gap` | 38,333 | 7,164, 10 macros 2,752 | +616.0 ps | +5.6 ps | `make unit-timing UNIT=hfh_gap` |
| `hfh_req` | 9,644 | 1,883, 2 macros 550 | +1,441.0 ps | +5.0 ps | `make unit-timing UNIT=hfh_req` |
| `hfh_hold_store` | 84,048 | 105,493, 56 macros 94,665 | +562.7 ps | -30.2 ps | `make unit-timing UNIT=hfh_hold_store` |
| `hfh_era` | 39,218 | 4,877 | +1,452.4 ps | -23.1 ps | `make unit-timing UNIT=hfh_era` |
| `hfh_kes` | 153,678 | 20,104 | +1,309.4 ps | -29.5 ps | `make unit-timing UNIT=hfh_kes` |
| `hfh_fix` | 78,838 | 19,875, 36 macros 9,907 | +1,102.2 ps | +4.5 ps | `make unit-timing UNIT=hfh_fix` |
| `hfh_syn` | 312,403 | 77,273, 137 macros 34,766 | +840.5 ps | +39.1 ps | `make unit-timing UNIT=hfh_syn` |
| `hfh_hold` | 540,264 | 223,136, 301 macros 155,252 | +204.9 ps | +39.1 ps | `make unit-timing UNIT=hfh_hold` |
| `hfh_arb` | 1,026,308 | 108,631 | -724.7 ps | +39.1 ps | `make unit-timing UNIT=hfh_arb` |

Recovery slack is above +2,000 ps in every unit. The removal misses of up to 30.2 ps are
at the ideal clock, before clock tree synthesis, where `make pnr UNIT=hfh_req` met hold
after inserting hold buffers. The hold slacks that the reports print at the ideal clock
(down to -70 ps) are of the same kind.

- `hfh_arb` misses on a path from the resolution unit's promoted-entry flags through the
  count of a pending winner's good shadows to its shadow count registers (logic depth 86).
  The shadow marks of the promotion count are written a cycle after their decisions, so the
  decisions drive a few registers and not all 1,024 marks. The lost report's promotion bit is read from registers a cycle early, and the channel a
  lost report ends is compared with each stage 1 header in parallel, so neither lies in
  front of the header decisions any more. Those decisions are still made in turn for slots
  0 to 3 within the cycle, and that chain is the bulk of the next paths to the admission
  queues.
- `hfh_hold` meets the clock with +204.9 ps, on a path from the session store's push channel
  register through placement to the offer engine's link RAM. The offer engine picks its first
  two eligible channels from flops, and the channel entering placement only chooses between
  them. The release engine's finished records come from a copy of the queue head in flops.
  The parked-run table's state reaches the channel pipeline from stage 2 registers.
- `hfh_msg` meets the clock with +30.9 ps, on a path from a lane's input queue through the
  splitter's window and the cut-through offer to the scheduler's pick and the output
  register's data word. Every beat that bypasses the lane buffer's RAM is written to its
  head whether the pick takes it or not, so the head's pointers no longer wait for the pick.

`make synth` of the whole design, on an earlier RTL, finished in 5,711 s (Yosys 61 minutes at 6.3 GB; the
flow's synthesis report 31 minutes at 13.8 GB): 2,430,691 cells and 489,158 um^2, of which
85,328 um^2 are sequential. `make timing` on that netlist gives a worst setup slack of
-1,120.7 ps and a total of -3,935,870.5 ps. The units that miss are the same three:
`hfh_arb` (-1,120.7 ps, admission queues), `hfh_hold` (-483.0 ps) and `hfh_msg`
(-293.0 ps, lane heads). Every other unit has at least +600.9 ps (`hfh_gap`) in the whole
design. The table of every unit's worst path is in `build/syn/timing.rpt`.

### Layout

`make pnr UNIT=<module>` lays out one unit with the stock OpenROAD flow for ASAP7 from
`syn/config.mk`, `syn/units/<module>.mk` and `syn/constraint.sdc`, and `make layout-table`
prints every unit's figures (`doc/layout.rst`). No unit has passed yet. `make pnr UNIT=hfh_req`
routed the request unit with every net routed and no router DRC violation, and met setup at
both corners and hold at WC, but missed hold at BC by 13.8 ps, on the path from the input
`gap_req_channel[2]` to the register-file macro of `u_last_start`, so it fails. Why the hold
repair left that path has not been analysed.
`make pnr UNIT=hfh_rx` placed the radio receiver (33,442 cells, 22% of a 130 um die,
+676.3 ps setup slack after placement) and met hold at clock tree synthesis with 937 hold
buffers. Global routing ended at +589.7 ps, and detailed routing was stopped at 60% of its
first iteration with 3,488 violations and 10.3 GB of memory, beside other runs.

| Unit | Size | Die (um) | Cells | Std-cell area (um^2) | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | All routed | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `hfh_req` | 64 channels, 8 profiles | 70.8 x 70.8 | 13,517 and 2 macros | 1,612 | 46% | +1,006.7 ps | +29.1 ps | +1,375.8 ps | -13.8 ps | 0 | yes | fails on BC hold (`make pnr UNIT=hfh_req`) |

## Verification

- Unit testbenches (`dv/unit/`) and bound SystemVerilog checkers on every unit
  (`dv/checkers/`), on in every test. Independent references, written from the
  specification by someone other than the unit's designer: the FEC units against the
  Python reference of `dv/fec` and reedsolo, `hfh_hold` (with its store) and `hfh_gap`
  against a model of the arbiter and the gap rules, the arbiter (line decisions, hold
  ports, diversions and rebuilt packets) against `arb_ref_pkg` with the testbench playing
  the hold and message units, `hfh_msg`'s diversion marks against its Python model, and
  `hfh_csr` against every register of the map. The other tests of `hfh_req`, `hfh_rx` and
  `hfh_msg`, and the smoke tests in `dv/unit/*_smoke`, are their designers' own.
- Top-level scenarios (`dv/tests/cases/`, 133 cases) run through the line, APB, sink,
  recovery server and request bus-functional models and are checked against the Python
  transaction-level model (`dv/tlm/`) under the ordering rules with the hold store:
  sequence order, duplicates, gap flags, session switches, shadows, ranges, releases,
  requests and replies, every counter read back, and tshark checks of every request
  frame. The FEC cases bind every rebuilt message to a packet decoded by the reference.
- `make formal` proves the arbiter's checker properties with two lines, two channels and
  one-byte sequences. Its harness plays the hold side (up to two held or shadow packets
  per line, offers and range releases, a handle per line withheld while in use) and
  lanes 0, 1 and 5 the way the message unit does. Engine abc pdr proves 44
  assertions unbounded, and a bounded run (abc bmc3, depth 16) checks the others with
  those as assumptions, together with covers of the cases that matter (a winner failing
  with a shadow held, promotion, a cancel after a partial skip, a range becoming real, a
  release racing a diversion), each reported with the step at which it is first reached.
  The harness assumptions run again as concurrent assertions in the arbiter's unit and
  top-level tests (`dv/checkers/hfh_arb_prop_chk.sv`). The rule of the harness that hold
  offers a packet again only after the answer to its last offer (`a_env_offer_once`) is an
  assumption of the bounded run, because the harness may reuse a freed handle sooner than
  hold can. The harness drives no lost shadow report (Known issues). In the `.ci/run` of
  this tree 44 of 44 assertions were proven unbounded and 45 of 45 held in steps 0 to 15,
  with every cover reached (listed in doc/arb.rst).
- Coverage: `make coverage` merges the per-test coverage of `make test` and reports Verilator
  line and branch coverage per unit with the hit counts of the cover points
  (`doc/coverage.rst`; exclusions with their reasons in `dv/coverage_exclusions.tsv`).
  The target is 90% of lines and of branches per unit, and `make coverage` fails below
  it. In the `.ci/run` of this tree every unit met it, with 99.3% of lines and 98.5% of
  branches in all and `hfh_gap` lowest at 90.9% of lines. A test listed in `dv/known_issues.txt` excuses its missing data only when its
  verdict matches its row. Verilator counts a line only where a statement block opens, so continuous
  assignments count only through their `?:` arms, and toggle, expression and FSM coverage
  are not collected.
- `make mutants` runs the mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs
  applied to copies) for the units listed in the Makefile. Rows are never removed unless
  their line is gone, and a row whose line moved keeps its id and text. Rows proven
  equivalent by eqy are listed in `dv/mutants/equivalent.tsv` with the SHA-256 of the
  files each proof read, and they are not simulated while that digest matches the tree.
  A row whose proof inputs changed, or whose digest is missing, fails `make mutants` with
  the command that runs its proof again, and `make mutants-prove` reruns every proof. Two rows are waived with reasons in
  `dv/mutants/waivers.tsv`.

## Known issues

Tests that fail are kept in the suite and listed in `dv/known_issues.txt` with their
reason. Open items:

- CI does not meet its 90-minute aim on two cores. `.ci/run` of the previous tree, on a
  fresh clone with HOME unset, a cold compiler cache and `taskset -c 6,7` on this machine,
  passed in 7,163 s (119 minutes): tools 14 s, lint 113 s, elab 139 s, test 5,880 s,
  coverage 10 s and mutants 1,007 s, with formal beside them for 1,379 s. That is 37 s
  inside the 120-minute limit, and this tree adds tests, so a 2-core run of it is expected
  to pass the limit. In that run the top-level cases took 5,476 s of simulation, the
  longest `heartbeat_span_copy` at 227 s, and the top-level testbench took about 10
  minutes of the two cores to build. This tree has not been run on two cores. A profile of
  `random_soak` put 23% of a top-level case's simulation in the bit-level prefix carries of
  `hfh_arb_cmp`, now written as whole words per level (a Yosys SAT check proved the two
  forms equal, and eight instances simulated 2 million cycles in 2.5 CPU s against 25.5 s).
  The saving on a whole CI run has not been measured, and `doc/ci.rst` (Two cores)
  extrapolates the tree before that change at 7,150 to 7,300 s.
- `top_admit_queue_full` and `top_fix_admit_queue` fail on their cover points. Hold
  withholds a source's ready handle while its lane owes five admission reports
  (doc/hold.rst, Source registers), and the hold unit tests reach this. From the ports it
  cannot be reached on lanes 0 to 3: a lane diverts any message that starts while 12 input
  beats wait, so at most two direct packets of a line wait for their report (reasoning in
  `dv/tests/cases/admit_queue_full.yaml`). The rebuilt source presents its next header only
  after the fix lane has reported the one before, so it owes at most one.
- Promotion of a failed first packet's shadow (doc/arb.rst, Status). The arbiter counts at
  most 7 good shadows that no entry tracks, so with more than 7 the loss of 7 ends the
  promotion while others are still kept, and their messages are lost without the gap flag. A
  packet that shadows a second first packet in its life is counted once. Found by reasoning
  and not simulated: a count and tentative marks of one channel meet only through races in
  one cycle, and the lost drop of a promoted entry does not read the count. The top-level
  case `promote_offer_shadow_lost` reaches an offer answered `SHADOW` through a full shadow
  table, with the survivor decided `SHADOW` at its header; a copy decided `HOLD` at its
  header and then answered `SHADOW` to an offer while a first packet is pending is reached
  only by the arbiter unit tests `arb_promote_offered` and `arb_lost_offered`.
- A promotion whose held first packet fails with no shadow in the same cycle as a good check
  of a waiting new session leaves the channel without state but with its switch draining,
  until the next first packet resets it (found by reasoning, not simulated). The arbiter
  reference does not model the pending session flag of a first packet diverted while a
  switch waits, and the top-level model of an ideal device (`dv/tlm/synth.py`) does not
  model packets of another session during a promotion.
- Hold keeps four ranges and up to 60 parked runs per channel, so it keeps received packets
  across up to 64 holes beyond E, the most that FEC of four blocks in flight can fill. The
  parked table takes 139 of hold's 301 macros (64 rows of 8,883 bits). A shared pool of about
  64 runs tagged with their channel would need about 9.5 kbit of flops instead, but would
  share the bound among channels, so holes of plain loss on one channel could take runs that
  another channel's blocks need. The specification does not say which packets are dropped
  when a held packet that is not a shadow takes the highest segment's slot while the channel
  has 60 runs, and no test reaches that case. The forced release of the oldest real range when a packet is parked in a new hole
  spares a range that waits for FEC, is requested or is marked by an FEC failure, but can
  still take one inside its skew window or the lower half of a split range. After an FEC
  failure the parked holes become ranges four at a time, each group with its own skew window
  and FEC wait, and a segment that is parked and placed again starts its timers again
  (Interface specification, Ranges). Beside a full parked table, a shadow that needs a
  segment drops the channel's highest segment, and `HOLD_DROP` counts that once, not once
  per packet. The hold unit test `hold_park_runs` fills the 60 runs of a channel, drops a
  sixty-first and joins two runs with one packet. No top-level case has more than 56 holes
  beyond E (`fec_holes_four_blocks`), because the radio sender times a block's parity from its
  last data packet, and no directed test sends a packet that reaches past the run above it.
- A received packet that hold drops opens its range only when a later packet of the channel
  is held, so until then its messages are missing without the gap flag. The top-level
  model's bound on `HOLD_DROP` leaves out rebuilt packets that hold drops, and the checker
  leaves out copies decided within 16 cycles of their winner's check when it works out which
  shadow must be promoted, so a fault inside that margin is not caught. The model times the
  earliest release of a hole from when the hole opened, not from when a parked hole became a
  range, and does not check whether the range that a new parked hole releases waits for a
  reply, so it is looser than the specification there.
- `hfh_arb` misses 360 MHz before wiring by 724.7 ps (`make unit-timing UNIT=hfh_arb`, see
  Synthesis and timing), and the whole design missed by 1,120.7 ps in `make timing` on an
  earlier RTL. `hfh_arb` measured -792.9 ps on the RTL before the shadow marks and the
  promotion's session step. Its four header decisions of a cycle are still made in turn.
- `make synth` takes 95 minutes here: Yosys 61 minutes at 6.3 GB, then the flow's
  synthesis report 31 minutes at 13.8 GB, so it needs a machine with about 14 GB free.
- Unit figures put 20% of the period on every input port, including ports that another
  unit drives from a flop, so paths that start at a port are pessimistic.
- The arbiter pipeline model (`model/arb_pipe.m`) covers heartbeats, diversions and
  first-packet shadows with promotion, but not hold's lost shadow reports, and the formal
  harness ties those reports off. A model with the reports and a liveness property that a
  promotion ends did not fit five minutes (no error in 6,330,000 states, stopped after
  6,233 s beside other runs). A harness that played the reports found its assertion that a
  channel of which hold keeps nothing leaves promotion (`a_promote_ends`) failing at step
  11 on both channels, and its own rule that a report names a live shadow failing at step
  14. Neither trace has been analysed, and neither change was kept. `model/ordering.m` has no heartbeats,
  diversions or resets, and the promotion started by a diversion is in neither model.
- The bounded run of `make formal` stops at depth 16, because each step about doubles its
  time, and the covers and any assertion abc pdr does not prove are checked only to that
  depth. The harness drives lines A and B only, no rebuilt headers, no offers of a
  diverted packet's rest and one-byte sequences.
- Coverage counts Verilator's line and branch points only (`doc/coverage.rst`). An `if`
  without `else` has no point for the path that skips it, and continuous assignments
  without `?:` carry no point.
- Hold forces the release of a channel's oldest real range when a placed packet ends a
  quarter of the sequence space or more beyond E. A single packet that spans more than a
  quarter of the space is not covered.
- The request target holds for up to five requests decided in consecutive cycles, or
  eight channels on one slot. A larger burst misses 32 cycles, because each 62-byte
  frame takes 8 cycles on the port. This is worked out, not simulated beyond four.
- The slow path decodes one block at a time. Of two blocks that close in the same cycle,
  the second waits a whole decode and its first rebuilt word leaves 13,773 cycles after
  its close (`fec_slow_two_blocks`, the first block takes 6,898), so it misses the
  9,000-cycle target. Three or four slow blocks closing a few cycles apart would wait two
  or three decodes (about 20,000 to 27,000 cycles, estimated, not simulated). Starting the
  next block while the previous one drains saves about 160 cycles, so meeting the target
  needs about twice the decode rate.
- `fec_first_beat_worst` meets the 64-cycle target with one cycle of margin.
- `hfh_syn` places neighbour copies by 32 sequence bits without the session, does not
  watch the recovery line, and gets at most 16 suspect rows per slot and 8 ring records
  per line. Its single engine falls behind when three lines add at line rate. A copy then
  enters the syndromes whole or not at all, and a dropped copy's position returns to
  empty, so another line's copy is added or the job erases it (`syn_overrun_refill`,
  `syn_overrun_erasure`, `syn_overrun_random_1` to `_3`). A copy placed while an earlier
  copy of its position is still adding stays unadded even if the earlier one is dropped
  later, and a drop that reaches a frozen slot leaves its position adding, so it is
  erased but never rebuilt. A line that stays a full ring behind loses each later copy
  until it pauses.
- A FEC failure report names only its channel, so `hfh_gap` also requests at once the
  ranges of the channel's other blocks that are real at the report or declared within 257
  to 512 cycles after it, and a range that became real after the report and is declared
  later still waits for FEC. Only request timing is affected.
- `hfh_arb.v`, `hfh_hold.v` and `hfh_top.v` are past 600 lines without blanks and comment
  lines, but are instances and connections with a few lines of glue. Seven more files are
  past 600 such lines and should be split: `hfh_arb_res.v` (1,049, with the good-shadow
  entries, the lost reports and the promotion counts), `hfh_hold_chan.v` (849),
  `hfh_hold_offer.v` (674), `hfh_hold_slots.v` (669), `hfh_arb_state.v` (634), `hfh_rx.v`
  (611) and `hfh_hold_place.v` (603).
- No unit passes `make pnr`: `hfh_req` routed with no DRC violation and met setup at both
  corners and hold at WC, but misses hold at BC by 13.8 ps (see Layout). No gate-level run
  exists.
- Found by reasoning or a bounded trace, not simulated: with one-byte sequences, a copy
  that lies more than half the sequence space behind E after a diversion moved E below a
  pending winner's record can be answered SHADOW past the record's end (the arbiter's
  assertion `a_shadow_after_d` checks only the lower bound); the arbiter's line 0 reads
  assume that `in_channel[0]` carries the candidate's or rebuilt header's channel when
  those are taken, which no assertion checks; hold drops the head of a packet whose store
  failure came after its placement only through a one-cycle race that no unit test
  reaches.
- Removal slack at the ideal clock is -30.2 ps in `hfh_hold_store` and down to -29.5 ps in
  `hfh_rx` and `hfh_kes` (`make unit-timing`). It is expected to close with hold buffers at
  clock tree synthesis, as hold did in `make pnr UNIT=hfh_req`, but no such unit has been
  laid out.
- Found by probes of the arbiter's unit testbench: with a changed random stream, the
  arbiter tests disagree with their reference on `arb_wake` after a follow report. With
  seed 23, `arb_random_2` sees the RTL raise a wake of a channel whose follow retired
  behind another channel's waiting diversion, where the reference expects none; with seed 47,
  `arb_random_reset` sees a wake one cycle later than the reference after a diversion queued
  behind two others, one a follow applied as leading. Earlier probes also saw the flags of a
  direct grant differ once (010 against 000). The committed seeds pass. Neither case was
  traced, and the rule on the follow wake is not settled. The reference's rule that a
  channel reset's completion cycle does not block the diversion write slot was written after
  reading the arbiter RTL, so it needs a check by a verifier who has not. `arb_random_lost`
  sends no lost report in its run, so lost reports are driven only by the directed
  `arb_lost_*` and `arb_lost_untracked` tests.
- Not checked: a store failure reported in the cycle a source register's `SHADOW` grant
  meets its winner's good result, and a shadow whose winner's result meets its move into the
  shadow table late in the placement path (the leak fixed at the source register has no
  test there).
- Found by reasoning, not simulated: a datapath reset waits
  without bound for a receiver whose MAC never ends its frame; where two lines' copies have
  the same bytes and timestamp, the top-level checker picks the copy by the recovered flag
  it sees, so a wrong recovered flag on such a copy is not caught.
