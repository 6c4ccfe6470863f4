import json
import os
import shutil

import pytest
import yaml

import check
import gen
import synth

BASE = {
    "seed": 21,
    "profiles": ["mold64", "short8"],
    "checks": {"allow_overflow": False, "latency_max": 12},
    "channels": [
        {"ch": 2, "profile": "mold64",
         "feed": {"packets": 12, "start_seq": 1, "messages": [1, 4], "body": [1, 30],
                  "interval": [300, 400]}},
        {"ch": 3, "profile": "short8",
         "feed": {"packets": 12, "start_seq": 250, "messages": [1, 4], "body": [1, 30],
                  "interval": [300, 400], "offset": 150}},
    ],
    "lines": {"a": {"channels": [2, 3], "fcs_bad": [4]},
              "b": {"channels": [2, 3], "skew": 700}},
}


@pytest.fixture(scope="module")
def golden(tmp_path_factory):
    directory = str(tmp_path_factory.mktemp("golden"))
    gen.write_outputs(gen.Generator(dict(BASE, name="golden")), directory)
    synth.synthesize(directory)
    return directory


def run(directory):
    problems, _ = check.check(directory)
    return problems


def copy(golden, tmp_path):
    target = str(tmp_path / "case")
    shutil.copytree(golden, target)
    return target


def edit(directory, name, change):
    path = os.path.join(directory, name)
    lines = open(path).read().splitlines()
    lines = change(lines)
    open(path, "w").write("".join(line + "\n" for line in lines))


def message_lines(lines, channel):
    """Indexes of the first beats of the channel's messages."""
    out = []
    started = set()
    for i, line in enumerate(lines):
        _, tid, _, last, user, _ = line.split()
        user = int(user, 16)
        if tid not in started and user & 0x3F == channel and not user >> 136 & 1:
            out.append(i)
        if last == "1":
            started.discard(tid)
        else:
            started.add(tid)
    return out


def test_golden_passes(golden):
    assert run(golden) == []


def mutate_tuser(lines, index, bit):
    tid = lines[index].split()[1]
    for i in range(index, len(lines)):
        fields = lines[i].split()
        if fields[1] != tid:
            continue
        fields[4] = "%035x" % (int(fields[4], 16) ^ 1 << bit)
        lines[i] = " ".join(fields)
        if fields[3] == "1":
            break
    return lines


MUTATIONS = {
    "drop_beat": lambda lines: lines[:40] + lines[41:],
    "flip_byte": lambda lines: lines[:30] + [" ".join(lines[30].split()[:5] + [
        "%016x" % (int(lines[30].split()[5], 16) ^ 0xFF)])] + lines[31:],
    "gap_flag": lambda lines: mutate_tuser(lines, message_lines(lines, 2)[20], 135),
    "session_flag": lambda lines: mutate_tuser(lines, message_lines(lines, 3)[15], 137),
    "recovered_flag": lambda lines: mutate_tuser(lines, message_lines(lines, 3)[9], 134),
    "timestamp": lambda lines: mutate_tuser(lines, message_lines(lines, 2)[-1], 75),
    "channel": lambda lines: mutate_tuser(lines, message_lines(lines, 2)[-1], 0),
    "duplicate_tail": lambda lines: lines + [" ".join(
        [str(int(lines[-1].split()[0]) + 5)] + lines[-1].split()[1:])],
    "late_output": lambda lines: [" ".join([str(int(l.split()[0]) + 20)] + l.split()[1:])
                                  for l in lines],
    "garbage_line": lambda lines: lines + ["x y z"],
    "empty": lambda lines: [],
}


@pytest.mark.parametrize("name", sorted(MUTATIONS))
def test_mutated_capture_fails(golden, tmp_path, name):
    directory = copy(golden, tmp_path)
    edit(directory, "out_beats.txt", MUTATIONS[name])
    problems = run(directory) if name not in ("garbage_line", "empty") else None
    if problems is None:
        with pytest.raises(check.CheckError):
            run(directory)
    else:
        assert problems, name


def test_cancel_record_removed_fails(golden, tmp_path):
    directory = copy(golden, tmp_path)
    edit(directory, "out_beats.txt",
         lambda lines: [l for l in lines if not int(l.split()[4], 16) >> 136 & 1])
    assert run(directory)


def test_missing_in_beat_fails(golden, tmp_path):
    directory = copy(golden, tmp_path)
    edit(directory, "in_beats.txt", lambda lines: lines[:100] + lines[101:])
    assert run(directory)


def test_testbench_failure_fails(golden, tmp_path):
    directory = copy(golden, tmp_path)
    edit(directory, "tb_status.txt", lambda lines: ["FAIL watchdog"])
    assert run(directory)


