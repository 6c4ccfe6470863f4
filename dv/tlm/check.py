#!/usr/bin/env python3
import argparse
import json
import os
import sys
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hold  # noqa: E402
import model  # noqa: E402
import probe  # noqa: E402
import req  # noqa: E402
import spec  # noqa: E402

MASK64 = 2**64 - 1
REQUEST_BEATS = 8
GAP_QUEUE_CYCLES = 3


class CheckError(Exception):
    pass


class Item:
    __slots__ = ("uid", "tid", "channel", "seq", "timestamp", "recovered", "gap", "cancel",
                 "session", "data", "end", "first_cycle", "last_cycle", "beat_cycles")

    def __repr__(self):
        return "<%s ch %d seq %d tid %d @%d>" % ("cancel" if self.cancel else "msg",
                                               self.channel, self.seq, self.tid,
                                               self.first_cycle)


# FILE READERS
def read_lines(path):
    if not os.path.exists(path):
        raise CheckError("missing file %s" % os.path.basename(path))
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle if line.strip()]


def parse_out_beats(path):
    beats = []
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        try:
            if len(fields) != 6:
                raise ValueError
            cycle, tid, keep, last, user, data = fields
            beats.append((int(cycle), int(tid), int(keep, 16), int(last), int(user, 16),
                          int(data, 16)))
        except ValueError:
            raise CheckError("out_beats.txt line %d not parsed: %r" % (number, line))
    return beats


def parse_in_beats(path):
    beats = {}
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        try:
            if len(fields) != 4:
                raise ValueError
            cycle, lane, frame, beat = (int(x) for x in fields)
        except ValueError:
            raise CheckError("in_beats.txt line %d not parsed: %r" % (number, line))
        cycles = beats.setdefault((lane, frame), [])
        while len(cycles) <= beat:
            cycles.append(None)
        if cycles[beat] is not None:
            raise CheckError("in_beats.txt line %d: beat captured twice" % number)
        cycles[beat] = cycle
    return beats


def parse_apb_log(path):
    log = []
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        try:
            if len(fields) != 5 or fields[1] not in ("R", "W"):
                raise ValueError
            log.append((int(fields[0]), fields[1], int(fields[2], 16), int(fields[3], 16),
                        int(fields[4])))
        except ValueError:
            raise CheckError("apb_log.txt line %d not parsed: %r" % (number, line))
    return log


def parse_apb_script(path):
    ops = []
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        try:
            cycle, op = int(fields[0]), fields[1]
            args = [int(x, 16) for x in fields[2:]] if op != "RST" else [int(fields[2])]
        except (ValueError, IndexError):
            raise CheckError("apb.txt line %d not parsed: %r" % (number, line))
        ops.append((cycle, op, args))
    return ops


def parse_events(path):
    events = []
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        try:
            cycle = int(fields[0])
            kind = fields[1]
            if kind == "reset_end":
                events.append((cycle, kind, fields[2], int(fields[3], 16)))
            elif kind == "irq":
                events.append((cycle, kind, None, int(fields[2])))
            elif kind in ("go", "rst_fall", "rst_rise", "ready_fall", "end"):
                events.append((cycle, kind, None, 0))
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise CheckError("events.txt line %d not parsed: %r" % (number, line))
    return events


def reset_windows(events, apb_log, problems):
    """Hardware, datapath and channel resets as they happened in the run."""
    resets = []
    enables = []
    fall = None
    ready_fall = None
    for cycle, kind, which, mask in events:
        if kind == "rst_fall":
            fall = cycle
        elif kind == "ready_fall":
            ready_fall = cycle
        elif kind == "reset_end" and which == "hw":
            start = 0 if fall is None else fall
            resets.append({"kind": "hw", "start": start, "clear": start, "end": cycle,
                           "mask": mask})
            fall = None
        elif kind == "reset_end" and which == "dp":
            if ready_fall is None:
                problems.append("events.txt: datapath reset end at %d without a fall" % cycle)
                ready_fall = cycle - 16
            written = [c for c, rw, a, d, e in apb_log if rw == "W" and a == spec.CTRL
                       and d & spec.CTRL_SW_RESET and c <= ready_fall]
            if not written:
                problems.append("datapath reset at %d without a SW_RESET write" % ready_fall)
            resets.append({"kind": "dp", "start": written[-1] if written else ready_fall,
                           "clear": ready_fall, "end": cycle, "mask": mask})
            ready_fall = None
    for cycle, rw, addr, data, err in apb_log:
        if rw == "W" and addr == spec.CTRL:
            enables.append((cycle, bool(data & spec.CTRL_ENABLE)))
    polls = [(c, a, d) for c, rw, a, d, _ in apb_log if rw == "R"]
    for cycle, rw, addr, data, err in apb_log:
        if rw == "W" and addr == spec.CHAN_RESET and data & spec.CHAN_RESET_GO and not err:
            done = next((c for c, a, d in polls if a == spec.CHAN_RESET and c > cycle
                         and not d & spec.CHAN_RESET_GO), None)
            if done is None:
                problems.append("channel reset at cycle %d never read done" % cycle)
                done = cycle + 1000
            resets.append({"kind": "chan", "ch": data & 0x3F, "start": cycle, "end": done})
    for reset in resets:
        if reset["kind"] == "hw":
            enables.append((reset["start"], False))
    enables.sort()
    resets.sort(key=lambda r: r["start"])
    return resets, enables


# REASSEMBLY
def reassemble(beats, hard_resets, problems):
    items = []
    open_items = {}
    for cycle, tid, keep, last, user, data in beats:
        for reset_start, _ in hard_resets:
            for lane in list(open_items):
                if open_items[lane]["cycles"][-1] < reset_start <= cycle:
                    del open_items[lane]
        if tid >= spec.LANES:
            problems.append("cycle %d: TID %d out of range" % (cycle, tid))
            continue
        if keep == 0 or keep & (keep + 1):
            problems.append("cycle %d tid %d: TKEEP %02x not contiguous from byte 0" % (
                cycle, tid, keep))
        if not last and keep != 0xFF:
            problems.append("cycle %d tid %d: TKEEP %02x before TLAST" % (cycle, tid, keep))
        current = open_items.get(tid)
        if current is None:
            current = open_items[tid] = {"user": user, "cycles": [], "data": bytearray()}
        elif current["user"] != user:
            problems.append("cycle %d tid %d: TUSER changed inside a message" % (cycle, tid))
        current["cycles"].append(cycle)
        width = bin(keep).count("1")
        current["data"] += data.to_bytes(8, "little")[:width]
        current.setdefault("raw", []).append(data)
        if last:
            items.append(make_item(len(items), tid, current, problems))
            del open_items[tid]
    for tid, current in open_items.items():
        problems.append("tid %d: message started at cycle %d has no TLAST" % (
            tid, current["cycles"][0]))
    return items


