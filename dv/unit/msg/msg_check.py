#!/usr/bin/env python3
"""Compare a hfh_msg unit run with the reference model and write its verdict."""
import argparse
import json
import pathlib
import sys
from collections import defaultdict

from msg_model import ACT_DIRECT, OU_CANCEL, OU_GAP, LaneModel, user_text

EV_CANCEL = 4
EV_GAP = 5
EV_OVERFLOW = 7
EV_MALFORMED = 8
EV_MESSAGE = 12

# The unit's share of the 12-cycle target: 3 cycles in the receiver and 2 in the arbiter
# come before it.
LATENCY_BUDGET = 12 - 3 - 2


class Observed:
    def __init__(self, tid, user, data, cycles):
        self.tid = tid
        self.user = user
        self.data = data
        self.cycles = cycles  # output handshake cycle of each beat
        self.expect = None

    def describe(self):
        return f"tid {self.tid} len={len(self.data)} {user_text(self.user)} at {self.cycles[0]}"


class Failure(Exception):
    pass


def load_outputs(path, quiesce):
    """Split output beats into transfers per TID and phase."""
    phase = 0
    partial = defaultdict(list)
    found = {0: defaultdict(list), 1: defaultdict(list)}
    for line in path.read_text().splitlines():
        parts = line.split()
        if parts[0] == "R":
            for tid, beats in partial.items():
                if beats and quiesce:
                    raise Failure(f"tid {tid} message cut by the datapath reset at {parts[1]}")
            partial = defaultdict(list)
            phase = 1
            continue
        cycle, tid, keep, last, user, data = (int(parts[0]), int(parts[1]), int(parts[2], 16),
                                              int(parts[3]), int(parts[4], 16), int(parts[5], 16))
        partial[tid].append((cycle, keep, last, user, data))
        if last:
            beats = partial.pop(tid)
            users = {b[3] for b in beats}
            if len(users) != 1:
                raise Failure(f"tid {tid} TUSER changes inside a message at {cycle}")
            payload = b""
            for index, (_, bkeep, blast, _, bdata) in enumerate(beats):
                count = bin(bkeep).count("1")
                if bkeep != (1 << count) - 1 or (not blast and bkeep != 0xFF):
                    raise Failure(f"tid {tid} bad TKEEP {bkeep:02x} at {beats[index][0]}")
                payload += bdata.to_bytes(8, "little")[:count]
            found[phase][tid].append(Observed(tid, beats[0][3], payload, [b[0] for b in beats]))
    for tid, beats in partial.items():
        if beats:
            raise Failure(f"tid {tid} ends inside a message")
    return found


def same(obs, exp):
    return obs.user == exp.user and obs.data == exp.data