def test_counter_mismatch_fails(golden, tmp_path):
    directory = copy(golden, tmp_path)

    def change(lines):
        out = []
        for line in lines:
            fields = line.split()
            if fields[1] == "R" and fields[2] == "2104":
                fields[3] = "%08x" % (int(fields[3], 16) + 1)
            out.append(" ".join(fields))
        return out
    edit(directory, "apb_log.txt", change)
    assert run(directory)


def test_missing_file_fails(golden, tmp_path):
    directory = copy(golden, tmp_path)
    os.remove(os.path.join(directory, "apb_log.txt"))
    with pytest.raises(check.CheckError):
        run(directory)


# HOLD RULES
@pytest.fixture(scope="module")
def golden_hold(tmp_path_factory):
    # The idealized block delivers a packet ahead of E at once, which the hold rules
    # forbid, so this capture has no loss and no failed check.
    directory = str(tmp_path_factory.mktemp("golden_hold"))
    lines = {"a": {"channels": [2, 3]}, "b": {"channels": [2, 3], "skew": 700}}
    gen.write_outputs(gen.Generator(dict(BASE, name="golden_hold", lines=lines)), directory)
    synth.synthesize(directory)
    path = os.path.join(directory, "case.json")
    case = json.load(open(path))
    case["features"] = ["hold"]
    case["settings"] = dict(gen.TEST_SETTINGS)
    json.dump(case, open(path, "w"))
    return directory


def test_golden_passes_hold_rules(golden_hold):
    assert run(golden_hold) == []


@pytest.mark.parametrize("name", sorted(set(MUTATIONS) - {"garbage_line", "empty"}))
def test_mutated_capture_fails_hold_rules(golden_hold, tmp_path, name):
    directory = str(tmp_path / "case")
    shutil.copytree(golden_hold, directory)
    edit(directory, "out_beats.txt", MUTATIONS[name])
    assert run(directory), name


def drop_message(lines, channel, number, flag_next):
    """Removes one message of a channel and optionally flags the next one as a gap."""
    starts = message_lines(lines, channel)
    first, following = starts[number], starts[number + 1]
    tid = lines[first].split()[1]
    kept = []
    removing = False
    for i, line in enumerate(lines):
        fields = line.split()
        if i == first:
            removing = True
        if removing and fields[1] == tid:
            if fields[3] == "1":
                removing = False
            continue
        kept.append(line)
    if flag_next:
        kept = mutate_tuser(kept, message_lines(kept, channel)[number], 135)
    return kept


def test_lost_message_fails_hold_rules(golden_hold, tmp_path):
    directory = str(tmp_path / "case")
    shutil.copytree(golden_hold, directory)
    edit(directory, "out_beats.txt", lambda lines: drop_message(lines, 2, 10, False))
    assert run(directory)


def test_early_release_fails_hold_rules(golden_hold, tmp_path):
    directory = str(tmp_path / "case")
    shutil.copytree(golden_hold, directory)
    edit(directory, "out_beats.txt", lambda lines: drop_message(lines, 2, 10, True))
    problems = run(directory)
    assert any("released with the gap flag" in p for p in problems), problems


def test_needed_unit_missing_fails(golden, tmp_path):
    directory = copy(golden, tmp_path)
    path = os.path.join(directory, "case.json")
    case = json.load(open(path))
    case["requires"] = ["hold"]
    json.dump(case, open(path, "w"))
    with pytest.raises(check.CheckError):
        run(directory)


@pytest.fixture(scope="module")
def golden_release(tmp_path_factory):
    # Packet 3 is lost on A only and B's late copy fills its range from hold. Packet 7 is
    # lost on both lines, so its range is released with the gap flag.
    directory = str(tmp_path_factory.mktemp("golden_release"))
    lines = {"a": {"channels": [2, 3], "drop": [3, 7]},
             "b": {"channels": [2, 3], "skew": 700, "drop": [7]}}
    gen.write_outputs(gen.Generator(dict(BASE, name="golden_release", lines=lines)),
                      directory)
    path = os.path.join(directory, "case.json")
    case = json.load(open(path))
    case["features"] = ["hold"]
    json.dump(case, open(path, "w"))
    synth.synthesize(directory, hold=True)
    return directory


def test_hold_release_passes(golden_release):
    assert run(golden_release) == []
    items = open(os.path.join(golden_release, "out_beats.txt")).read().splitlines()
    assert any(line.split()[1] == "5" for line in items)


def test_early_hold_release_fails(golden_release, tmp_path):
    directory = str(tmp_path / "case")
    shutil.copytree(golden_release, directory)
    path = os.path.join(directory, "case.json")
    case = json.load(open(path))
    case["settings"]["SKEW_WINDOW"] = 0x8000
    json.dump(case, open(path, "w"))
    problems = run(directory)
    assert any("before its range" in p for p in problems), problems


