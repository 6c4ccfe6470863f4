import spec
from parse import Config, parse_frame, rx_counts

# The header of a packet is applied a fixed number of cycles after its decision beat,
# but the specification does not give that number. The lane-occupancy rule is
# therefore open from DECIDE_EARLY before to DECIDE_LATE after the decision beat, and
# the model follows both outcomes inside that window.
DECIDE_EARLY = 4
DECIDE_LATE = 16

# A counter event within this many cycles of a COUNTER_CLEAR write may or may not be
# counted, because the specification does not give the cycle of each event.
CLEAR_MARGIN = 32

# A reset cuts the output of packets decided before it. Packets decided up to this many
# cycles before a reset may have been delivered in part.
RESET_HORIZON = 4000

COUNTER_INDEX = {name: i for i, name in enumerate(spec.BLOCK_COUNTERS)}


def compare(a, b, modulus):
    """-1, 0 or 1 for a <, =, > b in serial-number arithmetic, None where undefined."""
    diff = (b - a) % modulus
    if diff == 0:
        return 0
    if diff < modulus // 2:
        return -1
    if diff > modulus // 2:
        return 1
    return None


def classes(seq, count, expect, modulus):
    """Possible rows of the decision table for one packet against E."""
    end = (seq + count) % modulus
    result = set()
    for end_vs_e in ([-1, 1] if compare(end, expect, modulus) is None
                     else [compare(end, expect, modulus)]):
        for s_vs_e in ([-1, 1] if compare(seq, expect, modulus) is None
                       else [compare(seq, expect, modulus)]):
            if end_vs_e <= 0:
                result.add("duplicate")
            elif s_vs_e <= 0:
                result.add("in_order")
            else:
                result.add("ahead")
    return result


# BRANCH STATE
class Branch:
    __slots__ = ("has_state", "expect", "current", "previous", "session_pending",
                 "gap_pending", "gap_either", "pending", "lanes", "pointers", "low",
                 "high", "resetting", "log", "progress")

    def __init__(self):
        self.has_state = False
        self.expect = 0
        self.current = None
        self.previous = None
        self.session_pending = True
        self.gap_pending = False
        self.gap_either = False
        self.pending = None        # (key, d, end, line, snapshot, delivered, d_choices)
        self.lanes = ()            # (line, key, last_output_cycle, checked)
        self.pointers = (0, 0, 0, 0, 0, 0)
        self.low = (0,) * len(spec.BLOCK_COUNTERS)
        self.high = (0,) * len(spec.BLOCK_COUNTERS)
        self.resetting = None      # ("maybe", write cycle) during a channel reset
        self.log = ()
        self.progress = 0

    def clone(self):
        other = Branch.__new__(Branch)
        for name in Branch.__slots__:
            setattr(other, name, getattr(self, name))
        return other

    def key(self):
        return (self.has_state, self.expect, self.current, self.previous,
                self.session_pending, self.gap_pending, self.gap_either,
                self.pending[:4] if self.pending else None, self.lanes, self.pointers,
                self.low, self.high, self.resetting)

    def snapshot(self):
        return (self.has_state, self.expect, self.current, self.previous,
                self.session_pending, self.gap_pending, self.gap_either)

    def restore(self, snap):
        (self.has_state, self.expect, self.current, self.previous,
         self.session_pending, self.gap_pending, self.gap_either) = snap

    def count(self, name, low=1, high=None):
        i = COUNTER_INDEX[name]
        high = low if high is None else high
        self.low = self.low[:i] + (self.low[i] + low,) + self.low[i + 1:]
        self.high = self.high[:i] + (self.high[i] + high,) + self.high[i + 1:]

    def add_log(self, *entry):
        self.log = self.log + (entry,)


