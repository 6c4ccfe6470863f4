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
  its shadow takes its place.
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
make lint elab test       # what CI runs, with make formal and make mutants
make latency              # 12-cycle in-order latency measurement
make request-latency      # request frame after the gap unit's decision, top level
make req-latency          # the same on the gap and request units
make fec-figures          # fast-path and slow-path FEC figures
make model                # rumur models of the ordering protocol (outside CI)
make mutants              # mutant table rows of units whose tests pass
make unit-timing UNIT=m   # one unit synthesized alone, slow-corner timing before placement
make synth timing         # OpenROAD synthesis of the whole design and its timing
make formal               # bounded proof of the arbiter's checker properties
```

`.ci/run` installs the Python packages (scapy, reedsolo, PyYAML, pytest) and tshark,
then runs `make lint` and `make elab`, and `make mutants` and `make test` while `make formal`
runs beside them. The tools used are Verilator 5.052, slang, Yosys with `read_slang`,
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
| First request beat after the gap unit's decision, four channels declared together (`request_latency`) | 32 cycles | 16 cycles | `make request-latency` |
| Same on the gap and request units, 56 requests in bursts with `REQ_RATE` 0 (`req_latency`) | 32 cycles | 25 cycles | `make req-latency` |
| Ordering protocol model, two lines, 3-bit sequences | no error, under 5 minutes | no error, 6,818,297 states | `make model` |
| Arbiter pipeline model | no error, under 5 minutes | no error, 2,040,154 states | `make model` |

Latency is measured per byte, from the input handshake of the beat that brought it to the
output handshake of the beat that carries it, with the output ready. The three-lane burst
case meets the target with no cycle to spare.

The FEC figures are measured on `hfh_fec` with the receiver's 3 cycles added, from the
input handshake of the last beat of the position that completes the block's k-th to the
first rebuilt word leaving the dot-product datapath of `hfh_fix`. The worst case has one
cycle of margin. It was constructed by hand and not found by a search. The slow-path
figure runs from the job record into `hfh_era` to the last column written back, and
leaves out the time `hfh_syn` takes from the close to the job. The request figures run
from the gap unit's decision, an internal pulse that the testbench probes, to the first
beat of the request frame on `m_req`.

### Synthesis and timing

`make unit-timing UNIT=<module>` synthesizes one unit alone with the flow's slow-corner
RVT libraries (ABC at 2.78 ns), buffers high-fanout nets before placement, and times it at
2.78 ns with 50 ps of uncertainty and the port delays of `syn/constraint.sdc`. No wire
load or placement is included, so every figure below is optimistic by the wiring.

| Unit | Cells | Area (um^2) | Worst slack | Measured by |
| --- | --- | --- | --- | --- |
| `hfh_rx` | 24,454 | 2,953 | +697.9 ps | `make unit-timing UNIT=hfh_rx` |
| `hfh_msg` | 204,758 | 31,532 | +72.0 ps | `make unit-timing UNIT=hfh_msg` |
| `hfh_csr` | 93,551 | 13,813 | +1,281.9 ps | `make unit-timing UNIT=hfh_csr` |
| `hfh_gap` | 25,369 | 3,495 | +534.3 ps | `make unit-timing UNIT=hfh_gap` |
| `hfh_req` | 8,893 | 1,277 | +1,070.5 ps | `make unit-timing UNIT=hfh_req` |
| `hfh_hold_store` | 66,784 | 9,445 | +987.1 ps | `make unit-timing UNIT=hfh_hold_store` |
| `hfh_era` | 30,794 | 4,060 | +1,437.6 ps | `make unit-timing UNIT=hfh_era` |
| `hfh_kes` | 131,271 | 18,320 | +1,404.0 ps | `make unit-timing UNIT=hfh_kes` |
| `hfh_fix` | 61,316 | 8,415 | +519.8 ps | `make unit-timing UNIT=hfh_fix` |
| `hfh_syn` | 255,974 | 37,497 | +232.2 ps | `make unit-timing UNIT=hfh_syn` |

`hfh_hold` and `hfh_arb` have no figure (see Known issues). `make unit-timing UNIT=hfh_hold`
stopped at its 1,200-second synthesis limit in ABC mapping, and the run for `hfh_arb` was
stopped unfinished to free the machine.

`make synth` of the whole design does not finish on this machine. Its last run was stopped
after 54 minutes, when ABC on `hfh_arb_state` (the arbiter before its stage 1 rework)
reached 5.9 GB and the machine ran out of memory. The run before it ended the same way
after 1 h 46 min. An earlier run, of the design before the hold, gap, FEC and request
units, finished in 74 minutes with 1,025,888 cells and 142,474 um^2, and `make timing`
gave -851 ps on a 64-deep priority chain in the arbiter's table reads, which have since
been rewritten. No timing of the whole design exists.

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
- Top-level scenarios (`dv/tests/cases/`, 79 cases) run through the line, APB, sink,
  recovery server and request bus-functional models and are checked against the Python
  transaction-level model (`dv/tlm/`) under the ordering rules with the hold store:
  sequence order, duplicates, gap flags, session switches, shadows, ranges, releases,
  requests and replies, every counter read back, and tshark checks of every request
  frame. The FEC cases bind every rebuilt message to a packet decoded by the reference.
- `make formal` runs a bounded proof (depth 16, engine abc bmc3) of the arbiter's checker
  properties with two lines, two channels and one-byte sequences. Its harness plays the
  hold side with every source holding a handle and lanes 0 and 1 reporting admissions,
  diversions and follows the way the message unit does, with a lane's `msg_done` never
  ahead of its admission report. On the arbiter of this tree it passes (no counterexample in
  steps 0 to 15, 13 minutes on one core). CI runs it.
- `make mutants` runs the mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs
  applied to copies) for the units listed in the Makefile. Rows are never removed unless
  their line is gone, and a row whose line moved keeps its id and text. Rows proven
  equivalent by eqy are listed in `dv/mutants/equivalent.tsv` and are not simulated, and
  `make mutants-prove` reruns their proofs. Two rows are waived with reasons in
  `dv/mutants/waivers.tsv`.

## Known issues

Tests that fail are kept in the suite and listed in `dv/known_issues.txt` with their
reason. Open items:

- `arb_random_1` fails its own coverage check, which requires at least one range release
  to meet a diversion in flight. With seed 11 none does.
- `arb_random_skew` (seed 55) stops draining its held packets, while the design and
  `arb_ref_pkg` agree on every output. The testbench's hold model keeps more than 1,024
  packets under this load and then binds store handles that are still in use, which
  hold never does (doc/hold.rst, Handles), so check results and offers reach the wrong
  kept packet. The model must withhold the handle instead, so that the arbiter counts
  `HOLD_DROP`. No diversion was waiting when the drain stopped.
- `top_admit_queue_full` fails on its cover point. Hold withholds a source's ready handle
  while its lane owes five admission reports, so further packets of that line are dropped
  and counted `HOLD_DROP` (doc/hold.rst, Source registers). The hold unit tests reach this,
  but lanes 0 to 3 divert once 12 input beats wait, and no stimulus from the ports was
  found that makes a line owe more than two reports. The rebuilt-packet source, whose lane
  waits instead of diverting, is not driven there at the top either.
- Timing of the arbiter is not known at 64 channels. Its stage 1 was reworked: stage 0
  compare results and channel compares are registered, each header is decided from the
  state left by the earlier headers of its channel with one select per link, the header
  writes to the channel state are applied one cycle later from registered one-hot
  enables, and the serial compares use carry-save adders with Kogge-Stone carries.
  `make unit-timing UNIT=hfh_arb` has not finished on the reworked arbiter. A synthesis of
  the arbiter at 8 channels with the same script, outside any make target, gave +29.3 ps
  (admission report to a record end). At 64 channels the path from `quiesce` through the
  slot 0 select to the E read is expected to fail by about 110 ps, which is worked out,
  not measured. Before the rework a synthesis of the arbiter alone with the stock flow
  gave -765 ps on stage 1. `hfh_hold` has no figure either, because its synthesis does
  not finish within the 1,200-second limit of `make unit-timing`.
- `make synth` of the whole design does not finish here (see Synthesis and timing). No
  whole-design cell count, area or slack exists. The unit figures leave out wiring, and
  `hfh_msg` has the least margin of the units that pass (+72.0 ps, from `quiesce` through
  a lane's arriving beat and the splitter to the output register).
- Coverage is not measured and not in CI. A Verilator line-coverage build of `hfh_gap`
  alone took 11 minutes of C++ compilation, so a covered build of the whole design does
  not fit the CI time.
- `make formal` is bounded at depth 16, because each step takes about twice as long as
  the one before. Proofs of unbounded depth and of the other units do not exist.
- A first packet after a reset and a heartbeat that moved E take no shadows while their
  check is open, so copies behind them are dropped as duplicates.
- A first packet after a reset that its lane diverts at its first message loses its
  session flag. This is found by reasoning and not simulated.
- A line heartbeat beyond E can move E while a packet of the channel is in a lane. The
  diversion's E write undoes it, and the skipped span opens again as a range.
- Hold forces the release of a channel's oldest real range when a placed packet ends a
  quarter of the sequence space or more beyond E. A single packet that spans more than a
  quarter of the space is not covered.
- The request target holds for up to five requests decided in consecutive cycles, or
  eight channels on one slot. A larger burst misses 32 cycles, because each 62-byte
  frame takes 8 cycles on the port. This is worked out, not simulated beyond four.
- The slow path decodes one block at a time. A second block that closes during a decode
  waits and misses the 9,000-cycle target (11,456 cycles in `kes_smoke`). Starting the
  next block while the previous one drains saves about 160 cycles, so meeting it needs
  about twice the decode rate.
- `fec_first_beat_worst` meets the 64-cycle target with one cycle of margin.
- `hfh_syn` places neighbour copies by 32 sequence bits without the session, does not
  watch the recovery line, and gets at most 16 suspect rows per slot and 8 ring records
  per line. Its single engine falls behind when three lines add at line rate.
- A FEC failure report names only its channel, so `hfh_gap` also requests at once the
  ranges of the channel's other blocks that are real at the report or declared within 257
  to 512 cycles after it, and a range that became real after the report and is declared
  later still waits for FEC. Only request timing is affected.
- `hfh_arb.v` (1,021 lines without blanks and comments), `hfh_hold.v` (1,144) and
  `hfh_top.v` (967) are instances and connections with a few lines of glue. Every other
  RTL file is below 600 such lines.
- Five top cases (`counters_hold`, `dp_reset_request`, `chan_reset_inflight`,
  `hw_reset_request`, `release_divert_race`) are tuned to the present request, release or
  diversion timing, and their cover points fail if it moves.