def hold_case(tmp_path, monkeypatch, name, **options):
    monkeypatch.setenv("HFH_FEATURES", "hold")
    here = os.path.dirname(os.path.abspath(__file__))
    case = yaml.safe_load(open(os.path.join(here, "..", "tests", "cases", name + ".yaml")))
    directory = str(tmp_path / name)
    gen.write_outputs(gen.Generator(dict(case, name=name)), directory)
    synth.synthesize(directory, hold=True, **options)
    return directory


@pytest.mark.parametrize("name", ["race_release", "latency_hold_return", "range_timeout",
                                  "five_ranges", "shadow_bad_winner", "shadow_good_early",
                                  "tentative_fail", "pending_hold", "late_bad_fcs",
                                  "wrap_session_gap", "corrupt_hold", "ce1_session_cancel",
                                  "review_corrupt_session", "session_third_wait"])
def test_hold_case_passes_on_idealized_device(tmp_path, monkeypatch, name):
    # The hold cases without resets must accept a block that follows the hold rules.
    assert run(hold_case(tmp_path, monkeypatch, name)) == []


def test_promoted_shadow_missing_fails(tmp_path, monkeypatch):
    directory = hold_case(tmp_path, monkeypatch, "shadow_bad_winner")
    edit(directory, "out_beats.txt", lambda lines: [l for l in lines if l.split()[1] != "5"])
    problems = run(directory)
    assert any("never delivered" in p or "without a gap flag" in p for p in problems), problems


def test_third_session_delivered_fails(tmp_path, monkeypatch):
    directory = hold_case(tmp_path, monkeypatch, "session_third_wait", third_session_drop=False)
    problems = run(directory)
    assert any("third session" in p for p in problems), problems


def test_copy_before_timers_released_fails(golden_release, tmp_path):
    # With a short skew window B's copy comes after the range is declared, but long before
    # its timers could release it, so releasing it with the gap flag fails.
    directory = str(tmp_path / "case")
    shutil.copytree(golden_release, directory)
    path = os.path.join(directory, "case.json")
    case = json.load(open(path))
    case["settings"]["SKEW_WINDOW"] = 0x10
    json.dump(case, open(path, "w"))
    assert run(directory) == []

    def release_held(lines):
        starts = message_lines(lines, 2)
        number = next(n for n, i in enumerate(starts) if lines[i].split()[1] == "5")
        return drop_message(lines, 2, number, True)

    edit(directory, "out_beats.txt", release_held)
    problems = run(directory)
    assert any("before the range's timers could release it" in p for p in problems), problems


class _Frame:
    def __init__(self, line, index, first, last):
        self.line, self.key, self.channel, self.seq = line, (line, index), 1, 5
        self.first_cycle = first
        self.beat_cycles = [first, last]


def test_frame_across_dp_reset_clear_fails():
    resets = [{"kind": "dp", "start": 1000, "clear": 1050, "end": 1066}]
    frames = {f.key: f for f in (_Frame(0, 0, 900, 1049), _Frame(1, 0, 1010, 1200))}
    assert check.dp_reset_frames(frames, resets) == []
    frames[(0, 1)] = _Frame(0, 1, 960, 1100)
    problems = check.dp_reset_frames(frames, resets)
    assert len(problems) == 1 and "still arriving" in problems[0], problems


class _Copy:
    def __init__(self, line, bad_check=False):
        self.line, self.bad_check = line, bad_check


class _Item:
    def __init__(self, recovered):
        self.recovered = recovered


def test_same_cycle_copies_bound_by_recovered_flag():
    import hold
    radio, recovery = _Copy(2), _Copy(3)
    flagged = sorted([radio, recovery], key=lambda pkt: hold.copy_order(pkt, _Item(1)))
    plain = sorted([recovery, radio], key=lambda pkt: hold.copy_order(pkt, _Item(0)))
    assert flagged[0] is recovery and plain[0] is radio
    failed = sorted([_Copy(3, bad_check=True), radio],
                    key=lambda pkt: hold.copy_order(pkt, _Item(1)))
    assert failed[0] is radio


class _Profile:
    modulus = 2**64


class _Decided:
    def __init__(self, line, index, decision):
        self.line, self.key, self.channel, self.seq = line, (line, index), 3, 5
        self.state, self.drop, self.profile = "parsed", None, _Profile()
        self.beat_cycles, self.decision_beat = [decision - 4, decision], 1


def test_shadow_store_results(tmp_path):
    import probe
    kept, lost = _Decided(1, 0, 100), _Decided(2, 0, 200)
    with open(tmp_path / "arb_probe.txt", "w") as handle:
        handle.write("102 D 1 3 3 5 0 17\n204 D 2 3 3 5 0 18\n")
    with open(tmp_path / "store_probe.txt", "w") as handle:
        handle.write("110 S 17 1\n212 S 18 0\n")
    results = probe.shadow_store_results(str(tmp_path), {p.key: p for p in (kept, lost)})
    assert results == {kept.key: True, lost.key: False}
    (tmp_path / "store_probe.txt").unlink()
    assert probe.shadow_store_results(str(tmp_path), {kept.key: kept}) == {}


