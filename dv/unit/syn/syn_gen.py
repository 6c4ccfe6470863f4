#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import block  # noqa: E402
import jobs  # noqa: E402
import placement  # noqa: E402
import radio  # noqa: E402

A, B, R = placement.LINE_A, placement.LINE_B, placement.LINE_R
UNITS_PER_CYCLE = 125        # wire time in 1/36 byte times, as the top-level line model
UNITS_PER_BEAT = 288
GAP_UNITS = 720
HDR_LAT = 3                  # decision beat to header record, and last beat to frame check
PREFIX = {A: 42, B: 42, R: 58}   # Ethernet, IPv4 and UDP headers, plus the FEC header on R
FIRST_MESSAGE = 20


def replay(copies, settings, fec_channels, clears, datapath_clears, hold_done):
    """Placement model run over the headers, checks and clears in the order the unit takes
    them. A job's slot is freed done_delay + 200 cycles after the job."""
    model = placement.PlacementModel(settings["fec_b"], settings["settle"], settings["timeout"],
                                     fec_channels)
    events = []
    for copy in copies:
        events.append((copy.header_cycle, 1, copy.line, "header", copy))
        # A check in the cycle of its own header pairs with it.
        same = copy.check_cycle == copy.header_cycle
        events.append((copy.check_cycle, 2 if same else 0, copy.line, "check", copy))
    for cycle, channel in clears:
        events.append((cycle, 0, -1, "chan_clear", channel))
    for cycle in datapath_clears:
        events.append((cycle, 0, -2, "clear", None))
    events.sort(key=lambda item: item[:3])
    done_delay = settings["done_delay"]
    pending_done = []
    for cycle, _, _, kind, copy in events:
        for due, index in sorted(pending_done):
            if due <= cycle:
                model.slot_done(index)
                pending_done.remove((due, index))
        before = len(model.jobs)
        if kind == "chan_clear":
            model.chan_clear(copy, cycle)
            continue
        if kind == "clear":
            model.clear(cycle)
            pending_done.clear()
            continue
        getattr(model, kind)(copy, cycle)
        for job in model.jobs[before:]:
            job["kth_last_beat"] = copy.last_beat_cycle if kind == "check" else None
            slot = next(s for s in model.slots if s and s.job is job)
            job["slot_model"] = slot.index
            if (job["channel"], job["block"]) not in hold_done:
                pending_done.append((job["cycle"] + done_delay + 200, slot.index))
    model.timers(10 ** 9)
    return model


def expected_entries(model, blocks, hold_done):
    """Expected job entries of the checker: record fields, slot words, the words of copies still
    adding at the freeze, the true rows to rebuild and the rows of the suspects."""
    out = []
    for job in model.jobs:
        syndromes = block.block_syndromes(job["entered"], job["n"], job["b"])
        words = block.slot_words(syndromes)
        # A copy still adding at the freeze leaves the words it had added, which is harmless
        # because its position is erased. The checker accepts any prefix of its words.
        partial = {}
        for p, row in job["adding"].items():
            alone = [row if q == p else None for q in range(job["n"])]
            partial[str(p)] = ["%x" % w for w in block.slot_words(
                block.block_syndromes(alone, job["n"], job["b"]))]
        out.append({key: job[key] for key in ("cycle", "channel", "block", "n", "k", "b", "slow",
                                              "erase", "suspect", "rebuild", "sus_pos")}
                   | {"words": ["%x" % w for w in words], "partial": partial,
                      "truth": {str(p): blocks[(job["channel"], job["block"])].rows[p].hex()
                                for p in job["rebuild"]},
                      "rows": {str(p): job["entered"][p].hex() for p in job["sus_pos"]},
                      "hold": (job["channel"], job["block"]) in hold_done})
    return out