# CHANNEL RUN
class ChannelRun:
    def __init__(self, ch, queues, allow_overflow, clear=None):
        self.ch = ch
        self.clear = clear
        self.now = 0
        self.queues = queues              # lane -> list of items of this channel
        self.allow_overflow = allow_overflow
        self.best_failure = (-1, "")
        self.open_outcomes = 0

    # COUNTERS
    def count(self, branch, name, low=1, high=None):
        high = low if high is None else high
        if self.clear is not None:
            if self.now < self.clear - CLEAR_MARGIN:
                return
            if self.now <= self.clear + CLEAR_MARGIN:
                low = 0
        branch.count(name, low, high)

    def outcome(self, branch, pkt, name):
        """Heartbeat and end-of-session packets never count in the outcome counters."""
        if pkt.kind == "data":
            self.count(branch, name)

    def fail(self, branch, reason):
        if branch.progress >= self.best_failure[0]:
            self.best_failure = (branch.progress, reason)
        return []

    def peek(self, branch, lane):
        queue = self.queues.get(lane, [])
        pointer = branch.pointers[lane]
        return queue[pointer] if pointer < len(queue) else None

    def advance(self, branch, lane):
        pointers = list(branch.pointers)
        pointers[lane] += 1
        branch.pointers = tuple(pointers)

    # LANE OCCUPANCY
    def conflict(self, branch, line, cycle, own_lane=False):
        if branch.pending is not None:
            return "yes"
        status = "no"
        for lane, _, last_output, checked in branch.lanes:
            if (lane == line and not own_lane) or last_output is None:
                continue
            if last_output > cycle + DECIDE_LATE + DECIDE_EARLY:
                return "yes"
            if last_output >= cycle - DECIDE_EARLY:
                status = "maybe"
        return status

    def prune_lanes(self, branch, cycle):
        branch.lanes = tuple(entry for entry in branch.lanes if not entry[3] or (
            entry[2] is not None and entry[2] >= cycle - 2 * DECIDE_LATE))

    # DELIVERY
    def deliver(self, branch, pkt, first, ahead, cut_ok):
        """Consumes the captured messages of one direct packet from its lane.

        Returns (branch, delivered, last output cycle) or a failure reason.
        """
        lane = pkt.line
        messages = pkt.messages[first:]
        last_output = None
        delivered = 0
        for message in messages:
            item = self.peek(branch, lane)
            if item is None or item.cancel or item.seq != message.seq:
                break
            expected = pkt.message_bytes(message)
            if message.partial:
                good = item.data[:len(expected)] == expected[:len(item.data)]
            else:
                good = item.data == expected
            if not good:
                return "ch %d seq %d lane %d: message bytes differ from frame %s" % (
                    self.ch, message.seq, lane, pkt.key)
            if delivered == 0:
                session = branch.session_pending
                gap_allowed = {True} if (ahead or branch.gap_pending) else {False}
                if branch.gap_either and not ahead:
                    gap_allowed = {True, False}
            else:
                session = False
                gap_allowed = {False}
            if bool(item.session) != session:
                return "ch %d seq %d: session flag %d, expected %d" % (
                    self.ch, message.seq, item.session, session)
            if bool(item.gap) not in gap_allowed:
                return "ch %d seq %d: gap flag %d, expected %s" % (
                    self.ch, message.seq, item.gap, "/".join(
                        str(int(x)) for x in sorted(gap_allowed)))
            if item.recovered != (1 if lane == spec.LINE_REC else 0):
                return "ch %d seq %d: recovered flag %d on lane %d" % (
                    self.ch, message.seq, item.recovered, lane)
            if delivered == 0:
                branch.session_pending = False
                branch.gap_pending = False
                branch.gap_either = False
            branch.add_log("msg", item.uid, pkt.key, first + delivered)
            self.advance(branch, lane)
            last_output = item.last_cycle
            delivered += 1
            if message.partial:
                break

        remaining = messages[delivered:]
        if remaining and not (delivered and messages[delivered - 1].partial):
            if cut_ok or (pkt.truncated and len(remaining) == 1 and remaining[0].partial):
                pass
            elif self.allow_overflow:
                self.count(branch, "MSG_OVERFLOW")
                branch.gap_pending = True
            else:
                item = self.peek(branch, lane)
                seen = ("nothing" if item is None else
                        "cancel" if item.cancel else "seq %d" % item.seq)
                return "ch %d lane %d: expected seq %d of frame %s, seen %s" % (
                    self.ch, lane, remaining[0].seq, pkt.key, seen)
        if ahead and delivered == 0:
            branch.gap_pending = True
        return branch, delivered, last_output

    def admit(self, branch, pkt, cycle, first, ahead, snapshot, d, d_choices, cut_ok):
        modulus = pkt.profile.modulus
        self.outcome(branch, pkt, "DIRECT")
        result = self.deliver(branch, pkt, first, ahead, cut_ok)
        if isinstance(result, str):
            return self.fail(branch, result)
        branch, delivered, last_output = result
        if pkt.malformed:
            self.count(branch, "MSG_MALFORMED")
            branch.gap_pending = True
        elif pkt.truncated:
            # Whether a message cut by the end of a truncated frame counts as malformed
            # is not specified, so either count is accepted.
            self.count(branch, "MSG_MALFORMED", 0, 1)
        self.count(branch, "MESSAGES", delivered)
        branch.expect = (pkt.seq + pkt.count) % modulus
        branch.pending = (pkt.key, d, pkt.end, pkt.line, snapshot, delivered, d_choices)
        branch.lanes = branch.lanes + ((pkt.line, pkt.key, last_output, False),)
        in_order = not ahead and first == 0 and d == pkt.seq
        branch.add_log("direct", pkt.key, cycle, first, in_order)
        return [branch]

    # HEADER
    def header(self, branch, pkt, cycle, cut_ok):
        modulus = pkt.profile.modulus
        if branch.resetting is not None:
            return self.during_reset(branch, pkt, cycle, cut_ok)
        if pkt.kind == "heartbeat":
            self.count(branch, "HEARTBEAT")
        elif pkt.kind == "eos":
            self.count(branch, "EOS")

        session = pkt.session if pkt.profile.session_width else None
        if session is not None and branch.previous is not None and session == branch.previous:
            self.outcome(branch, pkt, "OLD_SESSION")
            branch.add_log("old_session", pkt.key, cycle)
            return [branch]

        new_session = (session is not None and branch.has_state
                       and session != branch.current)
        if not branch.has_state or new_session:
            return self.fresh(branch, pkt, cycle, session, new_session, cut_ok)

        out = []
        for row in sorted(classes(pkt.seq, pkt.count, branch.expect, modulus)):
            fork = branch.clone()
            if row == "duplicate":
                self.outcome(fork, pkt, "DUPLICATE")
                fork.add_log("duplicate", pkt.key, cycle)
                out.append(fork)
                continue
            out.extend(self.maybe_direct(fork, pkt, cycle, row == "ahead", cut_ok))
        return out

    def maybe_direct(self, branch, pkt, cycle, ahead, cut_ok):
        modulus = pkt.profile.modulus
        # A heartbeat beyond E waits for every line's lane, its own included, because a
        # lane can still divert its packet and move E back.
        conflict = self.conflict(branch, pkt.line, cycle, own_lane=pkt.kind != "data")
        self.open_outcomes += conflict == "maybe"
        out = []
        if conflict in ("yes", "maybe"):
            fork = branch.clone()
            self.outcome(fork, pkt, "HOLD_DROP")
            fork.add_log("hold_drop", pkt.key, cycle)
            out.append(fork)
        if conflict in ("no", "maybe"):
            fork = branch.clone()
            first = 0 if ahead else (fork.expect - pkt.seq) % modulus
            d = fork.expect
            out.extend(self.admit(fork, pkt, cycle, first, ahead, fork.snapshot(), d,
                                  (d,), cut_ok))
        return out

    def fresh(self, branch, pkt, cycle, session, new_session, cut_ok):
        conflict = self.conflict(branch, pkt.line, cycle)
        self.open_outcomes += conflict == "maybe"
        out = []
        if conflict in ("yes", "maybe"):
            fork = branch.clone()
            self.outcome(fork, pkt, "HOLD_DROP")
            if new_session:
                fork.gap_either = True
            fork.add_log("hold_drop", pkt.key, cycle)
            out.append(fork)
        if conflict in ("no", "maybe"):
            fork = branch.clone()
            snapshot = fork.snapshot()
            d_choices = (pkt.seq,)
            if new_session:
                self.count(fork, "SESSION")
                fork.previous = fork.current
            else:
                self.count(fork, "SESSION", 0, 1)
                fork.previous = None
            fork.current = session
            fork.has_state = True
            fork.session_pending = True
            fork.gap_pending = False
            out.extend(self.admit(fork, pkt, cycle, 0, False, snapshot, pkt.seq,
                                  d_choices, cut_ok))
        return out

    # FRAME CHECK
    def check(self, branch, pkt, cycle, cut_ok):
        lanes = []
        for entry in branch.lanes:
            if entry[1] == pkt.key:
                entry = (entry[0], entry[1], entry[2], True)
            lanes.append(entry)
        branch.lanes = tuple(lanes)
        if branch.pending is None or branch.pending[0] != pkt.key:
            return [branch]
        key, d, end, line, snapshot, delivered, d_choices = branch.pending
        branch.pending = None
        if not pkt.bad_check:
            return [branch]

        item = self.peek(branch, line)
        is_cancel = (item is not None and item.cancel and item.seq in d_choices
                     and item.end == end)
        if not is_cancel:
            if delivered == 0 or cut_ok:
                branch.restore(snapshot)
                branch.add_log("rollback", pkt.key, cycle)
                return [branch]
            seen = ("nothing" if item is None else
                    "cancel [%d,%d)" % (item.seq, item.end) if item.cancel
                    else "seq %d" % item.seq)
            return self.fail(branch, "ch %d lane %d: expected cancel [%d,%d) of frame %s, "
                             "seen %s" % (self.ch, line, d, end, pkt.key, seen))
        if item.gap or item.session:
            return self.fail(branch, "ch %d: gap or session flag on a cancel record" % self.ch)
        self.advance(branch, line)
        self.count(branch, "CANCEL")
        branch.add_log("cancel", item.uid, pkt.key)
        gap_before = snapshot[5]
        branch.restore(snapshot)
        if gap_before:
            branch.gap_either = True
        branch.lanes = tuple((e[0], e[1], item.last_cycle, True) if e[1] == pkt.key else e
                             for e in branch.lanes)
        return [branch]

    def during_reset(self, branch, pkt, cycle, cut_ok):
        """A channel reset drops new packets until the channel has nothing in flight."""
        state, written = branch.resetting
        out = []
        if state == "maybe" and cycle <= written + DECIDE_LATE:
            fork = branch.clone()
            fork.resetting = None
            for result in self.header(fork, pkt, cycle, cut_ok):
                result.resetting = ("maybe", written)
                out.append(result)
        busy = "yes" if branch.pending is not None else "no"
        for _, _, last_output, _ in branch.lanes:
            if last_output is not None and last_output > cycle + DECIDE_LATE + DECIDE_EARLY:
                busy = "yes"
            elif busy == "no" and last_output is not None and \
                    last_output >= cycle - DECIDE_EARLY:
                busy = "maybe"
        if busy in ("yes", "maybe"):
            fork = branch.clone()
            if pkt.kind != "data":
                self.count(fork, "HEARTBEAT" if pkt.kind == "heartbeat" else "EOS", 0, 1)
            self.count(fork, "CHAN_RESET_DROP")
            fork.add_log("chan_reset_drop", pkt.key, cycle)
            out.append(fork)
        if busy in ("no", "maybe"):
            fork = self.hard_reset(branch.clone())[0]
            out.extend(self.header(fork, pkt, cycle, cut_ok))
        return out

    def hard_reset(self, branch):
        branch.has_state = False
        branch.expect = 0
        branch.current = branch.previous = None
        branch.session_pending = True
        branch.gap_pending = False
        branch.gap_either = False
        branch.pending = None
        branch.lanes = ()
        branch.resetting = None
        return [branch]

    # EVENT LOOP
    def run(self, events):
        branches = [Branch()]
        for step, event in enumerate(events):
            kind, cycle = event[0], event[1]
            self.now = cycle
            nxt = {}
            for branch in branches:
                branch.progress = step
                self.prune_lanes(branch, cycle)
                if kind == "header":
                    _, _, pkt, optional, cut_ok = event
                    results = self.header(branch.clone(), pkt, cycle, cut_ok)
                    if optional:
                        skipped = branch.clone()
                        skipped.add_log("not_decided", pkt.key, cycle)
                        results.append(skipped)
                elif kind == "check":
                    _, _, pkt, cut_ok = event
                    results = self.check(branch.clone(), pkt, cycle, cut_ok)
                elif kind == "reset":
                    results = self.hard_reset(branch.clone())
                elif kind == "chan_reset":
                    fork = branch.clone()
                    fork.resetting = ("maybe", event[2])
                    results = [fork]
                elif kind == "chan_clear":
                    results = self.hard_reset(branch.clone())
                else:
                    raise ValueError(kind)
                for result in results:
                    nxt.setdefault(result.key(), result)
            branches = list(nxt.values())
            if not branches:
                return None, self.best_failure[1]
            if len(branches) > 2000:
                return None, "ch %d: more than 2000 open outcomes at cycle %d" % (
                    self.ch, cycle)

        done = []
        for branch in branches:
            leftover = [lane for lane in range(spec.LANES)
                        if branch.pointers[lane] < len(self.queues.get(lane, []))]
            if leftover:
                lane = leftover[0]
                item = self.queues[lane][branch.pointers[lane]]
                self.fail(branch, "ch %d lane %d: unexpected %s seq %d at cycle %d" % (
                    self.ch, lane, "cancel" if item.cancel else "message", item.seq,
                    item.first_cycle))
                continue
            done.append(branch)
        if not done:
            return None, self.best_failure[1]
        return done, ""