class _Line:
    """A decided frame of the probe tests: line, channel, sequence, count, its header beat
    and its last beat."""

    def __init__(self, line, index, channel, seq, header, last, bad=False, count=2):
        self.line, self.key, self.channel, self.seq = line, (line, index), channel, seq
        self.count, self.end, self.bad_check = count, seq + count, bad
        self.state, self.drop, self.kind, self.session = "parsed", None, "data", b"S"
        self.profile = _Profile()
        self.beat_cycles, self.decision_beat = [header - 8, header, last], 1


class _Out:
    def __init__(self, channel, seq, end, cycle, tid=0, cancel=True):
        self.channel, self.seq, self.end, self.tid, self.cancel = channel, seq, end, tid, cancel
        self.first_cycle = self.last_cycle = cycle


def _probe_rows(tmp_path, arb, store=""):
    import probe
    with open(tmp_path / "arb_probe.txt", "w") as handle:
        handle.write(arb)
    with open(tmp_path / "store_probe.txt", "w") as handle:
        handle.write(store)
    return (probe.read_probe(str(tmp_path / "arb_probe.txt")),
            probe.read_probe(str(tmp_path / "store_probe.txt")))


def test_held_first_copy_and_higher_offer(tmp_path):
    import probe
    winner = _Line(0, 0, 3, 5, 110, 300, bad=True)
    copy = _Line(1, 0, 3, 5, 305, 700)
    higher = _Line(0, 1, 3, 7, 360, 690)
    packets = {p.key: p for p in (winner, copy, higher)}
    rows, _ = _probe_rows(tmp_path, "112 D 0 3 1 5 0 10\n307 D 1 3 2 5 0 11\n"
                                    "362 D 0 3 2 7 0 12\n695 C 3 0 0 7\n")
    cover = {}

    def hit(name, amount=1):
        cover[name] = cover.get(name, 0) + amount

    probe.held_first_cover(rows, packets, [_Out(3, 5, 7, 330)], [], hit, [], 16)
    assert cover == {"first_copy_held": 1, "promote_held_higher_offered": 1,
                     "promote_held_higher_near_check": 1}
    # A copy decided while the failed packet's check was open is its shadow, not held.
    early = _Line(2, 0, 3, 5, 200, 260)
    packets[early.key] = early
    cover.clear()
    probe.held_first_cover(rows, packets, [_Out(3, 5, 7, 330)], [], hit, [], 16)
    assert cover == {}


def test_two_untracked_shadows(tmp_path):
    import probe
    failed = _Line(0, 0, 3, 5, 100, 520, bad=True)
    partner = _Line(1, 0, 4, 9, 130, 550)
    partner_r = _Line(2, 0, 4, 9, 160, 170)
    partner_rec = _Line(3, 0, 4, 9, 450, 465)
    copy_r = _Line(2, 1, 3, 5, 493, 516)
    copy_rec = _Line(3, 1, 3, 5, 493, 518)
    packets = {p.key: p for p in (failed, partner, partner_r, partner_rec, copy_r, copy_rec)}
    arb = ("102 D 0 3 1 5 0 10\n132 D 1 4 1 9 0 11\n162 D 2 4 3 9 0 12\n"
           "452 D 3 4 3 9 0 13\n495 D 2 3 3 5 0 14\n495 D 3 3 3 5 0 15\n")
    cover = {}

    def hit(name, amount=1):
        cover[name] = cover.get(name, 0) + amount

    rows, store = _probe_rows(tmp_path, arb, "168 S 12 1\n468 S 13 1\n519 S 14 1\n"
                                             "523 S 15 0\n")
    probe.untracked_shadows_cover(rows, store, packets, [], hit, [])
    assert cover == {"promote_two_untracked": 1, "promote_untracked_kept_and_lost": 1,
                     "promote_untracked_lost_after_check": 1}
    # A loss written before the failed packet's last beat is reported before its check.
    cover.clear()
    rows, store = _probe_rows(tmp_path, arb, "168 S 12 1\n468 S 13 1\n519 S 14 1\n"
                                             "519 S 15 0\n")
    probe.untracked_shadows_cover(rows, store, packets, [], hit, [])
    assert cover == {"promote_two_untracked": 1, "promote_untracked_kept_and_lost": 1}
    # With the partner's recovery-line shadow gone, that line's entry tracks the copy.
    del packets[partner_rec.key]
    cover.clear()
    probe.untracked_shadows_cover(rows, store, packets, [], hit, [])
    assert cover == {}
