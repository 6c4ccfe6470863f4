#!/usr/bin/env python3
import argparse
import json
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "stim"))

import spec  # noqa: E402
from pacing import line_schedule  # noqa: E402
from parse import Config, parse_frame, rx_counts  # noqa: E402

DECIDE = 5            # header beat to decision
BYTE_DELAY = 4        # input beat to the earliest output beat carrying its byte
DRAIN = 200           # datapath reset write to its clear window
CLEAR = 16


def message_beats(pkt, message, tuser, ready_of):
    data = pkt.message_bytes(message)
    out = []
    for start in range(0, len(data), 8):
        chunk = data[start:start + 8]
        ready = max(ready_of(message.offset + j) for j in range(start, start + len(chunk)))
        out.append([ready, (1 << len(chunk)) - 1, int(start + 8 >= len(data)), tuser,
                    int.from_bytes(chunk.ljust(8, b"\0"), "little")])
    return out


def serial_less(a, b, modulus):
    diff = (b - a) % modulus
    return 0 < diff < modulus // 2


class Device:
    """An idealized block that follows the specification, for checker self-tests only."""

    def __init__(self, case, packets, rng, ready_pct, out):
        self.case = case
        self.packets = packets
        self.rng = rng
        self.ready_pct = ready_pct
        self.time_inc = case.get("time_inc", spec.RESET_TIME_INC)
        self.counters = {name: 0 for name in spec.BLOCK_COUNTERS}
        self.state = {}
        self.lanes = [[] for _ in range(4)]    # beats: [ready, keep, last, tuser, data, ch, key]
        self.out = out
        self.mid = [False] * 4
        self.rr = 0
        self.admitting = True
        self.enabled = False
        self.chan_reset = {}                    # ch -> cycle written

    def channel(self, ch):
        return self.state.setdefault(ch, {"valid": False, "E": 0, "cur": None, "prev": None,
                                          "pending": None, "session_flag": True,
                                          "gap_flag": False})

    def busy(self, ch, line=None):
        return any(beat[5] == ch for other, lane in enumerate(self.lanes) if other != line
                   for beat in lane)

    def check(self, pkt, cycle):
        st = self.channel(pkt.channel)
        if not st["pending"] or st["pending"][0] != pkt.key:
            return
        key, d, end, lane, snap = st["pending"]
        st["pending"] = None
        if pkt.bad_check and self.admitting:
            self.counters["CANCEL"] += 1
            ts = (pkt.beat_cycles[0] * self.time_inc) & (2**64 - 1)
            tuser = spec.make_tuser(pkt.channel, d, ts, recovered=int(lane == 3), cancel=1)
            self.lanes[lane].append([cycle, 0xFF, 1, tuser, end, pkt.channel, key])
            st.update(snap)

    def header(self, pkt, cycle, line):
        ch = pkt.channel
        st = self.channel(ch)
        counters = self.counters
        modulus = pkt.profile.modulus
        if ch in self.chan_reset:
            if st["pending"] or self.busy(ch):
                counters["CHAN_RESET_DROP"] += 1
                return
            del self.chan_reset[ch]
            self.state.pop(ch)
            st = self.channel(ch)
        if pkt.kind == "heartbeat":
            counters["HEARTBEAT"] += 1
        elif pkt.kind == "eos":
            counters["EOS"] += 1
        session = pkt.session if pkt.profile.session_width else None
        if session is not None and st["prev"] is not None and session == st["prev"]:
            counters["OLD_SESSION"] += pkt.kind == "data"
            return
        fresh = not st["valid"] or (session is not None and session != st["cur"])
        blocked = st["pending"] is not None or self.busy(ch, line)
        snap = {k: v for k, v in st.items() if k != "pending"}
        if fresh:
            if blocked:
                counters["HOLD_DROP"] += pkt.kind == "data"
                return
            counters["SESSION"] += 1
            if st["valid"]:
                st["prev"] = st["cur"]
            st["valid"], st["cur"], st["session_flag"] = True, session, True
            first, ahead, d = 0, False, pkt.seq
        else:
            end = (pkt.seq + pkt.count) % modulus
            if not serial_less(st["E"], end, modulus):
                counters["DUPLICATE"] += pkt.kind == "data"
                return
            if blocked:
                counters["HOLD_DROP"] += pkt.kind == "data"
                return
            ahead = serial_less(st["E"], pkt.seq, modulus)
            first = 0 if ahead else (st["E"] - pkt.seq) % modulus
            d = st["E"]
        if ahead:
            st["gap_flag"] = True
        counters["DIRECT"] += pkt.kind == "data"
        st["E"] = (pkt.seq + pkt.count) % modulus
        st["pending"] = (pkt.key, d, st["E"], line, snap)
        ts = (pkt.beat_cycles[0] * self.time_inc) & (2**64 - 1)

        def ready_of(offset):
            return pkt.beat_cycles[offset // 8] + BYTE_DELAY

        for message in pkt.messages[first:]:
            if message.partial:
                break
            tuser = spec.make_tuser(ch, message.seq, ts, recovered=int(line == 3),
                                    gap=int(st["gap_flag"]), session=int(st["session_flag"]))
            counters["GAP"] += st["gap_flag"]
            counters["MESSAGES"] += 1
            st["gap_flag"] = st["session_flag"] = False
            for beat in message_beats(pkt, message, tuser, ready_of):
                self.lanes[line].append(beat + [ch, pkt.key])
        if pkt.malformed:
            counters["MSG_MALFORMED"] += 1
            st["gap_flag"] = True

    def output(self, cycle):
        if self.rng.randrange(100) >= self.ready_pct:
            return
        for step in range(4):
            lane_no = (self.rr + step) % 4
            lane = self.lanes[lane_no]
            if lane and lane[0][0] <= cycle:
                _, keep, last, tuser, data = lane.pop(0)[:5]
                self.out.append("%d %d %02x %d %035x %016x" % (cycle, lane_no, keep, last,
                                                               tuser, data))
                self.mid[lane_no] = not last
                self.rr = lane_no + 1
                return

    def finish_current_messages(self):
        for number, lane in enumerate(self.lanes):
            keep = []
            if self.mid[number]:
                for beat in lane:
                    keep.append(beat)
                    if beat[2]:
                        break
            lane[:] = keep


class HoldDevice(Device):
    """The idealized block with the hold store, for runs without resets.

    A packet ahead of E is held and released on the hold lane once E reaches it, or
    once its range has waited RELEASE_WAIT cycles past its skew window. A copy that
    overlaps the pending winner is its shadow, freed by a good check and held after a
    bad one. A held packet that fails its check is freed. A packet of a new session is
    held until its good check, then the old session's held packets drain with their
    ranges released and E takes the lowest good new-session packet. A packet of a third
    session that arrives while one waits is dropped.
    """

    RELEASE_WAIT = 1500

    def __init__(self, case, packets, rng, ready_pct, out):
        super().__init__(case, packets, rng, ready_pct, out)
        self.lanes = [[] for _ in range(6)]
        self.mid = [False] * 6
        self.held = {}
        self.shadows = {}
        self.arriving = {}
        self.checked = set()
        self.released = 0
        self.skew = case.get("settings", {}).get("SKEW_WINDOW", 0)
        self.third_session_drop = True

    def header(self, pkt, cycle, line):
        st = self.channel(pkt.channel)
        if pkt.kind != "data":
            raise ValueError("the hold device takes data packets only")
        modulus = pkt.profile.modulus
        session = pkt.session if pkt.profile.session_width else None
        if st["valid"] and session is not None and session == st["prev"]:
            self.counters["OLD_SESSION"] += 1
            return
        if st["valid"] and session is not None and session != st["cur"]:
            waiting = {entry[1].session for entry in self.arriving.get(pkt.channel, [])}
            if self.third_session_drop and waiting and session not in waiting:
                self.counters["OLD_SESSION"] += 1
                return
            if not waiting:
                self.counters["SESSION"] += 1
            self.arriving.setdefault(pkt.channel, []).append((cycle, pkt))
            return
        end = (pkt.seq + pkt.count) % modulus
        if st["valid"] and st["pending"] is not None and not serial_less(st["E"], end, modulus):
            _, d, pending_end, _, _ = st["pending"]
            if serial_less(d, end, modulus) and serial_less(pkt.seq, pending_end, modulus):
                self.shadows.setdefault(pkt.channel, []).append((cycle, pkt))
                return
        blocked = st["pending"] is not None or self.busy(pkt.channel, line) or \
            bool(self.held.get(pkt.channel))
        if st["valid"] and (serial_less(st["E"], pkt.seq, modulus) or blocked and serial_less(
                st["E"], end, modulus)):
            self.held.setdefault(pkt.channel, []).append((cycle, pkt))
            return
        super().header(pkt, cycle, line)

    def check(self, pkt, cycle):
        self.checked.add(pkt.key)
        ch = pkt.channel
        st = self.channel(ch)
        if st["pending"] is not None and st["pending"][0] == pkt.key:
            super().check(pkt, cycle)
            shadows = self.shadows.pop(ch, [])
            if pkt.bad_check:
                self.held.setdefault(ch, []).extend(shadows)
            else:
                self.counters["DUPLICATE"] += len(shadows)
            return
        if pkt.bad_check:
            for table in (self.held, self.shadows, self.arriving):
                table[ch] = [entry for entry in table.get(ch, []) if entry[1].key != pkt.key]

    def switch(self, ch, cycle):
        """Drains the old session and starts the new one once a new packet is good."""
        st = self.channel(ch)
        good = [entry for entry in self.arriving.get(ch, []) if entry[1].key in self.checked]
        if not good or st["pending"] is not None or self.busy(ch):
            return
        held = sorted(self.held.get(ch, []),
                      key=lambda entry: (entry[1].seq - st["E"]) % entry[1].profile.modulus)
        for _, pkt in held:
            modulus = pkt.profile.modulus
            if not serial_less(st["E"], (pkt.seq + pkt.count) % modulus, modulus):
                self.counters["DUPLICATE"] += 1
                continue
            if serial_less(st["E"], pkt.seq, modulus):
                st["E"] = pkt.seq
                st["gap_flag"] = True
                self.released += 1
            self.deliver_held(pkt, cycle)
            st["pending"] = None
        session = good[0][1].session
        new = [entry for entry in self.arriving[ch] if entry[1].session == session]
        self.arriving[ch] = [entry for entry in self.arriving[ch] if entry[1].session != session]
        lowest = min((entry[1] for entry in new if entry[1].key in self.checked),
                     key=lambda pkt: pkt.seq)
        st["prev"], st["cur"] = st["cur"], session
        st["E"] = lowest.seq
        st["session_flag"] = True
        st["gap_flag"] = False
        self.held[ch] = new

    def release(self, ch, cycle):
        st = self.channel(ch)
        held = self.held.get(ch, [])
        while held and not self.busy(ch) and st["pending"] is None:
            modulus = held[0][1].profile.modulus
            held.sort(key=lambda entry: (entry[1].seq - st["E"]) % modulus)
            arrived, pkt = held[0]
            end = (pkt.seq + pkt.count) % modulus
            if not serial_less(st["E"], end, modulus):
                held.pop(0)
                self.counters["DUPLICATE"] += 1
                continue
            if serial_less(st["E"], pkt.seq, modulus):
                opened = min(entry[0] for entry in held)
                if cycle < opened + self.skew + self.RELEASE_WAIT:
                    return
                st["E"] = pkt.seq
                st["gap_flag"] = True
                self.released += 1
            held.pop(0)
            self.deliver_held(pkt, cycle)

    def deliver_held(self, pkt, cycle):
        st = self.channel(pkt.channel)
        modulus = pkt.profile.modulus
        first = (st["E"] - pkt.seq) % modulus
        if pkt.key not in self.checked:
            # Released before its own check, so it is the pending winner.
            snap = {k: v for k, v in st.items() if k != "pending"}
            st["pending"] = (pkt.key, st["E"], (pkt.seq + pkt.count) % modulus, 5, snap)
        st["E"] = (pkt.seq + pkt.count) % modulus
        ts = (pkt.beat_cycles[0] * self.time_inc) & (2**64 - 1)
        for message in pkt.messages[first:]:
            tuser = spec.make_tuser(pkt.channel, message.seq, ts, recovered=int(pkt.line == 3),
                                    gap=int(st["gap_flag"]), session=int(st["session_flag"]))
            self.counters["GAP"] += st["gap_flag"]
            self.counters["MESSAGES"] += 1
            st["gap_flag"] = st["session_flag"] = False
            for beat in message_beats(pkt, message, tuser,
                                      lambda offset: max(cycle + 8, pkt.beat_cycles[-1] + 8)):
                self.lanes[5].append(beat + [pkt.channel, pkt.key])

    def tick(self, cycle):
        for ch in list(self.arriving):
            self.switch(ch, cycle)
        for ch in list(self.held):
            self.release(ch, cycle)

    def output(self, cycle):
        if self.rng.randrange(100) >= self.ready_pct:
            return
        for step in range(6):
            lane_no = (self.rr + step) % 6
            lane = self.lanes[lane_no]
            if lane and lane[0][0] <= cycle:
                _, keep, last, tuser, data = lane.pop(0)[:5]
                self.out.append("%d %d %02x %d %035x %016x" % (cycle, lane_no, keep, last,
                                                               tuser, data))
                self.mid[lane_no] = not last
                self.rr = lane_no + 1
                return


def synthesize(directory, seed=1, ready_pct=None, hold=False, third_session_drop=True):
    with open(os.path.join(directory, "case.json")) as handle:
        case = json.load(handle)
    config = Config.from_case(case)
    rng = random.Random(seed)
    ready_pct = case.get("ready_pct", 100) if ready_pct is None else ready_pct
    go = case["go_cycle"]

    # APB script
    script = []
    for text in open(os.path.join(directory, "apb.txt")):
        fields = text.split()
        script.append((int(fields[0]), fields[1], fields[2:]))
    blocked = []
    for at, op, args in script:
        if op == "RST":
            blocked.append((at, at + int(args[0]) + 2, "hw"))
        elif op == "W" and int(args[0], 16) == spec.CTRL and int(args[1], 16) & 2:
            blocked.append((at + DRAIN, at + DRAIN + CLEAR, "dp"))

    # Input side
    in_lines = []
    events = []
    packets = {}
    windows = [(start, end) for start, end, _ in blocked]
    for line, name in enumerate(spec.LINES):
        frames = case["frames"][name]
        schedule = line_schedule([(f["earliest"], len(f["hex"]) // 2) for f in frames], go,
                                 blocked=windows)
        for index, (frame, cycles) in enumerate(zip(frames, schedule)):
            for beat, cycle in enumerate(cycles):
                in_lines.append((cycle, line, index, beat))
            pkt = parse_frame(config, line, index, bytes.fromhex(frame["hex"]),
                              frame["fcs_bad"])
            pkt.beat_cycles = cycles
            packets[pkt.key] = pkt
            cut = any(cycles[0] < end and cycles[-1] >= start for start, end in windows)
            if pkt.drop is None:
                header = cycles[pkt.decision_beat]
                if not (cut and any(header >= start and cycles[0] < end
                                    for start, end in windows)):
                    events.append((header + DECIDE, 1, line, "header", pkt))
                if not cut:
                    last = cycles[-1]
                    events.append((last + DECIDE, 0 if last > header else 2, line, "check",
                                   pkt))
            pkt.first_cycle = cycles[0]
    in_lines.sort()
    for at, op, args in script:
        if op == "RST":
            events.append((at, -2, 0, "hw", int(args[0]) + 2))
        elif op == "W" and int(args[0], 16) == spec.CTRL:
            value = int(args[1], 16)
            events.append((at, -1, 0, "ctrl", value))
        elif op == "W" and int(args[0], 16) == spec.CHAN_RESET:
            events.append((at, -1, 0, "chan", int(args[1], 16) & 0x3F))
    events.sort(key=lambda e: e[:3])

    out = []
    kind = HoldDevice if hold else Device
    device = kind(case, packets, rng, ready_pct, out)
    if hold:
        device.third_session_drop = third_session_drop
    rx = {}
    for pkt in packets.values():
        for counter, value in rx_counts(pkt).items():
            rx[(pkt.line, counter)] = rx.get((pkt.line, counter), 0) + value

    apb_log = []
    run_events = [(go, "go")]
    done = {}
    index = 0
    cycle = 0
    reset_until = -1
    clear_at = None
    horizon = (max(e[0] for e in events) if events else 0) + 20000
    while cycle < horizon:
        while index < len(events) and events[index][0] <= cycle:
            event = events[index]
            index += 1
            kind = event[3]
            if kind == "hw":
                device = Device(case, packets, rng, ready_pct, out)
                reset_until = cycle + event[4]
                run_events += [(cycle, "rst_fall"), (cycle + event[4] - 2, "rst_rise"),
                               (reset_until, "reset_end hw 1f")]
            elif kind == "ctrl":
                device.enabled = bool(event[4] & 1)
                if event[4] & 2:
                    device.admitting = False
                    device.finish_current_messages()
                    clear_at = cycle + DRAIN
            elif kind == "chan":
                device.chan_reset[event[4]] = cycle
            elif cycle < reset_until or not device.enabled or not device.admitting:
                continue
            elif device.packets[event[4].key].first_cycle < reset_until:
                continue
            elif kind == "header":
                device.header(event[4], cycle, event[2])
            else:
                device.check(event[4], cycle)
        if clear_at is not None and cycle == clear_at:
            counters = device.counters
            enabled = device.enabled
            lanes, mid = device.lanes, device.mid
            device = Device(case, packets, rng, ready_pct, out)
            device.counters, device.enabled = counters, enabled
            device.lanes, device.mid = lanes, mid
            done.setdefault(spec.CTRL, []).append(cycle + CLEAR + 1)
            run_events += [(cycle, "ready_fall"), (cycle + CLEAR, "reset_end dp f")]
            clear_at = None
        for ch in list(device.chan_reset):
            st = device.channel(ch)
            if not st["pending"] and not device.busy(ch):
                del device.chan_reset[ch]
                device.state.pop(ch)
                done.setdefault(spec.CHAN_RESET, []).append(cycle + 1)
        if cycle >= reset_until:
            if hold:
                device.tick(cycle)
            device.output(cycle)
        cycle += 1
        if index >= len(events) and not any(device.lanes) and clear_at is None and \
                not any(getattr(device, "held", {}).values()) and \
                not any(getattr(device, "arriving", {}).values()):
            break

    for at, op, args in script:
        if op in ("W", "WE"):
            apb_log.append((at, "%d W %s %s %d" % (at, args[0], args[1], op == "WE")))
        elif op in ("R", "POLL"):
            addr = int(args[0], 16)
            value = int(args[1], 16)
            when = max(at, cycle)
            if op == "POLL" and addr in (spec.CTRL, spec.CHAN_RESET):
                when = done[addr].pop(0) if done.get(addr) else at + 1
                value = 1 if addr == spec.CTRL else 0
            elif int(args[2], 16) == 0:
                value = register(addr, rx, device.counters, device.state)
                if addr == spec.fx_counter("RANGES_RELEASED"):
                    value = getattr(device, "released", 0)
            apb_log.append((when, "%d R %04x %08x 0" % (when, addr, value)))
    apb_log.sort(key=lambda entry: entry[0])
    run_events.append((cycle + 10, "end"))

    write(directory, "in_beats.txt", ["%d %d %d %d" % entry for entry in in_lines])
    write(directory, "out_beats.txt", out)
    write(directory, "req_beats.txt", [])
    write(directory, "tb_status.txt", ["PASS"])
    write(directory, "events.txt", ["%d %s" % entry for entry in sorted(run_events)])
    write(directory, "apb_log.txt", [text for _, text in apb_log])
    return cycle


def register(addr, rx, counters, state):
    for line in range(4):
        for name in spec.RX_COUNTERS:
            if addr == spec.rx_counter(line, name):
                return rx.get((line, name), 0)
    for name in spec.BLOCK_COUNTERS:
        if addr == spec.block_counter(name):
            return counters[name]
    for ch, st in state.items():
        if addr == spec.chan_expect_lo(ch):
            return st["E"] & 0xFFFFFFFF
        if addr == spec.chan_expect_hi(ch):
            return st["E"] >> 32
    return 0


def write(directory, name, lines):
    with open(os.path.join(directory, name), "w") as handle:
        handle.write("".join(line + "\n" for line in lines))


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    synthesize(args.dir, args.seed)