# EVENTS
def build_events(case, config, beats, resets, enables, table_writes=(), clear=None):
    """Parses every frame and orders the header and frame-check events.

    A hard reset (hardware or datapath) has a start (rst_n low, or the SW_RESET write),
    a clear window [clear, end) in which no input accepts beats, and its end. Receiver
    counters come back as a low and a high count per line.
    """
    packets = {}
    rx_low = {line: {name: 0 for name in spec.RX_COUNTERS} for line in range(4)}
    rx_high = {line: {name: 0 for name in spec.RX_COUNTERS} for line in range(4)}
    uncertain = {line: set() for line in range(4)}
    events = []
    problems = []
    hard = [r for r in resets if r["kind"] in ("hw", "dp")]
    for line, name in enumerate(spec.LINES):
        for index, frame in enumerate(case["frames"][name]):
            data = bytes.fromhex(frame["hex"])
            beat_cycles = beats.get((line, index)) or []
            nbeats = (len(data) + 7) // 8
            captured = [c for c in beat_cycles[:nbeats] if c is not None]
            abandoned = abandoned_at(beat_cycles, nbeats, resets)
            if abandoned is not None:
                # The MACs are reset with the block, so the line drops the rest of a
                # frame cut by a hardware reset and the receiver never sees it as a frame.
                late = [c for c in beat_cycles[abandoned:] if c is not None]
                if late:
                    problems.append("line %s frame %d: beats after the hardware reset at "
                                    "%d, the line must abandon a frame cut by it" % (
                                        name, index, late[0]))
                uncertain[line].add((line, index))
                for counter in ("FRAMES", "FCS_BAD", "TRUNCATED"):
                    rx_high[line][counter] += 1
                continue
            if len(captured) < nbeats or None in beat_cycles[:nbeats]:
                problems.append("line %s frame %d: %d beats captured, %d expected" % (
                    name, index, len(captured), nbeats))
                continue
            if len(beat_cycles) > nbeats:
                problems.append("line %s frame %d: %d beats captured, %d expected" % (
                    name, index, len(beat_cycles), nbeats))
            first, last = beat_cycles[0], beat_cycles[nbeats - 1]
            versions = [parse_frame(table_config, line, index, data, frame["fcs_bad"])
                        for table_config in config_versions(config, table_writes, line,
                                                            first, last)]
            pkt = versions[0]
            if len({(v.drop, v.channel) for v in versions}) > 1:
                accepted = [v for v in versions if v.drop is None]
                pkt = accepted[0] if accepted else versions[0]
                pkt.lookup_open = True
            pkt.first_cycle = first
            pkt.beat_cycles = beat_cycles[:nbeats]
            packets[pkt.key] = pkt
            pkt.cut = any(first < r["end"] and last >= r["clear"] for r in hard)
            enabled = enabled_at(enables, first)
            if pkt.cut:
                pkt.state = "cut"
            elif enabled is None:
                pkt.state = "maybe_disabled"
            elif not enabled:
                pkt.state = "disabled"
            else:
                pkt.state = "parsed"

            # Receiver counters
            if pkt.state == "parsed":
                options = [rx_counts(v) for v in versions]
            elif pkt.state == "disabled":
                options = [disabled_counts(pkt)]
            elif pkt.state == "maybe_disabled":
                options = [rx_counts(v) for v in versions] + [disabled_counts(pkt)]
            else:
                options = [{}, {"FRAMES": 1, "FCS_BAD": int(pkt.fcs_bad), "TRUNCATED": 1}]
            if len(options) > 1:
                uncertain[line].add(pkt.key)
            window = clear_window(clear, first, last)
            for counter in spec.RX_COUNTERS:
                values = [o.get(counter, 0) for o in options]
                if window == "before":
                    continue
                rx_low[line][counter] += 0 if window == "open" else min(values)
                rx_high[line][counter] += max(values)

            if pkt.drop is not None or pkt.state == "disabled":
                continue
            header_cycle = beat_cycles[pkt.decision_beat]
            check_cycle = last
            optional = pkt.state == "maybe_disabled" or getattr(pkt, "lookup_open", False)
            skip = False
            for r in hard:
                if r["start"] - DECIDE_LATE <= header_cycle <= r["start"] + DECIDE_LATE:
                    optional = True
                elif r["start"] + DECIDE_LATE < header_cycle < r["end"]:
                    skip = True
                if pkt.cut and header_cycle >= r["clear"] and first < r["end"]:
                    skip = True
            if skip:
                continue
            cut_ok = any(header_cycle - DECIDE_LATE <= r["start"] <= header_cycle
                         + RESET_HORIZON for r in resets
                         if r["kind"] in ("hw", "dp") or r.get("ch") == pkt.channel)
            events.append((header_cycle, 1, line, "header", pkt, optional, cut_ok))
            if not pkt.cut:
                phase = 0 if check_cycle > header_cycle else 2
                events.append((check_cycle, phase, line, "check", pkt, cut_ok))
    events.sort(key=lambda e: e[:3])
    return packets, (rx_low, rx_high), events, problems, uncertain


