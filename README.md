# Hecho-FH feed handler

Hecho-FH is a market-data feed handler block in Verilog-2005. It takes venue multicast
on lines A and B, the radio line R and a recovery line, as 64-bit AXI4-Stream from
cut-through 10GbE MAC receivers, keeps sequence state for 64 channels, and delivers each
channel's messages in order on one 64-bit AXI4-Stream output. It runs on one clock, with
a 360 MHz target on ASAP7, and is configured over APB.

```
 s_a   ─► hfh_rx ─┐ beats ─────────────────────────► hfh_msg lane 0 ─┐
 s_b   ─► hfh_rx ─┤ beats ─────────────────────────► hfh_msg lane 1 ─┤
 s_r   ─► hfh_rx ─┤ beats ─────────────────────────► hfh_msg lane 2 ─┼─► m_msg
 s_rec ─► hfh_rx ─┤ beats ─────────────────────────► hfh_msg lane 3 ─┤  (TID = lane)
                  │ headers, frame checks                  ▲          │
                  └──────────────► hfh_arb ── decisions ───┘          │
                                     ▲ └──── packet done ◄────────────┘
 APB ◄──────────► hfh_csr (tables, profiles, time, counters, resets) ─► irq
 m_req (idle in this release)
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
- APB registers with channel tables, profiles, a 64-bit time counter, counters,
  interrupts, a software datapath reset that never cuts an output message, and
  per-channel reset.

The hold store, gap handling, FEC rebuild (syndromes, erasure locator, key equation,
correction) and the retransmission request unit are specified in `doc/interface.rst`
but not built yet. Until they are, a packet that arrives beyond the expected sequence on
an idle channel is delivered at once with the gap flag, and a packet that would have to
wait is dropped and counted (`HOLD_DROP`). The request output stays idle.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL per unit, `rtl/include/` localparams and register map, `rtl/hfh_top.f` file list |
| `sw/hfh_regs.h` | Register header for software |
| `dv/` | Unit testbenches, bound checkers, top-level testbench, Python model and stimulus, scenario cases |
| `doc/` | Interface specification, microarchitecture, unit notes, design review, verification plan |
| `model/` | Murphi models of the ordering protocol |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Use

```
make lint elab test   # what CI runs, with make mutants
make latency          # 12-cycle in-order latency measurement
make model            # rumur models of the ordering protocol (outside CI)
make mutants          # mutant table rows of units whose tests pass
```

`.ci/run` installs the Python packages (scapy, reedsolo, PyYAML, pytest) and tshark,
then runs `make lint`, `make elab`, `make mutants` and `make test`. The tools used are
Verilator 5.052, slang, Yosys with `read_slang`, and rumur.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| In-order latency per byte, B and R carrying copies (`latency`) | 12 cycles | 9 cycles | `make latency` |
| Same, R and A carrying unique first copies (`unique_first_copies`) | 12 cycles | 9 cycles | `make latency` |
| Same, with and without VLAN, every message offset mod 8 (`vlan_offsets`) | 12 cycles | 8 cycles | `make latency` |
| Same, A, B and R headers completing in one cycle (`same_cycle_headers`) | 12 cycles | 12 cycles | `make latency` |
| Ordering protocol model, two lines, 3-bit sequences | no error, under 5 minutes | no error, 6,818,297 states | `make model` |
| Arbiter pipeline model | no error, under 5 minutes | no error, 2,040,154 states | `make model` |

Latency is measured per byte, from the input handshake of the beat that brought it to the
output handshake of the beat that carries it, with the output ready. The first three
cases pass with margin. The three-lane burst case meets the target with no cycle to
spare, and three lines of unique short messages sustained at line rate exceed the
output's bandwidth, so no latency can be bounded for them.

Not measured yet: timing and area on ASAP7, the FEC, hold and request figures (units
not built), and coverage. One `make synth` run produced a netlist after about an hour of
Yosys and ABC, then stopped reading the constraints, which have been fixed since, so no
synthesis figure exists.

## Verification

- Unit testbenches for every unit (`dv/unit/`), each with an independent reference, and
  bound SystemVerilog checkers on every unit (`dv/checkers/`), on in every test.
- Top-level scenarios (`dv/tests/cases/`) run through the line, APB, sink and request
  bus-functional models and are checked against the Python transaction-level model
  (`dv/tlm/`), including the invariants on sequence order and duplicates.
- `make formal` runs a bounded proof of the arbiter's checker properties with two lines,
  two channels and one-byte sequences. It passed at depth 22 (about 25 minutes). It is
  not in CI yet.
- `make mutants` runs the mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs
  applied to copies) for the units listed in the Makefile. All 30 rows run in CI: 26 are
  killed by their tests and 4 were proven equivalent by eqy. Those 4 are listed in
  `dv/mutants/equivalent.tsv` and are not simulated, and `make mutants-prove` reruns
  their proofs (6 to 15 minutes each).

## Known issues

Tests that fail are kept in the suite and listed in `dv/known_issues.txt` with their
reason. Open items:

- The hold store, gap unit, FEC units and request unit are not built (see Features), so
  packets that must wait are dropped and flagged as gaps.
- No synthesis or timing run of the full design has finished. The arbiter's stage-1
  decision path (about 40 cells deep) and the message unit's cut-through path are the
  likeliest timing problems at 360 MHz.
- The arbiter's unit reference model was written by the arbiter's designer. The
  top-level model was written from the specification alone.
- Coverage is not measured, and formal is not in CI.
