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
| In-order latency per byte | 12 cycles | pending | `make latency` |

## Known issues

See `dv/known_issues.txt` for tests that fail and are kept in the suite, each with its
reason. Open items:

- The hold store, gap unit, FEC units and request unit are not built (see above).
- No synthesis, timing or layout run has been made yet (`syn/` holds the configuration).
- Coverage, formal proofs and the full mutant run are not in CI yet.