def abandoned_at(beat_cycles, nbeats, resets):
    """First beat lost by a frame that a hardware reset cut, or None."""
    for r in resets:
        if r["kind"] != "hw":
            continue
        before = [c for c in beat_cycles[:nbeats] if c is not None and c < r["start"]]
        if before and len(before) < nbeats:
            return len(before)
    return None


def disabled_counts(pkt):
    return {"FRAMES": 1, "DISABLED": 1, "FCS_BAD": int(pkt.fcs_bad)}


def clear_window(clear, first, last):
    """Where a frame's counter events fall against the last COUNTER_CLEAR write."""
    if clear is None or first > clear + CLEAR_MARGIN:
        return "after"
    if last < clear - CLEAR_MARGIN:
        return "before"
    return "open"


def config_versions(config, table_writes, line, first, last):
    """Table contents a frame may have looked up, one Config per possible version."""
    if not table_writes:
        return [config]
    before = config.with_writes([w for w in table_writes if w[0] < first - DECIDE_LATE])
    versions = [before]
    for write in table_writes:
        if write[1] == line and first - DECIDE_LATE <= write[0] <= last + DECIDE_LATE:
            versions.append(config.with_writes([w for w in table_writes if w[0] <= write[0]]))
    return versions


def enabled_at(enables, cycle, margin=8):
    """True, False, or None within margin cycles of a change of CTRL.ENABLE."""
    state = False
    for at, value in enables:
        if at <= cycle:
            state = value
    for at, value in enables:
        if abs(cycle - at) <= margin and value != enabled_at(enables, at - 1, 0):
            return None
    return state