def run(args):
    base = pathlib.Path(args.dir)
    spec = json.loads((base / "expect.json").read_text())
    cfg = spec["config"]
    packets = spec["packets"]
    for pkt in packets:
        pkt["payload"] = bytes.fromhex(pkt["payload"])
    status = {}
    for line in (base / "status.txt").read_text().splitlines():
        key, _, value = line.partition(" ")
        status[key] = value
    if not status.get("status", "").startswith("PASS"):
        raise Failure(f"testbench: {status.get('status', 'no status')}")
    quiesce = bool(cfg.get("quiesce_at"))
    two_phase = quiesce or bool(cfg.get("reset_at"))
    flexible = bool(cfg.get("flexible"))
    observed = load_outputs(base / "out.txt", quiesce)

    in_cycle = {}
    for line in (base / "in.txt").read_text().splitlines():
        cycle, lane, index = map(int, line.split())
        in_cycle[(lane, index)] = cycle
    checks = defaultdict(list)
    for line in (base / "ctrl_log.txt").read_text().splitlines():
        cycle, lane, kind, phase = map(int, line.split())
        if kind == 1:
            checks[(phase, lane)].append(cycle)
    dones = defaultdict(list)
    for line in (base / "done.txt").read_text().splitlines():
        cycle, lane, channel, phase = map(int, line.split())
        dones[(phase, lane, channel)].append(cycle)
    admits = defaultdict(list)
    for line in (base / "admit.txt").read_text().splitlines():
        cycle, lane, divert, index, channel, follow, phase = map(int, line.split())
        admits[(phase, lane)].append((cycle, divert, index, channel, follow))
    events = {0: None, 1: None}
    for line in (base / "status.txt").read_text().splitlines():
        if line.startswith("events "):
            values = [int(v) for v in line.split()[1:]]
            events[values[0]] = values[1:]

    report = []
    latency_byte = []
    latency_beat = []
    for phase in ((0, 1) if two_phase else (0,)):
        prefix = two_phase and phase == 0
        mode = "prefix" if prefix else ("flexible" if flexible else "exact")
        model = LaneModel()
        cursor = defaultdict(int)
        stream = observed[phase]

        def observe(msg):
            items = stream[msg.lane]
            at = cursor[msg.lane]
            if at < len(items) and same(items[at], msg):
                items[at].expect = msg
                cursor[msg.lane] += 1
                return True
            return False

        phase_packets = sorted((p for p in packets if p["phase"] == phase),
                               key=lambda p: (p["dec_cycle"], p["lane"]))
        clears = [c for c in cfg.get("chan_clear", []) if c[0] == phase]
        stopped = set()
        transfers = defaultdict(list)  # (lane, packet) -> matched observed transfers
        steps = [(p["dec_cycle"], 0, p) for p in phase_packets]
        steps += [(c[1], 1, c[2]) for c in clears]
        for _, kind, item in sorted(steps, key=lambda s: (s[0], s[1])):
            if kind == 1:
                model.chan_clear(item)
                continue
            pkt = item
            lane = pkt["lane"]
            if lane in stopped:
                continue
            result = model.packet(pkt, observe, allow_cut=(mode == "flexible"),
                                  prefix_ok=prefix, retract=prefix and quiesce)
            if result == "stop":
                stopped.add(lane)
            elif result != "ok":
                items = stream[lane]
                at = cursor[lane]
                got = items[at].describe() if at < len(items) else "nothing"
                raise Failure(f"phase {phase} lane {lane} packet {pkt['index']} "
                              f"transfer {at}: unexpected {got}")
        for lane, items in stream.items():
            if cursor[lane] != len(items):
                raise Failure(f"phase {phase} tid {lane}: {len(items) - cursor[lane]} extra "
                              f"transfers, first {items[cursor[lane]].describe()}")
            for item in items:
                transfers[(lane, item.expect.packet)].append(item)

        if prefix:
            # Nothing but a cancel record may start on the output after the quiesce point.
            limit = cfg.get("quiesce_at", 0) + 1
            for lane, items in stream.items():
                for item in items:
                    if quiesce and item.cycles[0] > limit and not (item.user >> OU_CANCEL) & 1:
                        raise Failure(f"tid {lane} message started at {item.cycles[0]} after "
                                      f"quiesce at {cfg['quiesce_at']}")
            for lane, channel in cfg.get("prefix_diverts", []):
                if not any(a[1] and a[3] == channel for a in admits.get((phase, lane), [])):
                    raise Failure(f"phase {phase} lane {lane} diverted no packet of channel "
                                  f"{channel}, the test needs one")
            report.append(f"phase {phase}: prefix of {sum(len(v) for v in stream.values())} "
                          f"transfers matched")
            continue

        # Events
        got = events[phase]
        msgs = [i for v in stream.values() for i in v if not (i.user >> OU_CANCEL) & 1]
        cancels = [i for v in stream.values() for i in v if (i.user >> OU_CANCEL) & 1]
        want = {
            EV_MESSAGE: len(msgs),
            EV_CANCEL: len(cancels),
            EV_GAP: sum((i.user >> OU_GAP) & 1 for i in msgs),
        }
        if mode == "exact":
            want[EV_OVERFLOW] = model.overflow
            low = model.malformed
            high = model.malformed + model.maybe_malformed
            if not low <= got[EV_MALFORMED] <= high:
                raise Failure(f"phase {phase} MSG_MALFORMED counted {got[EV_MALFORMED]}, "
                              f"expected {low} to {high}")
        for ev, value in want.items():
            if got[ev] != value:
                raise Failure(f"phase {phase} event {ev}: counted {got[ev]}, expected {value}")
        if mode == "flexible":
            cuts = got[EV_OVERFLOW] + got[EV_MALFORMED]
            if not (model.overflow + model.malformed <= cuts <=
                    model.overflow + model.malformed + model.maybe_malformed):
                raise Failure(f"phase {phase} cut packets: counted {cuts}, expected "
                              f"{model.overflow + model.malformed}")
            if model.overflow + model.malformed == 0 and cfg.get("need_cuts", 1):
                raise Failure("no packet was cut, the test did not reach overflow")

        # Admission reports: one per direct packet of each lane, in packet order
        expected_admits = defaultdict(list)
        for item in model.admits:
            expected_admits[item[0]].append(item)
        lanes = {k[1] for k in admits if k[0] == phase} | set(expected_admits)
        for lane in sorted(lanes):
            got_admits = admits.get((phase, lane), [])
            want_admits = expected_admits.get(lane, [])
            if len(got_admits) != len(want_admits):
                raise Failure(f"phase {phase} lane {lane}: {len(got_admits)} admission reports "
                              f"for {len(want_admits)} direct packets")
            for (cycle, divert, index, channel, follow), want in zip(got_admits, want_admits):
                _, packet, want_channel, want_divert, low, high, want_follow = want
                if (channel != want_channel or divert not in want_divert or
                        not low <= index <= high or follow != want_follow):
                    raise Failure(f"lane {lane} packet {packet}: admission at {cycle} divert "
                                  f"{divert} follow {follow} index {index} channel {channel}, "
                                  f"expected divert {want_divert} follow {want_follow} index "
                                  f"{low} to {high} channel {want_channel}")
        # Outcomes the directed tests ask for
        for pkt in phase_packets:
            role = pkt.get("role")
            if role is None:
                continue
            got_outcome = model.outcomes.get((pkt["lane"], pkt["index"]), "none")
            if got_outcome != role:
                raise Failure(f"lane {pkt['lane']} packet {pkt['index']} channel "
                              f"{pkt['channel']} epoch {pkt.get('epoch', 0)}: {got_outcome}, "
                              f"the test expects {role}")
        admitted = sum(len(v) for v in expected_admits.values())
        follows = sum(1 for k, v in admits.items() if k[0] == phase for a in v if a[4])
        diverted = sum(1 for k, v in admits.items() if k[0] == phase for a in v if a[1])

        # Done pulses: one per direct packet, each after its packet finished
        direct = defaultdict(list)
        for pkt in phase_packets:
            if pkt["action"] != ACT_DIRECT:
                continue
            lane = pkt["lane"]
            number = sum(1 for p in phase_packets if p["lane"] == lane and
                         p["action"] == ACT_DIRECT and p["index"] < pkt["index"])
            lane_checks = checks[(phase, lane)]
            if number >= len(lane_checks):
                raise Failure(f"lane {lane} check of packet {pkt['index']} not logged")
            finish = lane_checks[number]
            for item in transfers.get((lane, pkt["index"]), []):
                finish = max(finish, item.cycles[-1])
            direct[(lane, pkt["channel"])].append(finish)
        keys = set(direct) | {(k[1], k[2]) for k in dones if k[0] == phase}
        for key in keys:
            finishes = sorted(direct.get(key, []))
            pulses = sorted(dones.get((phase, key[0], key[1]), []))
            if len(finishes) != len(pulses):
                raise Failure(f"phase {phase} lane {key[0]} channel {key[1]}: {len(pulses)} done "
                              f"pulses for {len(finishes)} direct packets")
            for fin, pulse in zip(finishes, pulses):
                if pulse <= fin:
                    raise Failure(f"lane {key[0]} channel {key[1]}: done at {pulse} before the "
                                  f"packet finished at {fin}")

        # Latency per byte, from the input beat that brought it
        by_packet = {(p["lane"], p["index"]): p for p in phase_packets}
        for lane, items in stream.items():
            for item in items:
                exp = item.expect
                if exp.offset is None:
                    continue
                pkt = by_packet[(lane, exp.packet)]
                for beat, out_cycle in enumerate(item.cycles):
                    newest = None
                    for byte in range(beat * 8, min(len(item.data), beat * 8 + 8)):
                        pos = pkt["poff"] + exp.offset + byte
                        index = pkt["first_beat"] + pos // 8
                        if pos // 8 >= pkt["nbeats"]:
                            continue  # past the end of a truncated frame
                        cycle = in_cycle[(lane, index)]
                        latency_byte.append((out_cycle - cycle, lane))
                        newest = cycle if newest is None else max(newest, cycle)
                    if newest is not None:
                        latency_beat.append((out_cycle - newest, lane))
        report.append(f"phase {phase}: {len(msgs)} messages, {len(cancels)} cancels, "
                      f"overflow {got[EV_OVERFLOW]}, malformed {got[EV_MALFORMED]}, "
                      f"gap {got[EV_GAP]}, admissions {admitted} ({diverted} diverted, "
                      f"{follows} follow) "
                      f"({mode})")

    if latency_byte:
        for lane in sorted({lane for _, lane in latency_byte}):
            worst_byte = max(v for v, l in latency_byte if l == lane)
            worst_beat = max(v for v, l in latency_beat if l == lane)
            report.append(f"latency lane {lane}: per byte max {worst_byte}, per output beat "
                          f"from its newest input beat max {worst_beat}")
        if cfg.get("latency"):
            # Every direct packet of these runs is in order on its first line.
            worst, lane = max(latency_byte)
            if worst > LATENCY_BUDGET:
                raise Failure(f"lane {lane} byte latency {worst} over the budget "
                              f"{LATENCY_BUDGET}; " + "; ".join(r for r in report if "latency" in r))
    return report


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--dir", required=True)
    args = ap.parse_args()
    verdict = pathlib.Path(args.dir) / "verdict.txt"
    try:
        report = run(args)
        text = "PASS\n" + "\n".join(report) + "\n"
    except Failure as exc:
        text = f"FAIL {exc}\n"
    except Exception as exc:  # a crash of the checker is a failure, never a pass
        text = f"FAIL checker error {type(exc).__name__}: {exc}\n"
    verdict.write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