def make_item(uid, tid, current, problems):
    fields = spec.tuser_fields(current["user"])
    item = Item()
    item.uid = uid
    item.tid = tid
    item.channel = fields["channel"]
    item.seq = fields["seq"]
    item.timestamp = fields["timestamp"]
    item.recovered = fields["recovered"]
    item.gap = fields["gap"]
    item.cancel = fields["cancel"]
    item.session = fields["session"]
    item.data = bytes(current["data"])
    item.beat_cycles = current["cycles"]
    item.first_cycle = current["cycles"][0]
    item.last_cycle = current["cycles"][-1]
    item.end = None
    if item.cancel:
        if len(current["cycles"]) != 1 or len(item.data) != 8:
            problems.append("cycle %d tid %d: cancel record is not one full beat" % (
                item.first_cycle, tid))
        item.end = current["raw"][0]
        if item.gap or item.session:
            problems.append("cycle %d tid %d: gap or session flag on a cancel record" % (
                item.first_cycle, tid))
    return item


# INVARIANTS
def invariants(items, profiles_of, epochs):
    """Sequence continuity and no double delivery per channel, within each reset epoch."""
    problems = []
    by_channel = {}
    for item in sorted(items, key=lambda i: (i.first_cycle, i.uid)):
        by_channel.setdefault(item.channel, []).append(item)
    for ch, stream in by_channel.items():
        modulus = profiles_of(ch).modulus
        last = None
        delivered = set()
        epoch = None
        before_session = None
        session_start = None
        for item in stream:
            current_epoch = sum(1 for start in epochs if start <= item.first_cycle)
            if current_epoch != epoch:
                epoch, last, delivered = current_epoch, None, set()
                before_session = session_start = None
            if item.cancel:
                span = (item.end - item.seq) % modulus
                if session_start is not None and (session_start - item.seq) % modulus < span:
                    # Retracting a session's first message returns the sink to the
                    # session before it.
                    last, delivered = before_session
                    before_session = session_start = None
                    continue
                delivered = {x for x in delivered if (x - item.seq) % modulus >= span}
                last = (item.seq - 1) % modulus
                continue
            if item.session:
                before_session = (last, delivered)
                session_start = item.seq
                last, delivered = None, set()
            if last is not None and item.seq != (last + 1) % modulus and not item.gap:
                problems.append("ch %d: seq %d follows %d without a gap flag (cycle %d)" % (
                    ch, item.seq, last, item.first_cycle))
            if item.seq in delivered:
                problems.append("ch %d: seq %d delivered twice (cycle %d)" % (
                    ch, item.seq, item.first_cycle))
            delivered = delivered | {item.seq}
            if len(delivered) > modulus // 2:
                delivered = {x for x in delivered if (item.seq - x) % modulus < modulus // 4}
            last = item.seq
    return problems


# TIMESTAMPS
def check_timestamps(items_by_uid, branches, packets, time_inc, epochs):
    problems = []
    offsets = {}
    for branch in branches:
        for entry in branch.log:
            if entry[0] not in ("msg", "cancel"):
                continue
            item = items_by_uid[entry[1]]
            pkt = packets[entry[2]]
            epoch = sum(1 for start in epochs if start <= pkt.first_cycle)
            zero = (item.timestamp - time_inc * pkt.first_cycle) & MASK64
            if epoch not in offsets:
                offsets[epoch] = (zero, item)
            elif offsets[epoch][0] != zero:
                problems.append("ch %d seq %d: timestamp %x is %+d cycles off the frame's "
                                "first beat (cycle %d)" % (
                                    item.channel, item.seq, item.timestamp,
                                    signed(zero - offsets[epoch][0]) // max(time_inc, 1),
                                    pkt.first_cycle))
    return problems


def signed(value):
    value &= MASK64
    return value - 2**64 if value >> 63 else value


# LATENCY
def latency(items_by_uid, branch, packets):
    worst = None
    samples = 0
    direct = {}
    for entry in branch.log:
        if entry[0] == "direct":
            direct[entry[1]] = entry
    for entry in branch.log:
        if entry[0] != "msg":
            continue
        _, uid, key, index = entry
        info = direct.get(key)
        if info is None or not info[4]:
            continue
        pkt = packets[key]
        item = items_by_uid[uid]
        message = pkt.messages[index]
        for j in range(len(item.data)):
            byte = message.offset + j
            if byte // 8 >= len(pkt.beat_cycles):
                continue
            value = item.beat_cycles[j // 8] - pkt.beat_cycles[byte // 8]
            samples += 1
            if worst is None or value > worst[0]:
                worst = (value, key, message.seq, j)
    return worst, samples


# MAIN CHECK
def check(directory):
    report = []
    problems = []

    def path(name):
        return os.path.join(directory, name)

    with open(path("case.json")) as handle:
        case = json.load(handle)
    checks = case.get("checks", {})
    features = set(case.get("features", []))
    missing = [name for name in case.get("requires", []) if name not in features]
    if missing:
        raise CheckError("the case needs the %s unit, which rtl/hfh_top.f does not build" % (
            " and ".join(missing)))

    status = read_lines(path("tb_status.txt"))
    if not status or status[0].split()[0] != "PASS":
        problems.append("testbench status: %s" % (status[0] if status else "empty"))

    beats_out = parse_out_beats(path("out_beats.txt"))
    beats_in = parse_in_beats(path("in_beats.txt"))
    apb_log = parse_apb_log(path("apb_log.txt"))
    script = parse_apb_script(path("apb.txt"))
    if not beats_in:
        raise CheckError("in_beats.txt is empty")
    if not beats_out and checks.get("expect_output", True):
        raise CheckError("out_beats.txt is empty")
    if "req" not in features and read_lines(path("req_beats.txt")):
        problems.append("request output is not idle without the request unit")
    add_server_frames(case, path, problems)

    # Resets and enables
    events = parse_events(path("events.txt"))
    resets, enables = reset_windows(events, apb_log, problems)
    hard = [(r["start"], r["end"]) for r in resets if r["kind"] in ("hw", "dp")]
    epochs = [end for _, end in hard]
    report.extend("reset %s written or started at %d, inputs held %d..%d" % (
        r["kind"], r["start"], r.get("clear", r["start"]), r["end"]) for r in resets
        if r["kind"] != "chan")
    report.extend("reset of channel %d written at %d, read done at %d" % (
        r["ch"], r["start"], r["end"]) for r in resets if r["kind"] == "chan")

    items = reassemble(beats_out, [(r["start"], r["end"]) for r in resets
                                   if r["kind"] == "hw"], problems)
    items_by_uid = {item.uid: item for item in items}
    unused = {4: "fec", 5: "hold"}
    for item in items:
        if item.tid in unused and unused[item.tid] not in features:
            problems.append("cycle %d: TID %d is not used without the %s unit" % (
                item.first_cycle, item.tid, unused[item.tid]))

    # Model
    go = next((cycle for cycle, kind, _, _ in events if kind == "go"), 0)
    clears = [c for c, rw, a, d, e in apb_log if rw == "W" and a == spec.COUNTER_CLEAR]
    table_writes = [(c, (a >> 10) & 3, (a >> 3) & 0x3F, "port" if a & 4 else "addr", d)
                    for c, rw, a, d, e in apb_log
                    if rw == "W" and 0x1000 <= a < 0x2000 and c > go]
    if "hold" in features:
        more, more_report = check_hold(directory, case, beats_in, items, resets, enables,
                                       table_writes, clears, apb_log, events, epochs, go,
                                       features)
        return problems + more, report + more_report
    result = model.run(case, beats_in, items, resets, enables,
                       checks.get("allow_overflow", False), table_writes,
                       clears[-1] if clears else None)
    problems.extend(result["problems"])
    packets = result["packets"]
    chosen = {}
    for ch, outcome in sorted(result["channels"].items()):
        if outcome["branches"] is None:
            problems.append("model: %s" % outcome["reason"])
            continue
        chosen[ch] = outcome["branches"]
        report.append("ch %2d: %d messages, %d cancel records, %d outcome(s) fit" % (
            ch, sum(1 for e in outcome["branches"][0].log if e[0] == "msg"),
            sum(1 for e in outcome["branches"][0].log if e[0] == "cancel"),
            len(outcome["branches"])))

    config = model.Config.from_case(case)
    problems.extend(invariants(items, config.profile, epochs))

    time_inc = case.get("time_inc", spec.RESET_TIME_INC)
    time_epochs = epochs + [c for c, rw, a, d, e in apb_log if rw == "W" and a == spec.TIME_HI]
    for ch, branches in chosen.items():
        problems.extend(check_timestamps(items_by_uid, branches[:1], packets, time_inc,
                                         time_epochs))

    # Latency
    worst = None
    samples = 0
    for ch, branches in chosen.items():
        value, count = latency(items_by_uid, branches[0], packets)
        samples += count
        if value is not None and (worst is None or value[0] > worst[0]):
            worst = value
    limit = checks.get("latency_max")
    with open(path("latency.txt"), "w") as handle:
        if worst is None:
            handle.write("max none\nsamples 0\n")
        else:
            handle.write("max %d\nsamples %d\nworst line %s frame %d seq %d byte %d\n" % (
                worst[0], samples, spec.LINES[worst[1][0]], worst[1][1], worst[2], worst[3]))
    if worst is not None:
        report.append("latency: max %d cycles over %d bytes" % (worst[0], samples))
    if limit is not None:
        if worst is None:
            problems.append("latency: no in-order bytes measured")
        elif worst[0] > limit:
            problems.append("latency %d cycles over the %d-cycle target (line %s frame %d "
                            "seq %d byte %d)" % (worst[0], limit, spec.LINES[worst[1][0]],
                                                worst[1][1], worst[2], worst[3]))

    # Requests
    if "req" in features:
        config = model.Config.from_case(case)
        more, more_report, _, request_list = req.check(
            directory, case, case.get("settings", {}), items, packets,
            request_sessions(case, config), epochs,
            [r["end"] for r in resets if r["kind"] == "hw"])
        problems.extend(more)
        report.extend(more_report)
        final = [d for c, rw, a, d, e in apb_log
                 if rw == "R" and a == spec.fx_counter("REQUESTS")]
        if final and final[-1] != len(request_list):
            problems.append("REQUESTS reads %d, %d request frames were captured" % (
                final[-1], len(request_list)))

    # Cover points
    cover = cover_points(result, chosen, items)
    if "settings" in features:
        more, cover["stale_reads"] = check_stale(apb_log, packets, case.get("settings", {}),
                                                 resets)
        problems.extend(more)
    for reset in resets:
        if reset["kind"] in ("hw", "dp"):
            cover["reset_%s" % reset["kind"]] = cover.get("reset_%s" % reset["kind"], 0) + 1
            full = 0x1F if reset["kind"] == "hw" else 0x0F
            if reset["mask"] & full == full and reset["start"] > 0:
                name = "reset_%s_access_every_port" % reset["kind"]
                cover[name] = cover.get(name, 0) + 1
            if reset["mask"] & 0x10 and reset["start"] > 0:
                name = "reset_%s_apb_first_cycle" % reset["kind"]
                cover[name] = cover.get(name, 0) + 1
        else:
            cover["reset_chan"] = cover.get("reset_chan", 0) + 1
    with open(path("cover.txt"), "w") as handle:
        for name in sorted(cover):
            handle.write("%s %d\n" % (name, cover[name]))
    wanted = dict(case.get("cover", {}))
    wanted.update(case.get("cover_rules", {}))
    for name, minimum in sorted(wanted.items()):
        if cover.get(name, 0) < minimum:
            problems.append("cover point %s hit %d times, case needs %d" % (
                name, cover.get(name, 0), minimum))

    # Counters and registers
    late_resets = [r for r in resets if r["start"] > go]
    if not checks.get("counters", True) or late_resets:
        report.append("counters not compared: the case resets them")
    else:
        problems.extend(check_registers(apb_log, result, chosen, items,
                                        clears[-1] if clears else None))

    # Interrupt
    if checks.get("irq"):
        problems.extend(check_irq(events, apb_log, resets))
    for cycle, op, args in script:
        if op in ("W", "R", "WE", "POLL") and not any(
                c >= cycle and a == args[0] for c, rw, a, d, e in apb_log):
            problems.append("apb.txt %s %04x at cycle %d has no log entry" % (op, args[0],
                                                                           cycle))
            break

    return problems, report


def add_server_frames(case, path, problems):
    """Appends the recovery server's answers to the recovery line's frames, in send order."""
    stock = case.get("server_stock", [])
    if not stock:
        return
    frames = case["frames"]["rec"]
    base = len(frames)
    for number, line in enumerate(read_lines(path("server_log.txt")), 1):
        fields = line.split()
        try:
            index, entry, bad = int(fields[0]), int(fields[1]), int(fields[2])
        except (ValueError, IndexError):
            raise CheckError("server_log.txt line %d not parsed: %r" % (number, line))
        if index != base + number - 1 or not 0 <= entry < len(stock):
            raise CheckError("server_log.txt line %d: frame %d of stock entry %d out of "
                             "order" % (number, index, entry))
        frame = dict(stock[entry])
        frame["fcs_bad"] = bad
        frame["meta"] = dict(frame.get("meta", {}), answer=number - 1)
        frames.append(frame)


# HOLD STORE RULES
WRITE_MARGIN = 2


def dp_reset_frames(packets, resets):
    """After a SW_RESET write every receiver finishes the frame it is in before the clear
    starts, so no frame that started before the write may still be arriving then."""
    problems = []
    for reset in resets:
        if reset["kind"] != "dp":
            continue
        for pkt in sorted(packets.values(), key=lambda p: p.first_cycle or 0):
            # The write reaches the block a cycle or two around its APB completion.
            if not pkt.beat_cycles or pkt.first_cycle >= reset["start"] - WRITE_MARGIN \
                    or pkt.beat_cycles[-1] < reset["clear"]:
                continue
            problems.append("the datapath reset written at %d cleared at %d while line %s "
                            "frame %d (ch %s, seq %s) that started at %d was still arriving "
                            "(last beat %d)" % (
                                reset["start"], reset["clear"], spec.LINES[pkt.line],
                                pkt.key[1], pkt.channel, pkt.seq, pkt.first_cycle,
                                pkt.beat_cycles[-1]))
    return problems


def check_hold(directory, case, beats_in, items, resets, enables, table_writes, clears,
               apb_log, events, epochs, go, features):
    problems = []
    report = []
    checks = case.get("checks", {})
    settings = case.get("settings", {})
    clear = clears[-1] if clears else None
    config = model.Config.from_case(case)
    packets, rx, model_events, more, uncertain = model.build_events(
        case, config, beats_in, resets, enables, table_writes, clear)
    problems.extend(more)
    problems.extend(dp_reset_frames(packets, resets))

    time_inc = case.get("time_inc", spec.RESET_TIME_INC)
    time_epochs = epochs + [c for c, rw, a, d, e in apb_log if rw == "W" and a == spec.TIME_HI]
    checker = hold.run(case, packets, items, resets, settings, time_inc, time_epochs,
                       model_events, probe.shadow_store_results(directory, packets))
    problems.extend(checker.problems)
    for ch in sorted({item.channel for item in items}):
        stream = [i for i in items if i.channel == ch]
        report.append("ch %2d: %d messages, %d cancel records, %d on the hold lane" % (
            ch, sum(1 for i in stream if not i.cancel), sum(1 for i in stream if i.cancel),
            sum(1 for i in stream if i.tid == 5 and not i.cancel)))
    for ch in sorted({p.channel for p in packets.values() if p.channel is not None}):
        good = [p for p in packets.values() if p.channel == ch and p.state == "parsed"
                and p.drop is None and not p.bad_check and p.messages]
        if good and not any(i.channel == ch for i in items):
            problems.append("ch %d: %d good frames arrived and nothing was delivered" % (
                ch, len(good)))
    problems.extend(invariants(items, config.profile, epochs))

    # Latency of packets that went direct from their first message
    worst = None
    samples = 0
    for delivery in checker.in_order:
        pkt = delivery.pkt
        for item, index in zip(delivery.items, delivery.indexes):
            message = pkt.messages[index]
            for j in range(len(item.data)):
                byte = message.offset + j
                if byte // 8 >= len(pkt.beat_cycles):
                    continue
                value = item.beat_cycles[j // 8] - pkt.beat_cycles[byte // 8]
                samples += 1
                if worst is None or value > worst[0]:
                    worst = (value, pkt.key, message.seq, j)
    write_latency(directory, worst, samples, checks.get("latency_max"), problems, report)

    # Requests
    request_list = []
    if "req" in features:
        more, more_report, request_cover, request_list = req.check(
            directory, case, settings, items, packets, request_sessions(case, config), epochs,
            [r["end"] for r in resets if r["kind"] == "hw"])
        problems.extend(more)
        report.extend(more_report)
        checker.cover.update({"req_" + k: v for k, v in request_cover.items()})
        # A span whose packet was received, kept and never missing is never requested.
        for request in request_list:
            if getattr(request, "channel", None) is None:
                continue
            since = max([end for end in epochs if end <= request.first_cycle]
                        + [r["end"] for r in resets if r["kind"] == "chan"
                           and r["ch"] == request.channel and r["end"] <= request.first_cycle]
                        + [0])
            reason = checker.needless_request(request, since)
            if reason:
                problems.append(reason)
            # Requests from the first sequence of a delivered packet whose check failed
            if any(p.channel == request.channel and p.bad_check and p.kind == "data"
                   and p.state == "parsed" and p.drop is None
                   and p.seq == request.first % p.profile.modulus
                   and p.beat_cycles[-1] < request.first_cycle
                   and any(key == p.key and d.items for (key, _), d in checker.deliveries.items())
                   for p in packets.values()):
                checker.hit("winner_span_requested")

    limit = checks.get("request_latency_max")
    if limit is not None or "gap" in features:
        problems.extend(request_latency(directory, case, request_list, settings, limit,
                                        features, report, checker))

    # Stale channels
    more, stale_reads = check_stale(apb_log, packets, settings, resets)
    problems.extend(more)
    checker.hit("stale_reads", stale_reads)
    # A datapath reset written during a request frame waits for the frame to end.
    for reset in resets:
        if reset["kind"] != "dp":
            continue
        for request in request_list:
            if request.first_cycle <= reset["start"] <= request.last_cycle:
                checker.hit("req_frame_across_dp_reset")
            if request.first_cycle < reset["clear"] <= request.last_cycle:
                problems.append("request %d (cycles %d to %d) was cut by the datapath reset "
                                "at %d" % (request.index, request.first_cycle,
                                           request.last_cycle, reset["clear"]))

    # Cover points
    checker.shadow_rule = shadow_duplicates(packets, hold.DECIDE_MARGIN, checker)
    if checks.get("counter_times"):
        compared = counter_times(apb_log, checker, packets, items, hold.DECIDE_MARGIN,
                                 problems)
        report.append("counter reads during the run compared: %d" % compared)
    cover = cover_points({"packets": packets, "channels": {}}, {}, items)
    for name, value in checker.cover.items():
        cover[name] = cover.get(name, 0) + value
    cover["releases"] = len(checker.releases)

    def hit(name, amount=1):
        cover[name] = cover.get(name, 0) + amount

    problems.extend(probe.run(directory, packets, apb_log, hit, report, hold.DECIDE_MARGIN,
                              items, resets))
    add_reset_cover(cover, resets)
    write_cover(directory, case, cover, problems)

    # Counters and registers
    late_resets = [r for r in resets if r["start"] > go]
    if not checks.get("counters", True) or late_resets:
        report.append("counters not compared: the case resets them")
    else:
        problems.extend(check_registers_hold(apb_log, rx, checker, packets, model_events,
                                             items, clear, features, request_list, checks))
    if checks.get("irq"):
        problems.extend(check_irq(events, apb_log, resets))
    problems.extend(script_logged(directory, apb_log))
    return problems, report


def request_latency(directory, case, requests, settings, limit, features, report, checker):
    """Cycles from the gap unit's request decision to the first beat of its frame.

    The decision is the gap unit's internal decide pulse when the probe logs it. Without
    it, the cycle the request shows on the gap unit's port stands in. A request that
    waited inside the gap unit behind another one shows there no earlier than 3 cycles
    after that transfer, later than its decision, so it is then reported apart as a lower
    bound.
    """
    problems = []
    path = os.path.join(directory, "gap_req.txt")
    if "gap" not in features or not os.path.exists(path):
        if limit is not None:
            problems.append("request latency: no gap_req.txt, the build has no gap unit probe")
        return problems
    offers = []
    decides = []
    queued = set()
    transfer = None
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        try:
            if len(fields) == 2 and fields[1] == "T":
                transfer = int(fields[0])
            elif len(fields) == 5 and fields[1] == "D":
                decides.append((int(fields[0]), int(fields[2]), int(fields[3])))
            elif len(fields) in (5, 6):
                offers.append((int(fields[0]), int(fields[1]), int(fields[2], 16),
                               int(fields[3]), int(fields[5]) if len(fields) == 6 else None))
                if transfer is not None and offers[-1][0] <= transfer + GAP_QUEUE_CYCLES:
                    queued.add(len(offers) - 1)
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise CheckError("gap_req.txt line %d not parsed: %r" % (number, line))
    plusargs = read_lines(os.path.join(directory, "plusargs.txt"))
    ready_full = not any(arg.startswith("+req_ready_pct=") and arg != "+req_ready_pct=100"
                         for line in plusargs for arg in line.split())
    rate = settings.get("REQ_RATE", 0)
    worst = None
    worst_queued = None
    samples = 0
    samples_queued = 0
    used = set()
    used_decides = set()
    for index, request in enumerate(requests):
        # A request whose valid fell before its transfer shows on the port again, so the
        # latest showing before the frame is its own and the earlier ones are spent.
        owner = getattr(request, "channel", None)
        found = [number for number, (cycle, channel, first, count, slot) in enumerate(offers)
                 if number not in used and cycle <= request.first_cycle
                 and first == request.first and count == request.count
                 and owner in (None, channel)]
        if not found:
            problems.append("request %d (cycle %d) follows no request decision of the gap "
                            "unit" % (index, request.first_cycle))
            continue
        used.update(found)
        match = found[-1]
        offered, channel, _, _, slot = offers[match]
        decided = offered
        exact = False
        if decides:
            found = [n for n, (cycle, ch, sl) in enumerate(decides)
                     if n not in used_decides and ch == channel and sl == slot
                     and cycle <= offered]
            if not found:
                problems.append("request %d (cycle %d) of ch %d slot %d follows no decide "
                                "pulse of the gap unit" % (index, request.first_cycle,
                                                           channel, slot))
                continue
            # A slot has one request pending at a time, so an older pulse of the same slot
            # belonged to a request withdrawn before it was taken.
            used_decides.update(found)
            decided = decides[found[-1]][0]
            exact = True
        previous = requests[index - 1] if index else None
        # A request queued behind another frame counts, because the target allows only
        # for the rate limit. The limit can hold a request back only when it is longer
        # than a frame.
        held = previous is not None and rate > REQUEST_BEATS and \
            previous.first_cycle + rate > decided
        if not ready_full or held:
            continue
        value = request.first_cycle - decided
        if match in queued and not exact:
            samples_queued += 1
            if worst_queued is None or value > worst_queued[0]:
                worst_queued = (value, index)
            continue
        samples += 1
        if worst is None or value > worst[0]:
            worst = (value, index)
    unsent = len({(channel, first, count) for number, (_, channel, first, count, _)
                  in enumerate(offers) if number not in used})
    if unsent:
        checker.hit("gap_req_unsent", unsent)
    with open(os.path.join(directory, "request_latency.txt"), "w") as handle:
        handle.write("max %s\nsamples %d\n" % ("none" if worst is None else worst[0], samples))
        if worst is not None:
            handle.write("worst request %d at cycle %d\n" % (
                worst[1], requests[worst[1]].first_cycle))
        handle.write("decided at %s\n" % ("the decide pulse" if decides else "the port"))
        handle.write("queued max %s samples %d\n" % (
            "none" if worst_queued is None else worst_queued[0], samples_queued))
    if worst is not None:
        report.append("request latency: max %d cycles over %d requests, from %s" % (
            worst[0], samples, "the decide pulse" if decides else "the gap unit's port"))
    if worst_queued is not None:
        report.append("request latency of requests queued in the gap unit: at least %d "
                      "cycles over %d requests (decision cycle not seen)" % (
                          worst_queued[0], samples_queued))
    if limit is not None:
        if worst is None:
            problems.append("request latency: no request measured")
        elif worst[0] > limit:
            problems.append("request %d left %d cycles after the gap unit decided it, target "
                            "%d" % (worst[1], worst[0], limit))
        if worst_queued is not None and worst_queued[0] > limit:
            problems.append("request %d, queued in the gap unit, left %d cycles after it "
                            "showed on the gap unit's port, target %d" % (
                                worst_queued[1], worst_queued[0], limit))
    return problems


def check_stale(apb_log, packets, settings, resets, margin=64):
    """CHAN_STALE bits against the last header of each channel before the read."""
    problems = []
    reads = 0
    timeout = settings.get("STALE_TIMEOUT", 0)
    headers = {}
    for pkt in packets.values():
        if pkt.state == "parsed" and pkt.drop is None and pkt.channel is not None:
            headers.setdefault(pkt.channel, []).append(pkt.beat_cycles[pkt.decision_beat])
    starts = [r["end"] for r in resets if r["kind"] in ("hw", "dp")]
    for cycle, rw, addr, data, err in apb_log:
        if rw != "R" or addr not in (spec.CHAN_STALE_LO, spec.CHAN_STALE_HI):
            continue
        reads += 1
        base = 0 if addr == spec.CHAN_STALE_LO else 32
        start = max([s for s in starts if s <= cycle] or [0])
        for bit in range(32):
            ch = base + bit
            value = data >> bit & 1
            seen = [c for c in headers.get(ch, []) if start <= c <= cycle]
            if timeout == 0 or not seen:
                expect = {0}
            elif cycle - seen[-1] > timeout + margin:
                expect = {1}
            elif cycle - seen[-1] < timeout - margin:
                expect = {0}
            else:
                expect = {0, 1}
            if value not in expect:
                problems.append("CHAN_STALE bit of ch %d reads %d at cycle %d, its last "
                                "packet was at %s with STALE_TIMEOUT %d" % (
                                    ch, value, cycle, seen[-1] if seen else "none", timeout))
    return problems, reads


def request_sessions(case, config):
    """Per channel: its profile slot and its sessions as a request carries them."""
    out = {}
    for ch, feed in case["truth"].items():
        ch = int(ch)
        profile = config.profile(ch)
        sessions = {}
        for packet in feed:
            raw = bytes.fromhex(packet["session"])[:profile.session_width]
            sessions[raw.ljust(10, b"\0")] = profile.modulus
        out[ch] = (config.chan_cfg[ch], sessions)
    return out


def write_latency(directory, worst, samples, limit, problems, report):
    with open(os.path.join(directory, "latency.txt"), "w") as handle:
        if worst is None:
            handle.write("max none\nsamples 0\n")
        else:
            handle.write("max %d\nsamples %d\nworst line %s frame %d seq %d byte %d\n" % (
                worst[0], samples, spec.LINES[worst[1][0]], worst[1][1], worst[2], worst[3]))
    if worst is not None:
        report.append("latency: max %d cycles over %d bytes" % (worst[0], samples))
    if limit is not None:
        if worst is None:
            problems.append("latency: no in-order bytes measured")
        elif worst[0] > limit:
            problems.append("latency %d cycles over the %d-cycle target (line %s frame %d "
                            "seq %d byte %d)" % (worst[0], limit, spec.LINES[worst[1][0]],
                                                worst[1][1], worst[2], worst[3]))


def add_reset_cover(cover, resets):
    for reset in resets:
        if reset["kind"] in ("hw", "dp"):
            cover["reset_%s" % reset["kind"]] = cover.get("reset_%s" % reset["kind"], 0) + 1
            full = 0x1F if reset["kind"] == "hw" else 0x0F
            if reset["mask"] & full == full and reset["start"] > 0:
                name = "reset_%s_access_every_port" % reset["kind"]
                cover[name] = cover.get(name, 0) + 1
            if reset["mask"] & 0x10 and reset["start"] > 0:
                name = "reset_%s_apb_first_cycle" % reset["kind"]
                cover[name] = cover.get(name, 0) + 1
        else:
            cover["reset_chan"] = cover.get("reset_chan", 0) + 1


def write_cover(directory, case, cover, problems):
    with open(os.path.join(directory, "cover.txt"), "w") as handle:
        for name in sorted(cover):
            handle.write("%s %d\n" % (name, cover[name]))
    wanted = dict(case.get("cover", {}))
    wanted.update(case.get("cover_rules", {}))
    for name, minimum in sorted(wanted.items()):
        if cover.get(name, 0) < minimum:
            problems.append("cover point %s hit %d times, case needs %d" % (
                name, cover.get(name, 0), minimum))


def script_logged(directory, apb_log):
    problems = []
    for cycle, op, args in parse_apb_script(os.path.join(directory, "apb.txt")):
        if op in ("W", "R", "WE", "POLL") and not any(
                c >= cycle and a == args[0] for c, rw, a, d, e in apb_log):
            problems.append("apb.txt %s %04x at cycle %d has no log entry" % (op, args[0],
                                                                           cycle))
            break
    return problems


def event_order(pkt, kind):
    """Place of a header or frame check in the order the arbiter applies them: by beat
    cycle, checks before headers in one cycle, then line order, and a check that arrives
    with its own header right after it."""
    header = pkt.beat_cycles[pkt.decision_beat]
    if kind == "header":
        return (header, 1, pkt.line)
    check = pkt.beat_cycles[-1]
    return (check, 0 if check > header else 2, pkt.line)


def heartbeat_spans(packets, checker):
    """Copies of a span below a good heartbeat or end of session that lay beyond E.

    Such a beat is held as a packet without messages and never moves E by itself, so the
    span [E, s) is a range. A data copy inside it decided after the beat fills the range
    (FILL) when it comes before the range's timers could release it, and is otherwise a
    fill or a duplicate that the input does not fix (LATE). A copy decided before the beat
    goes direct (DIRECT). Returns (beat, copy, kind).
    """
    out = []
    beats = [p for p in packets.values() if p.state == "parsed" and p.drop is None
             and p.kind != "data" and p.channel is not None and not p.bad_check
             and p.key in checker.absolute]
    for beat in beats:
        session = checker.session_of(beat)
        data = [p for p in packets.values() if p.state == "parsed" and p.drop is None
                and p.kind == "data" and p.channel == beat.channel and not p.cut
                and p.messages and p.key in checker.absolute
                and checker.session_of(p) == session]
        before = [p for p in data if not p.bad_check
                  and event_order(p, "check") < event_order(beat, "header")]
        if not before:
            continue
        expect = max(checker.absolute[p.key] + p.count for p in before)
        target = checker.absolute[beat.key]
        if target <= expect:
            # A copy on another line decided just before the beat that ends at its s went
            # direct, and the beat was held behind it.
            last = max(before, key=lambda p: event_order(p, "header"))
            if last.line != beat.line and checker.absolute[last.key] + last.count == target:
                out.append((beat, last, "DIRECT"))
            continue
        opened = checker.range_opened(beat.channel, session, expect)
        floor = checker.release_floor(opened if opened is not None
                                      else beat.beat_cycles[beat.decision_beat])
        for pkt in data:
            first = checker.absolute[pkt.key]
            if first < expect or first + pkt.count > target or pkt in before:
                continue
            if event_order(pkt, "header") < event_order(beat, "header"):
                kind = "DIRECT"
            elif pkt.beat_cycles[pkt.decision_beat] < floor - hold.DECIDE_MARGIN:
                kind = "FILL"
            else:
                kind = "LATE"
            out.append((beat, pkt, kind))
    return out


def shadow_duplicates(packets, margin, checker):
    """DUPLICATE from line copies of packets whose first copy passed its check.

    A later copy decided while the winner's check is open is its shadow and counts once
    when its own check passes too, in the cycle of the later of the two checks. A copy
    decided after the winner's good check counts at its decision. A copy that fills the
    span below a heartbeat or end of session is a winner like any other. Copies too close
    to the winner's header or check to tell, and copies of such a span that may have come
    after its release, are returned as ambiguous. Every count comes with the cycle it is
    due, as (earliest, latest) of the beats that fix it.
    """
    expected = 0
    ambiguous = []
    times = []
    spans = heartbeat_spans(packets, checker)
    late = set()
    for beat, pkt, kind in spans:
        checker.hit("heartbeat_span_%s" % kind.lower())
        if kind == "LATE":
            late.add((pkt.channel, pkt.session, pkt.seq, pkt.count))
    groups = {}
    for pkt in packets.values():
        if pkt.state == "parsed" and pkt.drop is None and pkt.kind == "data" and \
                pkt.channel is not None and pkt.messages:
            groups.setdefault((pkt.channel, pkt.session, pkt.seq, pkt.count), []).append(pkt)
    for name, copies in groups.items():
        copies.sort(key=lambda p: p.beat_cycles[p.decision_beat])
        if name in late:
            ambiguous.extend("%s (a copy of a span below a heartbeat, decided after its "
                             "range could be released)" % (p.key,) for p in copies)
            continue
        winner = copies[0]
        if winner.bad_check:
            ambiguous.extend("%s (its winner failed)" % (p.key,) for p in copies[1:])
            continue
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        for copy in copies[1:]:
            at = copy.beat_cycles[copy.decision_beat]
            if header + margin < at < check - margin:
                if copy.beat_cycles[-1] > check + margin:
                    checker.hit("shadows_open_at_winner_check")
                    if copy.bad_check:
                        checker.hit("shadows_failed_after_winner_check")
                if not copy.bad_check:
                    due = max(check, copy.beat_cycles[-1])
                    times.append((due, due))
                expected += 0 if copy.bad_check else 1
            elif at > check + margin:
                times.append((at, at))
                expected += 1
            else:
                ambiguous.append("%s" % (copy.key,))
    checker.duplicate_times = times
    return expected, ambiguous


def counter_times(apb_log, checker, packets, items, margin, problems):
    """Reads of DUPLICATE, HEARTBEAT, EOS, GAP, MESSAGES and CANCEL taken during the run,
    against the counts due by the read's cycle. A count is due a fixed number of cycles
    after the beat that fixes it, so a read within the margin of one may see it or not. A
    heartbeat or end of session counts at its decision, and a message or cancel record
    while it leaves the output."""
    due = {"DUPLICATE": list(getattr(checker, "duplicate_times", []))}
    for name, kind in (("HEARTBEAT", "heartbeat"), ("EOS", "eos")):
        due[name] = [(p.beat_cycles[p.decision_beat],) * 2 for p in packets.values()
                     if p.state == "parsed" and p.drop is None and p.kind == kind
                     and p.channel is not None]
    for name, keep in (("GAP", lambda i: not i.cancel and i.gap),
                       ("MESSAGES", lambda i: not i.cancel), ("CANCEL", lambda i: i.cancel)):
        due[name] = [(i.first_cycle, i.last_cycle) for i in items if keep(i)]
    compared = 0
    for name, times in due.items():
        address = spec.block_counter(name)
        for cycle, rw, addr, data, err in apb_log:
            if rw != "R" or addr != address:
                continue
            low = sum(1 for early, late in times if late + margin < cycle)
            high = sum(1 for early, late in times if early - margin < cycle)
            if not low <= data <= high:
                problems.append("%s reads %d at cycle %d, model %s" % (
                    name, data, cycle, low if low == high else "%d..%d" % (low, high)))
            if low == high:
                compared += 1
                checker.hit("counter_time_%s" % name.lower())
    return compared


def check_registers_hold(apb_log, rx, checker, packets, events, items, clear, features,
                         requests, case_checks):
    """Counters under the hold rules: exact where the output fixes them, bounded otherwise."""
    problems = []
    rx_low, rx_high = rx
    registers = {}
    for line in range(4):
        for name in spec.RX_COUNTERS:
            registers[spec.rx_counter(line, name)] = (
                "%s %s" % (spec.LINES[line], name), rx_low[line][name], rx_high[line][name])

    headers = [e for e in events if e[3] == "header"]
    sure = [e[4] for e in headers if not e[5]]
    maybe = [e[4] for e in headers]

    def number(kind, group):
        return sum(1 for p in group if p.kind == kind)

    # Rebuilt packets are decided like line packets, so every count of outcomes also
    # allows the rebuilt packets that REBUILT reports.
    rebuilt = [d for c, rw, a, d, e in apb_log if rw == "R" and a == spec.fx_counter("REBUILT")]
    data_high = number("data", maybe) + (rebuilt[-1] if rebuilt else 0)
    exact = {}
    for name, keep in (("GAP", lambda i: not i.cancel and i.gap),
                       ("MESSAGES", lambda i: not i.cancel), ("CANCEL", lambda i: i.cancel)):
        chosen = [item for item in items if keep(item)]
        windows = [model.clear_window(clear, item.first_cycle - model.CLEAR_MARGIN,
                                      item.last_cycle) for item in chosen]
        exact[name] = (windows.count("after"), windows.count("after") + windows.count("open"))
    if clear is None:
        direct = sum(1 for d in checker.deliveries.values() if d.tid < 4 and d.items)
        exact["DIRECT"] = (direct, data_high)
        exact["HEARTBEAT"] = (number("heartbeat", sure), number("heartbeat", maybe))
        exact["EOS"] = (number("eos", sure), number("eos", maybe))
        # A wait for a switch counts even when every packet of its session fails later.
        exact["SESSION"] = (max(checker.session_switches, checker.session_waits), data_high)
        malformed = sum(1 for p in maybe if p.malformed or p.truncated)
        exact["MSG_MALFORMED"] = (0, malformed)
        overflow = any(checker.overflow_possible(p.beat_cycles[-1]) for p in maybe)
        # Every frame lost while its source had no handle counts, and only headers that
        # met a lagging lane may.
        blocked = checker.admit_full_headers()
        exact["HOLD_DROP"] = (len(checker.admit_lost),
                              data_high if overflow
                              else len(blocked) + len(checker.range_dropped
                                                         | checker.fifth_range_drops()
                                                         | checker.parked_drops()))
        for name in ("OLD_SESSION", "MSG_OVERFLOW", "CHAN_RESET_DROP"):
            exact[name] = (0, data_high)
        exact["OLD_SESSION"] = (len(checker.verdicts), data_high)
        exact["DUPLICATE"] = (0 if overflow or blocked else checker.duplicates_sure,
                              data_high)
    else:
        overflow = True
    for i, name in enumerate(spec.BLOCK_COUNTERS):
        low, high = exact.get(name, (0, 2**32 - 1))
        registers[spec.block_counter(name)] = (name, low, high)

    expect_values = {}
    for ch in checker.final:
        values = checker.final_expect(ch)
        if values:
            expect_values[spec.chan_expect_lo(ch)] = ("ch %d CHAN_EXPECT_LO" % ch,
                                                      {v & 0xFFFFFFFF for v in values})
            expect_values[spec.chan_expect_hi(ch)] = ("ch %d CHAN_EXPECT_HI" % ch,
                                                      {v >> 32 for v in values})

    fx = {name: (0, 0) for name in spec.FX_COUNTERS}
    if clear is not None:
        fx = {name: (0, 2**32 - 1) for name in spec.FX_COUNTERS}
    elif "fec" in features:
        for name in spec.FX_COUNTERS[:7]:
            fx[name] = (0, 2**32 - 1)
    if clear is None:
        releases = len(checker.releases)
        fx["RANGES_RELEASED"] = (releases, releases + 4 * (checker.session_switches + 1)
                                 + (2**32 if overflow else 0))
        fx["HOLD_OVERFLOW"] = (0, data_high if overflow else 0)
        if "req" in features:
            total = len(requests)
            replies = sum(1 for p in maybe if p.line == spec.LINE_REC and p.kind == "data")
            fx["REQUESTS"] = (total, total)
            fx["RETRIES"] = (0, max(total - 1, 0))
            fx["REPLIES"] = (0, replies)
            fx["REPLIES_LATE"] = (0, replies)
            fx["REPLIES_UNMATCHED"] = (0, replies)
    for name, (low, high) in fx.items():
        registers[spec.fx_counter(name)] = (name, low, min(high, 2**32 - 1))

    final = {}
    for cycle, rw, addr, data, err in apb_log:
        if rw == "R" and addr in registers:
            final[addr] = (cycle, data)
    for addr, (cycle, data) in sorted(final.items()):
        name, low_value, high_value = registers[addr]
        if not low_value <= data <= high_value:
            problems.append("%s reads %d at cycle %d, model %s" % (
                name, data, cycle, low_value if low_value == high_value
                else "%d..%d" % (low_value, high_value)))
    for cycle, rw, addr, data, err in apb_log:
        if rw == "R" and addr in expect_values:
            final[addr] = (cycle, data)
    for addr, (name, values) in sorted(expect_values.items()):
        if addr in final and final[addr][1] not in values:
            problems.append("%s reads %d at cycle %d, model %s" % (
                name, final[addr][1], final[addr][0], "/".join(str(v) for v in sorted(values))))
    if clear is None and case_checks.get("duplicate_shadows"):
        expected, ambiguous = checker.shadow_rule
        read = final.get(spec.block_counter("DUPLICATE"))
        if ambiguous:
            problems.append("duplicate_shadows: the timing of %s does not fix its decision, "
                            "so DUPLICATE cannot be predicted" % ambiguous[0])
        elif read is None:
            problems.append("duplicate_shadows: DUPLICATE was not read")
        elif read[1] != expected:
            problems.append("DUPLICATE reads %d at cycle %d, the shadow rule gives %d" % (
                read[1], read[0], expected))
    if clear is None:
        outcome = sum(final.get(spec.block_counter(n), (0, 0))[1]
                      for n in ("DIRECT", "DUPLICATE", "OLD_SESSION", "HOLD_DROP"))
        if outcome > data_high:
            problems.append("DIRECT, DUPLICATE, OLD_SESSION and HOLD_DROP add up to %d, more "
                            "than the %d data packets decided, rebuilt ones included" % (
                                outcome, data_high))
        pairs = (("HOLD_OVERFLOW", "HOLD_DROP", spec.fx_counter, spec.block_counter),)
        # An accepted reply counts REPLIES and a duplicate one REPLIES_LATE, never both.
        if "req" in features:
            names = ("REPLIES", "REPLIES_LATE", "REPLIES_UNMATCHED")
            replies = sum(1 for p in maybe if p.line == spec.LINE_REC and p.kind == "data")
            total = sum(final.get(spec.fx_counter(n), (0, 0))[1] for n in names)
            if total > replies:
                problems.append("REPLIES, REPLIES_LATE and REPLIES_UNMATCHED add up to %d, "
                                "more than the %d recovery-line data packets decided" % (
                                    total, replies))
        for small, large, small_addr, large_addr in pairs:
            if small_addr(small) in final and large_addr(large) in final and \
                    final[small_addr(small)][1] > final[large_addr(large)][1]:
                problems.append("%s reads %d, more than %s %d" % (
                    small, final[small_addr(small)][1], large, final[large_addr(large)][1]))
    return problems


def cover_points(result, chosen, items):
    cover = {}

    def hit(name, amount=1):
        cover[name] = cover.get(name, 0) + amount

    packets = result["packets"]
    headers = {}
    for pkt in packets.values():
        if pkt.state == "parsed" and pkt.drop is None:
            headers.setdefault(pkt.beat_cycles[pkt.decision_beat], []).append(pkt)
        if pkt.state != "parsed":
            continue
        if pkt.line >= len(spec.LINES):
            # Rebuilt packets carry a venue payload, not a frame.
            hit("rebuilt_packets")
            continue
        hit("frames_line_%s" % spec.LINES[pkt.line])
        if pkt.frame[12:14] == b"\x81\x00":
            hit("vlan_frames")
        l3 = 18 if pkt.frame[12:14] == b"\x81\x00" else 14
        if len(pkt.frame) > l3 and pkt.frame[l3] & 0xF > 5:
            hit("ip_option_frames")
        if pkt.drop is not None:
            hit("drop_%s" % pkt.drop)
        if len(pkt.frame) > 1500:
            hit("frames_over_1500_line_%s" % spec.LINES[pkt.line])
        if pkt.line == spec.LINE_R and len(pkt.frame) == 1536:
            hit("radio_frames_1536")
        if pkt.truncated:
            hit("truncated_frames")
        if pkt.malformed:
            hit("malformed_messages")
        if pkt.drop is None and pkt.kind != "data":
            hit("decided_%s" % pkt.kind)
    for cycle, group in headers.items():
        if len(group) < 2:
            continue
        channels = [pkt.channel for pkt in group]
        if len(set(channels)) < len(channels):
            hit("same_cycle_headers_same_channel")
        if len(set(channels)) > 1:
            hit("same_cycle_headers_other_channels")
        if len(group) >= 3:
            hit("same_cycle_headers_three_lines")
    for ch, outcome in result["channels"].items():
        if outcome.get("open_outcomes"):
            hit("open_lane_outcomes", outcome["open_outcomes"])
    for ch, branches in chosen.items():
        branch = branches[0]
        for entry in branch.log:
            hit("log_%s" % entry[0])
            if entry[0] == "direct":
                pkt = packets[entry[1]]
                if entry[3]:
                    hit("direct_with_skip")
                if pkt.line == spec.LINE_REC:
                    hit("direct_recovery_line")
            if entry[0] == "msg":
                pkt = packets[entry[2]]
                hit("message_offset_mod8_%d" % (pkt.messages[entry[3]].offset % 8))
        for i, name in enumerate(spec.BLOCK_COUNTERS):
            if branch.low[i]:
                hit("counter_%s" % name, branch.low[i])
    last = {}
    for item in sorted(items, key=lambda i: i.first_cycle):
        if item.cancel:
            hit("cancel_records")
            last[item.channel] = item.seq - 1
            continue
        if item.gap:
            hit("gap_flags")
        if item.session:
            hit("session_flags")
        previous = last.get(item.channel)
        if previous is not None and item.seq < previous and not item.session:
            hit("sequence_wraps")
        last[item.channel] = item.seq
    return cover


def check_irq(events, apb_log, resets):
    """irq follows IRQ_STATUS and IRQ_ENABLE at every IRQ_STATUS read."""
    changes = [(cycle, value) for cycle, kind, _, value in events if kind == "irq"]
    if not changes:
        return ["irq: events.txt has no irq lines, so the interrupt output is not checked"]
    problems = []
    enable = 0
    writes = sorted((c, d) for c, rw, a, d, e in apb_log if rw == "W" and a == spec.IRQ_ENABLE)
    hw_ends = [r["end"] for r in resets if r["kind"] == "hw"]

    def level(cycle):
        value = 0
        for at, level_value in changes:
            if at <= cycle:
                value = level_value
        return value

    for cycle, rw, addr, data, err in apb_log:
        if rw != "R" or addr != spec.IRQ_STATUS:
            continue
        enable = 0
        for at, value in writes:
            if at < cycle and not any(at < end <= cycle for end in hw_ends):
                enable = value
        expected = int(bool(data & enable & 0x1FF))
        # The read and the irq level are compared within two cycles, because the
        # specification does not give the delay from a status bit to irq.
        if all(level(c) != expected for c in range(cycle - 2, cycle + 3)):
            problems.append("irq: %d at cycle %d, IRQ_STATUS %03x with IRQ_ENABLE %03x "
                            "gives %d" % (level(cycle), cycle, data, enable, expected))
    return problems


def check_registers(apb_log, result, chosen, items, clear=None):
    problems = []
    rx_low, rx_high = result["rx"]
    low = [0] * len(spec.BLOCK_COUNTERS)
    high = [0] * len(spec.BLOCK_COUNTERS)
    for ch, branches in chosen.items():
        for i in range(len(low)):
            low[i] += min(b.low[i] for b in branches)
            high[i] += max(b.high[i] for b in branches)
    exact = {}
    for name, keep in (("GAP", lambda i: not i.cancel and i.gap),
                       ("MESSAGES", lambda i: not i.cancel), ("CANCEL", lambda i: i.cancel)):
        chosen_items = [item for item in items if keep(item)]
        windows = [model.clear_window(clear, item.first_cycle - model.CLEAR_MARGIN,
                                      item.last_cycle) for item in chosen_items]
        exact[name] = (windows.count("after"), windows.count("after") + windows.count("open"))
    registers = {}
    for line in range(4):
        for name in spec.RX_COUNTERS:
            registers[spec.rx_counter(line, name)] = (
                "%s %s" % (spec.LINES[line], name), rx_low[line][name], rx_high[line][name])
    for i, name in enumerate(spec.BLOCK_COUNTERS):
        value = exact.get(name)
        registers[spec.block_counter(name)] = (
            name, low[i] if value is None else value[0], high[i] if value is None else value[1])
    for ch, branches in chosen.items():
        values = {b.expect for b in branches if b.has_state}
        if len(values) == 1 and all(b.has_state for b in branches):
            expect = values.pop()
            registers[spec.chan_expect_lo(ch)] = ("ch %d CHAN_EXPECT_LO" % ch,
                                                  expect & 0xFFFFFFFF, expect & 0xFFFFFFFF)
            registers[spec.chan_expect_hi(ch)] = ("ch %d CHAN_EXPECT_HI" % ch,
                                                  expect >> 32, expect >> 32)
    final = {}
    for cycle, rw, addr, data, err in apb_log:
        if rw == "R" and addr in registers:
            final[addr] = (cycle, data)
    for addr, (cycle, data) in sorted(final.items()):
        name, low_value, high_value = registers[addr]
        if not low_value <= data <= high_value:
            problems.append("%s reads %d at cycle %d, model %s" % (
                name, data, cycle, low_value if low_value == high_value
                else "%d..%d" % (low_value, high_value)))
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    try:
        problems, report = check(args.dir)
    except CheckError as error:
        problems, report = [str(error)], []
    except Exception as error:  # noqa: BLE001
        # A crash must still leave a FAIL verdict behind.
        traceback.print_exc()
        problems, report = ["checker error: %s: %s" % (type(error).__name__, error)], []
    for line in report:
        print(line)
    for problem in problems[:50]:
        print("FAIL:", problem)
    if len(problems) > 50:
        print("FAIL: %d more" % (len(problems) - 50))
    verdict = "PASS" if not problems else "FAIL %s" % problems[0]
    with open(os.path.join(args.dir, "verdict.txt"), "w") as handle:
        handle.write(verdict + "\n")
    print(verdict)
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