def channel_events(events, resets, ch):
    out = []
    for event in events:
        cycle, phase, line, kind, pkt = event[:5]
        if pkt.channel != ch:
            continue
        if kind == "header":
            out.append(((cycle, phase, line), ("header", cycle, pkt, event[5], event[6])))
        else:
            out.append(((cycle, phase, line), ("check", cycle, pkt, event[5])))
    for reset in resets:
        if reset["kind"] in ("hw", "dp"):
            out.append(((reset["end"], -1, 0), ("reset", reset["end"])))
        elif reset["kind"] == "chan" and reset["ch"] == ch:
            early = reset["start"] - DECIDE_LATE
            out.append(((early, -1, 0), ("chan_reset", early, reset["start"])))
            out.append(((reset["end"], -1, 1), ("chan_clear", reset["end"])))
    out.sort(key=lambda e: e[0])
    return [event for _, event in out]


def run(case, beats, items, resets, enables, allow_overflow, table_writes=(),
        clear=None):
    config = Config.from_case(case)
    packets, rx, events, problems, uncertain = build_events(
        case, config, beats, resets, enables, table_writes, clear)
    result = {"rx": rx, "packets": packets, "problems": problems, "channels": {},
              "rx_uncertain": uncertain}
    channels = sorted({pkt.channel for pkt in packets.values() if pkt.channel is not None}
                      | {item.channel for item in items})
    for ch in channels:
        queues = {}
        for item in items:
            if item.channel == ch:
                queues.setdefault(item.tid, []).append(item)
        runner = ChannelRun(ch, queues, allow_overflow, clear)
        done, reason = runner.run(channel_events(events, resets, ch))
        result["channels"][ch] = {"branches": done, "reason": reason,
                                  "open_outcomes": runner.open_outcomes}
    return result
