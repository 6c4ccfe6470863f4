# Hecho-FH feed handler

Hecho-FH is a market-data feed handler block in Verilog-2005. It takes venue multicast
on lines A and B, the radio line R and a recovery line, as 64-bit AXI4-Stream from
cut-through 10GbE MAC receivers, keeps sequence state for 64 channels, rebuilds lost
packets from the packet-level Reed-Solomon code of the radio line, and delivers each
channel's messages in order on one 64-bit AXI4-Stream output. It runs on one clock, with
a 360 MHz target on ASAP7, and is configured over APB.

```
 s_a   ─► hfh_rx ─┐ beats ─────────────────────────────► hfh_msg lane 0 ─┐
 s_b   ─► hfh_rx ─┤ beats ─────────────────────────────► hfh_msg lane 1 ─┤
 s_r   ─► hfh_rx ─┤ beats ─────────────────────────────► hfh_msg lane 2 ─┤
 s_rec ─► hfh_rx ─┤ beats ─────────────────────────────► hfh_msg lane 3 ─┼─► m_msg
                  │ headers, frame checks                      ▲         │  (TID = lane)
                  ├──────────────► hfh_arb ── decisions ───────┤         │
                  │                  ▲  ▲ └──── packet done ◄──┼─────────┘
                  │    rebuilt hdrs ─┘  └ req_chan_open        │ lane 4
                  └─► hfh_fec (syn, era, kes, fix) ── rebuilt ─┘
                           │ suspect rows ▲
                           └─► hfh_hold_store (256 KiB)
                  hfh_gap ──► hfh_req ──────────────────────────────────────► m_req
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
  dropped, partial overlaps skip their leading messages, and session changes are flagged.
- Late frame checks: a delivered packet whose frame check fails is retracted with a
  cancel record, and its channel returns to the state it had before it.
- Message splitting onto byte lane 0, one lane per source, interleaved beat by beat on
  the output with channel, sequence, arrival timestamp and flags in TUSER.
- FEC over GF(2^8) with n up to 64 and n - k up to 16 (`hfh_fec`): per-line staging
  rings, a per-channel position tracker with neighbour placement, four slots of 16
  syndromes per column accumulated at one beat per cycle, suspect copies kept in the
  hold store's memory, a fast path (erasure locator and Forney weights once per block,
  128 multipliers rebuilding 8 bytes a cycle) and a slow path (four inverse-free
  key-equation lanes with Chien search and Forney). Every rebuilt packet has its length
  and CRC-32 checked before the arbiter takes it as a fifth source on lane 4 with the
  recovered flag.
- APB registers with channel tables, profiles, the settings of the hold, gap, FEC and
  request units, a 64-bit time counter, every counter of the register map, stale-channel
  detection, interrupts, a software datapath reset that never cuts an output message or
  request frame, and per-channel reset. `sw/hfh_regs.h` is compared with the register
  map by `make lint`.

The hold unit is built and tested at unit level (`rtl/hold/`), but its ordering part is
not in the top level, because the arbiter's hold ports are not built. Its page store is
in the top level and keeps the FEC units' suspect rows. Until the ordering part is
wired, a packet that arrives beyond the expected sequence on an idle channel is
delivered at once with the gap flag, and a packet that would have to wait is dropped and
counted (`HOLD_DROP`). Rebuilt packets therefore usually arrive after the gap was
flagged and are dropped as duplicates. The gap unit (`hfh_gap`) and the request unit
(`hfh_req`) are in the top level, but without held packets there are no ranges, so no
request frame is sent. The interface specification lists this under Current release.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL per unit, `rtl/include/` localparams and register map, `rtl/hfh_top.f` file list |
| `sw/hfh_regs.h` | Register header for software |
| `dv/` | Unit testbenches, bound checkers, top-level testbench, Python model and stimulus, FEC reference (`dv/fec`), scenario cases, mutant table |
| `doc/` | Interface specification, microarchitecture, unit notes, design review, verification plans |
| `model/` | Murphi models of the ordering protocol |
| `syn/` | OpenROAD flow configuration, constraints and timing script for ASAP7 |

## Use

```
make lint elab test   # what CI runs, with make mutants
make latency          # 12-cycle in-order latency measurement
make fec-figures      # fast-path and slow-path FEC figures
make model            # rumur models of the ordering protocol (outside CI)
make mutants          # mutant table rows of units whose tests pass
make synth timing     # OpenROAD synthesis for ASAP7 and slow-corner data-pin timing
make formal           # bounded proof of the arbiter's checker properties (outside CI)
```

`.ci/run` installs the Python packages (scapy, reedsolo, PyYAML, pytest) and tshark,
then runs `make lint`, `make elab`, `make mutants` and `make test`. The tools used are
Verilator 5.052, slang, Yosys with `read_slang`, eqy, OpenROAD and rumur.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| In-order latency per byte, B and R carrying copies (`latency`) | 12 cycles | 9 cycles | `make latency` |
| Same, R and A carrying unique first copies (`unique_first_copies`) | 12 cycles | 9 cycles | `make latency` |
| Same, with and without VLAN, every message offset mod 8 (`vlan_offsets`) | 12 cycles | 8 cycles | `make latency` |
| Same, A, B and R headers completing in one cycle (`same_cycle_headers`) | 12 cycles | 12 cycles | `make latency` |
| First rebuilt word after the k-th position, one block (`fec_first_beat`) | 64 cycles | 26 cycles | `make fec-figures` |
| Same, three blocks completing within 3 cycles while a fourth is rebuilt (`fec_first_beat_four`) | 64 cycles | 54 cycles | `make fec-figures` |
| Same, with 14 to 15 erased data positions per block (`fec_first_beat_worst`) | 64 cycles | 63 cycles | `make fec-figures` |
| Slow path, 1,478 columns at n = 64, k = 48 (`kes_era_slow_path`) | 9,000 cycles | 6,885 cycles | `make fec-figures` |
| Request frame after the gap unit's decision (`req_retries`, request unit with the gap unit) | 32 cycles | 10 cycles | `make test TESTS=req_retries` |
| Ordering protocol model, two lines, 3-bit sequences | no error, under 5 minutes | no error, 6,818,297 states | `make model` |
| Arbiter pipeline model | no error, under 5 minutes | no error, 2,040,154 states | `make model` |

Latency is measured per byte, from the input handshake of the beat that brought it to the
output handshake of the beat that carries it, with the output ready. The three-lane burst
case meets the target with no cycle to spare. `make latency` also lists
`latency_hold_return` and `request_latency`, which need the hold unit at the top level
and have no figure yet, so the target reports a missing figure.

The FEC figures are measured on `hfh_fec` with the receiver's 3 cycles added, from the
input handshake of the last beat of the position that completes the block's k-th to the
first rebuilt word leaving the dot-product datapath of `hfh_fix`. The worst case has one
cycle of margin. It was constructed by hand and not found by a search. The slow-path
figure runs from the job record into `hfh_era` to the last column written back, and
leaves out the time `hfh_syn` takes from the close to the job. The request figure comes
from the request unit's own test with the gap unit driving it. At the top level no
request is sent yet.

Synthesis (`make synth`) of the design before the hold, gap, FEC and request units took
110 minutes with ABC's speed script and 74 with its area script. ABC on the arbiter's
channel state alone took 54 and 24 minutes of that (`hfh_arb_state`, 372,708 of 1,025,888
cells, 142,474 um^2 in all with the area script). `make timing` on that netlist gave a worst slack
of -851 ps at the slow corner, on a 64-deep priority chain in the arbiter's table reads.
The table reads and next-state logic were rewritten as indexed selects with one-hot
write enables since then. No synthesis of the current design has finished.

## Verification

- Unit testbenches (`dv/unit/`) and bound SystemVerilog checkers on every unit
  (`dv/checkers/`), on in every test. Independent references: the FEC units against the
  Python reference of `dv/fec` and reedsolo, `hfh_gap` and `hfh_hold` against references
  written from the specification, the arbiter's fifth source against its own model. The
  tests of `hfh_req`, `hfh_hold_store`, `hfh_csr` and the arbiter's line decisions are
  their designers' own.
- Top-level scenarios (`dv/tests/cases/`) run through the line, APB, sink, recovery
  server and request bus-functional models and are checked against the Python
  transaction-level model (`dv/tlm/`), including the invariants on sequence order and
  duplicates, and tshark checks of every request frame.
- `make formal` runs a bounded proof of the arbiter's checker properties with two lines,
  two channels and one-byte sequences. It passed at depth 22 (about 25 minutes) before
  the arbiter was split. After the split it found no counterexample up to step 17 and
  was stopped at step 18. It is not in CI.
- `make mutants` runs the mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs
  applied to copies) for the units listed in the Makefile. The table has 43 rows. Two
  rows of the arbiter left it because the arbiter's table reads were rewritten and their
  lines are gone. The rows of hfh_era, hfh_kes and hfh_req are in CI. The rows of hfh_syn
  and hfh_fix are not, because M38 and M42 survive every test of their units. Rows proven
  equivalent by eqy are listed in `dv/mutants/equivalent.tsv` and are not simulated, and
  `make mutants-prove` reruns their proofs. The rows of hfh_gap and hfh_hold are not drawn
  yet, because some of their unit tests fail.

## Known issues

Tests that fail are kept in the suite and listed in `dv/known_issues.txt` with their
reason. Open items:

- The arbiter's hold ports are not built, so the ordering part of `hfh_hold` is not in the
  top level. The 20 top-level cases of held packets, ranges and requests fail until it is
  (listed in `dv/known_issues.txt`), FEC rebuilds arrive too late to fill a gap, and
  `hfh_msg` keeps its `DIVERT_EN` parameter at 0 so that a full lane buffer cuts a packet.
- `top_fec_loss_all_lines`: two of four rebuilt packets are neither offered nor reported
  as failed. The cause is not found.
- The slow path decodes one block at a time. A second block that closes during a decode
  waits and misses the 9,000-cycle target (11,456 cycles in `kes_smoke`).
- No synthesis or timing figure of the current design. Designers flagged these paths:
  the arbiter's fix-source multiplexer in stage 0, the 18-term XOR of `hfh_fix`'s dot
  product, its combinational syndrome read address, and the store's suspect-row page
  lookup.
- `hfh_syn` places neighbour copies by 32 sequence bits without the session, does not
  watch the recovery line, and gets at most 16 suspect rows per slot and 8 ring records
  per line. Its single engine falls behind when three lines add at line rate.
- `hfh_gap` lets a FEC failure affect a channel's ranges for 256 to 512 cycles, and a
  force in the same cycle as a close of the same range is lost. Request frames start at
  least 15 cycles apart whatever `REQ_RATE` is.
- `hfh_msg_lane.v` (672 lines without blanks and comments) and `hfh_fix_sched.v` are past
  the 600-line guideline, mostly port connections and reset blocks.
- Mutants M38 (hfh_syn, a reset value of the placement pipeline) and M42 (hfh_fix, the
  generation bit of a position's syndrome reads) survive every test of their units.
- `hfh_gap` misses a force that comes two cycles after an event of its channel
  (`gap_force`). `hfh_hold` reports a wrong range when four packets are placed within a
  few cycles (`hold_five_ranges`), keeps 8 to 16 words after traffic stops
  (`hold_random_1`, `hold_random_2`), and the store's checker fires in the first cycle
  after a datapath clear (`hold_clear`).
- Mutant M22 (arbiter) is listed as equivalent from a proof on the arbiter before its
  split. Its rerun on the split arbiter (`make mutants-prove`) has not finished yet.
- Coverage is not measured, and formal is not in CI.