class Stimulus:
    def __init__(self, seed, fec_b=0, settle=1024, timeout=0x10000, fec_channels=range(64)):
        self.rnd = jobs.rng(seed)
        self.settings = {"fec_b": fec_b, "settle": settle, "timeout": timeout,
                         "max_cycles": 400000, "done_delay": 300}
        self.fec_channels = list(fec_channels)
        self.units = {A: 20 * UNITS_PER_CYCLE, B: 20 * UNITS_PER_CYCLE, R: 20 * UNITS_PER_CYCLE}
        self.copies = []
        self.lines = []
        self.extra = []
        self.hold_done = set()     # blocks whose slot the testbench keeps (no fix_slot_done)
        self.blocks = {}
        self.tags = {A: 0, B: 0, R: 0}
        self.clears = []
        self.datapath_clears = []
        self.quiet = []            # [first, last] cycles in which fec_busy must read 0
        self.ring_beats = {A: 0, B: 0, R: 0}
        self.overrun = None        # overrun tests: blocks whose jobs are checked from the report
        self.drops = None          # drop tests: the checker replays the model with dropped copies
        self.role = "line"         # phase of the copies being sent, for the drop checker

    # BLOCKS
    def new_block(self, channel, number, n, k, first_seq, sizes=None):
        case = jobs.BlockCase(self.rnd, n, k, self.settings["fec_b"], channel, number, first_seq,
                              sizes=sizes or [self.rnd.choice([60, 120, 300]) for _ in range(k)])
        case.seqs = []
        for payload in case.payloads:
            case.seqs.append((int.from_bytes(payload[10:18], "big"),
                              int.from_bytes(payload[18:20], "big")))
        self.blocks[(channel, number)] = case
        return case

    # COPIES
    def send(self, line, case, position, at=None, bad=False, corrupt=0, late=None):
        """Queue one copy of a position on a line, no earlier than cycle at. With late, the
        header and the frame check both come late cycles after the last beat."""
        if position < case.k:
            payload = bytearray(case.payloads[position])
            seq, count = case.seqs[position]
            kind = "data"
        else:
            payload = bytearray(case.rows[position])
            seq, count = case.seqs[0]
            kind = "parity"
        for index in self.rnd.sample(range(FIRST_MESSAGE, len(payload)), corrupt):
            payload[index] ^= self.rnd.randint(1, 255)
        fec = None
        if line == R:
            fec = (position >= case.k, position, case.k, case.n, case.number)
        copy = placement.Copy(line, case.channel, kind, seq, count, bytes(payload), fec, bad)
        copy.key = (case.channel, case.number)
        copy.position = position
        copy.role = self.role
        self._frame(copy, at, late)
        self.copies.append(copy)
        return copy

    def _frame(self, copy, at, late=None):
        line = copy.line
        prefix = PREFIX[line]
        frame_bytes = max(60, prefix + len(copy.payload))
        start_units = max(self.units[line], (at or 0) * UNITS_PER_CYCLE)
        beats = (frame_bytes + 7) // 8
        first_beat = prefix // 8
        raw = bytes(prefix) + copy.payload
        raw = raw.ljust(beats * 8, b"\0")
        if copy.kind == "parity":
            decision = (prefix - 1) // 8
        else:
            decision = (prefix + FIRST_MESSAGE - 1) // 8
        cycles = []
        for j in range(beats):
            cycles.append(-(-(start_units + j * UNITS_PER_BEAT) // UNITS_PER_CYCLE))
        copy.ring_first = self.ring_beats[line]
        copy.beat_cycles = cycles[first_beat:]
        self.ring_beats[line] += beats - first_beat
        for j in range(first_beat, beats):
            word = int.from_bytes(raw[8 * j:8 * j + 8], "little")
            keep = 0xFF if j < beats - 1 else (1 << (frame_bytes - 8 * j)) - 1
            self.lines.append((cycles[j], line, "B %d %016x %d %d %02x" % (
                line, word, j == first_beat, j == beats - 1, keep)))
        copy.header_cycle = cycles[decision] + HDR_LAT
        copy.check_cycle = max(cycles[-1] + HDR_LAT, copy.header_cycle)
        if late is not None:
            copy.header_cycle = copy.check_cycle = cycles[-1] + late
        kind = {"data": jobs.KIND_DATA, "parity": jobs.KIND_PARITY}[copy.kind]
        fec = 0
        if copy.fec:
            parity, position, k, n, number = copy.fec
            fec = parity << 31 | position << 25 | k << 18 | n << 11 | number << 3
        plen = len(copy.payload)
        session = int.from_bytes(copy.payload[:10], "little") if copy.kind == "data" else 0
        tag = self.tags[line]
        self.tags[line] = (tag + 1) % 16
        copy.last_beat_cycle = cycles[-1]
        self.lines.append((copy.header_cycle, line, "H %d %d %d %x %d %d %d %x %x %d" % (
            line, kind, copy.channel, copy.seq, copy.count, plen, prefix % 8, fec, session, tag)))
        self.lines.append((copy.check_cycle, line, "C %d %d %d" % (line, int(copy.bad), tag)))
        last_units = start_units + (beats - 1) * UNITS_PER_BEAT + 36 * (frame_bytes - 8 * (beats - 1))
        self.units[line] = last_units + GAP_UNITS

    def _write_overrun(self, out):
        """Rows, copies and ring beat times of the overrun blocks, for the checker."""
        blocks = []
        for case in self.overrun["blocks"]:
            copies = []
            for copy in self.copies:
                if copy.channel != case.channel:
                    continue
                if copy.kind == "data" and copy.line != R:
                    position = next(p for p in range(case.k) if case.seqs[p][0] == copy.seq)
                else:
                    position = copy.fec[1]
                copies.append({"line": copy.line, "position": position,
                               "burst": copy in self.overrun["burst"],
                               "measure": copy in self.overrun["measure"],
                               "ring_first": copy.ring_first, "beats": len(copy.beat_cycles),
                               "first_cycle": copy.beat_cycles[0],
                               "last_cycle": copy.beat_cycles[-1],
                               "check_cycle": copy.check_cycle})
            blocks.append({"channel": case.channel, "block": case.number, "n": case.n,
                           "k": case.k, "b": case.b, "rows": [row.hex() for row in case.rows],
                           "copies": copies})
        ring = {line: [] for line in (A, B, R)}
        for copy in self.copies:
            ring[copy.line].append((copy.ring_first, copy.beat_cycles))
        cycles = {str(line): [c for _, beats in sorted(entries) for c in beats]
                  for line, entries in ring.items()}
        (out / "overrun.json").write_text(json.dumps({
            "blocks": blocks, "ring_cycles": cycles, "mid_copy": self.overrun["mid_copy"]}))

    def _write_drops(self, out):
        """Every copy with its ring place and the rows of every block, for the replay of the
        placement model with the copies that the unit dropped."""
        copies = []
        for copy in self.copies:
            copies.append({"line": copy.line, "channel": copy.channel, "kind": copy.kind,
                           "seq": copy.seq, "count": copy.count, "payload": copy.payload.hex(),
                           "fec": copy.fec, "bad": copy.bad, "header_cycle": copy.header_cycle,
                           "check_cycle": copy.check_cycle,
                           "last_beat_cycle": copy.last_beat_cycle,
                           "ring_first": copy.ring_first, "beat_cycles": copy.beat_cycles,
                           "block": list(copy.key), "position": copy.position,
                           "role": copy.role})
        blocks = [{"channel": case.channel, "block": case.number, "n": case.n, "k": case.k,
                   "b": case.b, "rows": [row.hex() for row in case.rows]}
                  for case in self.blocks.values()]
        (out / "drops.json").write_text(json.dumps({
            "settings": self.settings, "fec_channels": self.fec_channels,
            "copies": copies, "blocks": blocks, "need": self.drops["need"]}))

    def chan_clear(self, cycle, channel):
        self.clears.append((cycle, channel))
        self.extra.append((cycle, 3, "CHCLEAR %d" % channel))

    def clear(self, cycle):
        """Datapath clear in a cycle with no frame in progress on any line."""
        self.datapath_clears.append(cycle)
        self.extra.append((cycle, 3, "CLEAR"))

    def reset(self, cycle, length=3):
        """Hardware reset of length cycles in a cycle with no frame in progress."""
        self.datapath_clears.append(cycle)
        self.extra.append((cycle, 3, "RESET %d" % length))

    def gap(self, line, cycles):
        self.units[line] += cycles * UNITS_PER_CYCLE

    def now(self, line):
        return -(-self.units[line] // UNITS_PER_CYCLE)

    # MODEL
    def run_model(self):
        return replay(self.copies, self.settings, self.fec_channels, self.clears,
                      self.datapath_clears, self.hold_done)

    def write(self, out):
        model = self.run_model()
        out.mkdir(parents=True, exist_ok=True)
        with open(out / "events.txt", "w") as handle:
            for cycle, line, text in sorted(self.lines + self.extra, key=lambda e: (e[0], e[1])):
                handle.write("%d %s\n" % (cycle, text))
        expected_jobs = expected_entries(model, self.blocks, self.hold_done)
        (out / "hold.txt").write_text("".join("%d %d\n" % key for key in sorted(self.hold_done)))
        if self.overrun is not None:
            self._write_overrun(out)
        if self.drops is not None:
            self._write_drops(out)
        chan_fec = sum(1 << c for c in self.fec_channels)
        plus = " ".join("+%s=%d" % item for item in self.settings.items())
        last = max([c for c, _, _ in self.lines] + [c for c, _ in model.fails] +
                   [job["cycle"] for job in model.jobs])
        if self.drops is not None:
            # Every block that does not freeze closes at its timer.
            taken = max(min(c.header_cycle for c in self.copies if c.key == key)
                        for key in self.blocks)
            last = max(last, taken + self.settings["timeout"] + self.settings["done_delay"] + 400)
        # Overruns decide which blocks get a job, so the run ends on time alone.
        job_count = 0 if self.overrun is not None or self.drops is not None else len(model.jobs)
        plus += " +chan_fec=%x +jobs=%d +min_cycles=%d" % (chan_fec, job_count, last + 2000)
        (out / "plusargs.txt").write_text(plus + "\n")
        (out / "expect.json").write_text(json.dumps({
            "jobs": expected_jobs, "events": model.events, "quiet": self.quiet,
            "fails": [channel for _, channel in model.fails],
            "last_event": max(c for c, _, _ in self.lines)}))
        return model


# TESTS

def t_syn_once(stim):
    # R's position 0 sets the tracker, then every data position comes on A, B and R, parity
    # on R. Position 3 is lost everywhere and 5 on A and R, so B's copy of 5 enters.
    case = stim.new_block(1, 0, 12, 8, 1000)
    stim.send(R, case, 0)
    for p in range(case.k):
        if p not in (3, 5):
            stim.send(A, case, p, at=stim.now(R) + 100)
        if p != 3:
            stim.send(B, case, p, at=stim.now(A) + 100)
    for p in range(1, case.n):
        if p not in (3, 5):
            stim.send(R, case, p, at=stim.now(B) + 150)


def t_syn_suspect(stim):
    # R leads. A and B lose 2 and 6, and R's copies of them fail their frame check.
    case = stim.new_block(2, 5, 14, 10, 50000)
    for p in range(case.n):
        bad = p in (2, 6)
        stim.send(R, case, p, bad=bad, corrupt=3 if bad else 0)
        if p < case.k and p not in (2, 6):
            stim.send(A, case, p, at=stim.now(R) + 300)


def t_syn_radio_lead(stim):
    # k = 16, n = 20, R leads and loses 3, 5, 7, 9 and 11. A lags by about three packets and
    # loses 11 as well, so A's 3, 5, 7 and 9 are placed from their neighbours.
    case = stim.new_block(3, 9, 20, 16, 7000, sizes=[100] * 16)
    lost = {3, 5, 7, 9, 11}
    for p in range(case.n):
        if p not in lost:
            stim.send(R, case, p)
    for p in range(case.k):
        if p != 11:
            stim.send(A, case, p, at=20 + 3 * 90 + p * 90)


def t_syn_ab_lead(stim):
    # A and B lead R by several packets and both lose 4 and 9. R delivers 4 and loses 9.
    case = stim.new_block(4, 200, 20, 16, 300000, sizes=[100] * 16)
    for p in range(case.k):
        if p not in (4, 9):
            stim.send(A, case, p)
            stim.send(B, case, p, at=stim.now(A) + 20)
    for p in range(case.n):
        if p != 9:
            stim.send(R, case, p, at=stim.now(A) + 2000)


def t_syn_ab_lead_blocks(stim):
    # R's position 0 of block 0 sets the tracker, then A and B run four packets ahead of R
    # across the boundary into block 1, so A's and B's copies of block 1's first positions
    # arrive before any R header of block 1. A and B lose block 0 position 12 and block 1
    # position 13, R loses block 0 position 13 and block 1 position 12.
    zero = stim.new_block(11, 0, 20, 16, 500, sizes=[80] * 16)
    one = stim.new_block(11, 1, 20, 16, zero.seqs[-1][0] + zero.seqs[-1][1], sizes=[80] * 16)
    stim.send(R, zero, 0)
    ahead = [(zero, p) for p in range(1, 16)] + [(one, p) for p in range(16)]
    radio = [(zero, p) for p in range(1, 20)] + [(one, p) for p in range(20)]
    gap = 4
    start = stim.now(R)
    for index, (case, p) in enumerate(ahead):
        if (case, p) not in ((zero, 12), (one, 13)):
            stim.send(A, case, p, at=start + 60 * index)
            stim.send(B, case, p, at=start + 60 * index + 10)
    for index, (case, p) in enumerate(radio):
        if (case, p) not in ((zero, 13), (one, 12)):
            stim.send(R, case, p, at=start + 60 * (index + gap))


def t_syn_late_parity(stim):
    # Block 0 completes on A, then its parity comes on R. Block 1 is rebuilt by the fast path
    # and its late parity follows with all four slots in use by other channels.
    first = stim.new_block(5, 0, 10, 6, 100)
    stim.send(R, first, 0)
    for p in range(1, first.k):
        stim.send(A, first, p, at=stim.now(R))
    for p in range(first.k, first.n):
        stim.send(R, first, p, at=stim.now(A) + 500)
    second = stim.new_block(5, 1, 10, 6, first.seqs[-1][0] + first.seqs[-1][1])
    for p in range(second.n):
        if p not in (1, 2, 8, 9):
            stim.send(R, second, p)
    busy = []
    for channel in (20, 21, 22, 23):
        other = stim.new_block(channel, 7, 10, 8, 9000 * channel)
        stim.hold_done.add((channel, 7))
        stim.send(R, other, 0, at=stim.now(A))
        for p in range(1, other.k - 1):
            stim.send(A, other, p, at=stim.now(R))
        stim.send(R, other, other.k, at=stim.now(A))
        busy.append(other)
    for p in (8, 9, 1):
        stim.send(R, second, p, at=stim.now(R) + 800)


def t_syn_no_slot(stim):
    # Five blocks of five channels open at once: the last is refused and stays refused, and
    # the other four complete on A and B.
    cases = [stim.new_block(30 + index, 3, 8, 6, 1000 * (index + 1)) for index in range(5)]
    for case in cases:
        stim.send(R, case, 0)
    for p in range(1, 6):
        for case in cases:
            stim.send(A if p % 2 else B, case, p, at=max(stim.now(A), stim.now(B), stim.now(R)))
    for case in cases:
        stim.send(R, case, 6)


def t_syn_slow(stim):
    stim.settings.update(settle=600, timeout=40000)
    # Block 0: suspects and losses keep it below k, R moves to block 1, settle closes it with
    # lost at most n - k (slow path).
    zero = stim.new_block(6, 0, 12, 8, 10)
    for p in (0, 1, 2, 3, 4, 7, 8, 9):
        stim.send(R, zero, p, bad=p in (1, 2, 3), corrupt=2 if p in (1, 2, 3) else 0)
    one = stim.new_block(6, 1, 12, 8, zero.seqs[-1][0] + zero.seqs[-1][1])
    stim.send(R, one, 0, at=stim.now(R) + 200)
    # Block 5 of channel 7 loses too much and is closed by its timer (failure).
    lost = stim.new_block(7, 5, 12, 8, 500)
    stim.send(R, lost, 0)
    for p in (1, 2):
        stim.send(A, lost, p, at=stim.now(R))


def t_syn_older_finish(stim):
    # Block 0 freezes on the fast path, and its slot is held for 1,200 cycles. Block 1 is
    # complete from R meanwhile. Block 0 finishes after block 1, and R's parity of block 1
    # that comes later must still be discarded without a slot. The short block timer would
    # close such a slot with a failure pulse before the run ends.
    stim.settings.update(timeout=1500, done_delay=1000)
    zero = stim.new_block(4, 0, 10, 6, 50)
    for p in (0, 2, 3, 4, 5, 6):
        stim.send(R, zero, p)
    one = stim.new_block(4, 1, 10, 6, zero.seqs[-1][0] + zero.seqs[-1][1])
    for p in range(one.k):
        stim.send(R, one, p)
    stim.send(R, one, 7, at=stim.now(R) + 1500)


def t_syn_chan_clear(stim):
    # Channel 8 block 2 has positions in but no job when its channel reset completes. The
    # slot is freed, the tracker forgotten, and R's later copies of the same block start a
    # new slot. Channel 9's frozen block keeps its slot and job across channel 8's reset.
    keep = stim.new_block(9, 1, 10, 6, 70000)
    for p in range(keep.n):
        if p not in (2, 3):
            stim.send(R, keep, p)
    gone = stim.new_block(8, 2, 10, 6, 100)
    for p in (0, 1, 2):
        stim.send(R, gone, p)
    stim.send(A, gone, 3, at=stim.now(R))
    stim.chan_clear(stim.now(A) + 50, 8)
    for p in (4, 5, 6, 7, 8, 9):
        stim.send(R, gone, p, at=stim.now(A) + 100)


def t_syn_clear(stim):
    # A datapath clear while channel 14's block accumulates. Its slot, tracker and positions
    # are gone, so R's later copies start over and the block fails at its timer. Channel
    # 15's block arrives after the clear and freezes as usual.
    stim.settings.update(timeout=30000)
    lost = stim.new_block(14, 0, 12, 8, 100)
    for p in range(6):
        stim.send(R, lost, p)
    at = max(stim.now(A), stim.now(B), stim.now(R)) + 40
    stim.clear(at)
    for p in range(6, 12):
        stim.send(R, lost, p, at=at + 60)
    fresh = stim.new_block(15, 0, 12, 8, 5000)
    for p in range(12):
        if p not in (2, 5):
            stim.send(R, fresh, p)


def t_syn_four_freeze(stim):
    # Block W of channel 40 freezes, then blocks of channels 41, 42 and 43 reach k positions
    # within a cycle of each other on A, B and R.
    x = stim.new_block(41, 2, 12, 8, 5000, sizes=[100] * 8)
    y = stim.new_block(42, 3, 12, 8, 9000, sizes=[100] * 8)
    z = stim.new_block(43, 4, 12, 8, 13000, sizes=[84] * 8)
    for case in (x, y):
        stim.send(R, case, 0)
        stim.send(R, case, 8)
    stim.send(R, y, 9)
    stim.send(R, z, 8)
    w = stim.new_block(40, 1, 20, 16, 100, sizes=[200] * 16)
    for p in range(w.n):
        if p not in (0, 5, 9, 13):
            stim.send(R, w, p)
    start = stim.now(R)
    # Each block's first rebuilt position differs (Z 4, Y 6, X 7), so its first word can be
    # told apart on fix_out.
    for p in (0, 1, 2, 3, 5, 6, 7):
        stim.send(R, z, p, at=start)
    frame = stim.now(R) - start
    for p in range(1, 7):
        stim.send(A, x, p, at=start + frame // 7)
    for p in range(1, 6):
        stim.send(B, y, p, at=start + frame // 7 + frame // 7)


def _late_header_rounds(stim, cut, first_channel, offsets):
    """Rounds of one radio copy whose header and check come after its last beat, then a
    cut (clear or reset) a set number of cycles after the header, while the header is in the
    placement pipeline or just placed. fec_busy must stay 0 after every cut, and four blocks
    that follow must each find a slot."""
    channel = first_channel
    for offset in offsets:
        case = stim.new_block(channel, 9, 8, 6, 4000 * channel, sizes=[60] * 6)
        parity = offset % 2 == 1
        copy = stim.send(R, case, 6 if parity else 0, at=stim.now(R) + 50, late=4)
        cut(copy.header_cycle + offset)
        stim.gap(R, 100)
        for line in (A, B):
            stim.units[line] = max(stim.units[line], stim.units[R])
        stim.quiet.append([copy.header_cycle + offset + 4, stim.now(R) + 40])
        channel += 1
    blocks = [stim.new_block(channel + index, 4, 8, 6, 100000 * (index + 1), sizes=[60] * 6)
              for index in range(4)]
    start = stim.now(R) + 50
    for p in (0, 1, 3, 4, 5, 6):
        for case in blocks:
            stim.send(R, case, p, at=start)


def t_syn_clear_place(stim):
    # A datapath clear 1 to 9 cycles after a late header, for a data and a parity header.
    _late_header_rounds(stim, stim.clear, 20, range(1, 10))


def t_syn_reset_place(stim):
    # The same with a 3-cycle hardware reset in place of the clear.
    _late_header_rounds(stim, stim.reset, 40, range(1, 10))


def _overrun(stim, bursts, stagger, mid_copy):
    # Three blocks of maximum-size copies (n = 64, k = 48), one per line: X on A, Y on B and
    # Z on R. R's position 0 of X and Y sets their trackers. Two copies on each line, sent
    # together and left to drain, measure the engine. The lines then send burst copies back
    # to back, which the engine cannot add at 1.3 beats per cycle, so rings are overrun. After
    # a quiet spell the rest of each block comes one copy at a time, so nothing else of the
    # block is adding when it freezes. Z never sends 44 and 46.
    stim.settings.update(timeout=0xFFFFFF, max_cycles=300000)
    sizes = [radio.PAYLOAD_COLUMNS] * 48
    x = stim.new_block(50, 0, 64, 48, 1000, sizes=sizes)
    y = stim.new_block(51, 0, 64, 48, 400000, sizes=sizes)
    z = stim.new_block(52, 0, 64, 48, 800000, sizes=sizes)
    stim.send(R, x, 0)
    stim.send(R, y, 0)
    order = {A: (x, iter(range(1, 48))), B: (y, iter(range(1, 48))),
             R: (z, iter(p for p in range(48) if p not in (44, 46)))}

    def align(cycle):
        for line in (A, B, R):
            stim.units[line] = cycle * UNITS_PER_CYCLE

    align(stim.now(R) + 200)
    measure = []
    for _ in range(2):
        for line in (A, B, R):
            case, positions = order[line]
            measure.append(stim.send(line, case, next(positions)))
    start = max(stim.now(line) for line in (A, B, R)) + 2000
    for line in (A, B, R):
        stim.units[line] = (start + stagger[line]) * UNITS_PER_CYCLE
    burst = []
    for index in range(max(bursts.values())):
        for line in (A, B, R):
            if index < bursts[line]:
                case, positions = order[line]
                burst.append(stim.send(line, case, next(positions)))
    align(max(stim.now(line) for line in (A, B, R)) + 3000)
    spacing = 300
    for line in (A, B, R):
        case, positions = order[line]
        for p in positions:
            stim.send(line, case, p)
            stim.gap(line, spacing)
    for case in (z, x, y):
        for p in range(48, 64):
            stim.send(R, case, p)
            stim.gap(R, spacing)
    stim.overrun = {"blocks": [x, y, z], "burst": burst, "measure": measure,
                    "mid_copy": mid_copy}


def t_syn_overrun(stim):
    _overrun(stim, {A: 16, B: 16, R: 16}, {A: 0, B: 0, R: 0}, mid_copy=False)


def t_syn_overrun_mid(stim):
    # B and R stop while A is overrun, so once their rings drain the engine adds A's copy at
    # the cursor alone until A writes over it.
    _overrun(stim, {A: 20, B: 12, R: 12}, {A: 100, B: 150, R: 300}, mid_copy=True)


def _drop_run(stim, homes, never, bursts, stagger, burst_bad, refill, parity, spacing=300):
    """Blocks of large copies whose bursts overrun the rings, then copies one at a time.

    homes maps each block to the line that carries its data (R also sends position 0 of an
    A or B block first, which sets its tracker). never holds the data positions a block never
    sends, the last ones for an A or B block. Each line sends bursts[line] copies back to
    back from its blocks in turn, and burst_bad picks the burst copies with a bad frame
    check. After a quiet spell, refill sends (block, position, line, bad) copies of burst
    positions on other lines, then each line sends the rest of its blocks, and R sends
    parity[block] = [(position, bad)]."""
    cases = list(homes)
    for case in cases:
        if homes[case] != R:
            stim.send(R, case, 0)
    queues = {line: [] for line in (A, B, R)}
    for line in (A, B, R):
        mine = [case for case in cases if homes[case] == line]
        lists = [[(case, p) for p in range(case.k)
                  if p not in never.get(case, ()) and (p or line == R)] for case in mine]
        while any(lists):
            for entries in lists:
                if entries:
                    queues[line].append(entries.pop(0))

    start = max(stim.now(line) for line in (A, B, R)) + 200
    for line in (A, B, R):
        stim.units[line] = (start + stagger.get(line, 0)) * UNITS_PER_CYCLE
    stim.role = "burst"
    sent = []
    for index in range(max(bursts.values())):
        for line in (A, B, R):
            if index < bursts[line] and queues[line]:
                case, p = queues[line].pop(0)
                bad = burst_bad(case, p)
                stim.send(line, case, p, bad=bad, corrupt=3 if bad else 0)
                sent.append((case, p, line))

    def align(cycle):
        for line in (A, B, R):
            stim.units[line] = cycle * UNITS_PER_CYCLE

    align(max(stim.now(line) for line in (A, B, R)) + 3000)
    # Refills go one at a time over all lines, so the engine is never behind when one arrives.
    stim.role = "refill"
    for case, p, line, bad in refill(sent):
        stim.send(line, case, p, bad=bad, corrupt=3 if bad else 0,
                  at=max(stim.now(other) for other in (A, B, R)) + spacing)
    align(max(stim.now(line) for line in (A, B, R)) + 1000)
    stim.role = "rest"
    for line in (A, B, R):
        for case, p in queues[line]:
            stim.send(line, case, p)
            stim.gap(line, spacing)
    align(max(stim.now(line) for line in (A, B, R)) + 1000)
    stim.role = "parity"
    for case in cases:
        for p, bad in parity.get(case, []):
            stim.send(R, case, p, bad=bad, corrupt=3 if bad else 0)
            stim.gap(R, 100)

    # Blocks that never freeze close at their timer, well after the last copy.
    first = min(copy.header_cycle for copy in stim.copies)
    last = max(cycle for cycle, _, _ in stim.lines)
    stim.settings.update(timeout=last - first + 3000)
    stim.settings["max_cycles"] = 2 * (last - first) + 30000


def _other_line(line, index):
    return [item for item in (A, B, R) if item != line][index % 2]


def t_syn_overrun_refill(stim):
    # Three blocks of maximum-size copies (n = 64, k = 48), X on A, Y on B and Z on R, overrun
    # the rings with 16 copies each. Every burst position is sent again later on another line,
    # and every third burst copy has a bad frame check while its refill is good, and the other
    # way round for the copy after it, so a refill that comes in shows that its burst copy was
    # dropped. Each block never sends two or three data positions, so it gets a job.
    sizes = [radio.PAYLOAD_COLUMNS] * 48
    x = stim.new_block(50, 0, 64, 48, 1000, sizes=sizes)
    y = stim.new_block(51, 0, 64, 48, 400000, sizes=sizes)
    z = stim.new_block(52, 0, 64, 48, 800000, sizes=sizes)
    never = {x: (46, 47), y: (45, 46, 47), z: (44, 46)}

    def refill(sent):
        out = []
        for index, (case, p, line) in enumerate(sent):
            out.append((case, p, _other_line(line, index), p % 3 == 1))
        return out

    _drop_run(stim, {x: A, y: B, z: R}, never, {A: 16, B: 16, R: 16}, {},
              lambda case, p: p % 3 == 0, refill,
              {case: [(p, False) for p in range(48, 64)] for case in (x, y, z)})
    stim.drops = {"need": ["drop", "refill", "refill_shown"]}


def t_syn_overrun_erasure(stim):
    # The same overrun, and no burst position is sent again. X gets all its parity, so it
    # freezes with its dropped positions erased. Every parity copy of Y fails its frame check,
    # so Y stays below k and its timer closes it: a slow-path job while at most 14 of its
    # copies are dropped. Z sends two parity positions, so one dropped copy makes it fail.
    # Some burst copies of X and Z have a bad frame check, so a dropped one must be erased
    # and rebuilt, never made a suspect.
    sizes = [radio.PAYLOAD_COLUMNS] * 48
    x = stim.new_block(50, 0, 64, 48, 1000, sizes=sizes)
    y = stim.new_block(51, 0, 64, 48, 400000, sizes=sizes)
    z = stim.new_block(52, 0, 64, 48, 800000, sizes=sizes)
    never = {x: (47,), y: (46, 47), z: (44, 46)}
    parity = {x: [(p, False) for p in range(48, 64)], y: [(p, True) for p in range(48, 64)],
              z: [(48, False), (49, False)]}
    _drop_run(stim, {x: A, y: B, z: R}, never, {A: 16, B: 16, R: 16}, {},
              lambda case, p: case is not y and p % 5 == 2, lambda sent: [], parity)
    stim.drops = {"need": ["drop", "erasure"]}


def _overrun_random(stim, index):
    # Four blocks of four channels, one per slot, with random n, k, copy sizes, bursts, bad
    # frame checks, refills on other lines, positions never sent and parity.
    rnd = stim.rnd = jobs.rng(1000 * index + 7)
    channels = rnd.sample(range(64), 4)
    homes = {}
    never = {}
    parity = {}
    for slot, channel in enumerate(channels):
        n = rnd.randint(48, 64)
        k = n - rnd.randint(10, 16)
        sizes = [rnd.randint(1100, radio.PAYLOAD_COLUMNS) for _ in range(k)]
        case = stim.new_block(channel, rnd.randrange(256), n, k, rnd.randrange(1 << 40),
                              sizes=sizes)
        homes[case] = [A, B, R, rnd.choice([A, B, R])][slot]
        # An A or B copy after a position that no line sends cannot be placed, so those
        # blocks lose their last positions.
        count = rnd.randint(1, 2)
        if homes[case] == R:
            never[case] = rnd.sample(range(k // 2, k), count)
        else:
            never[case] = list(range(k - count, k))
        parity[case] = [(p, rnd.random() < 0.15) for p in range(k, n)
                        if rnd.random() < 0.85]
    bursts = {line: rnd.randint(10, 18) for line in (A, B, R)}
    stagger = {line: rnd.randint(0, 300) for line in (A, B, R)}
    bad = {}

    def burst_bad(case, p):
        bad[(case.channel, p)] = rnd.random() < 0.2
        return bad[(case.channel, p)]

    def refill(sent):
        out = []
        for case, p, line in sent:
            if rnd.random() < 0.6:
                # A refill of a bad burst copy is good, and the other way round, where chosen.
                flip = rnd.random() < 0.5
                out.append((case, p, _other_line(line, rnd.randrange(2)),
                            flip and not bad[(case.channel, p)]))
        return out

    _drop_run(stim, homes, never, bursts, stagger, burst_bad, refill, parity)
    stim.drops = {"need": ["drop"]}


def t_syn_overrun_random_1(stim):
    _overrun_random(stim, 1)


def t_syn_overrun_random_2(stim):
    _overrun_random(stim, 2)


def t_syn_overrun_random_3(stim):
    _overrun_random(stim, 3)


TESTS = {name[2:]: fn for name, fn in globals().items() if name.startswith("t_syn_")}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.test not in TESTS:
        raise SystemExit("unknown test %s" % args.test)
    stim = Stimulus(args.seed)
    TESTS[args.test](stim)
    model = stim.write(pathlib.Path(args.out))
    print("%s: %d copies, %d jobs, events %s, fails %s" % (args.test, len(stim.copies),
                                                         len(model.jobs), model.events,
                                                         model.fails))
    for job in model.jobs:
        print("  job channel %d block %d %s erase %s suspect %s rebuild %s"
              % (job["channel"], job["block"], "slow" if job["slow"] else "fast", job["erase"],
                 job["suspect"], job["rebuild"]))


if __name__ == "__main__":
    main()
