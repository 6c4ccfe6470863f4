#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "syn"))
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import jobs  # noqa: E402
import profiles  # noqa: E402
import radio  # noqa: E402
from syn_gen import FIRST_MESSAGE, A, B, R, Stimulus  # noqa: E402


def write(stim, out):
    model = stim.write(out)
    with open(out / "prof.hex", "w") as handle:
        for _ in range(8):
            handle.write("%017x\n" % jobs.pack_profile(profiles.RESET_PROFILE))
    expected = json.loads((out / "expect.json").read_text())
    releases = []
    for job in model.jobs:
        case = stim.blocks[(job["channel"], job["block"])]
        for p in job["rebuild"]:
            releases.append({"channel": job["channel"], "position": p,
                             "payload": case.payloads[p].hex()})
        for entry in expected["jobs"]:
            if (entry["channel"], entry["block"]) == (job["channel"], job["block"]):
                entry["kth_last_beat"] = job.get("kth_last_beat")
                entry["freeze"] = job["cycle"]
    expected["releases"] = releases
    (out / "expect.json").write_text(json.dumps(expected))
    plus = (out / "plusargs.txt").read_text().strip()
    (out / "plusargs.txt").write_text(plus + " +releases=%d\n" % len(releases))
    return model


# TESTS

def t_fec_first_beat(stim):
    case = stim.new_block(12, 4, 20, 16, 2000, sizes=[1472] * 16)
    for p in range(case.n):
        if p not in (3, 8, 15):
            stim.send(R, case, p)


def t_fec_first_beat_four(stim):
    # Block W keeps hfh_fix busy with four packets. Blocks X, Y and Z of three other channels
    # complete their k-th positions within a few cycles of each other on A, B and R while W
    # is being rebuilt, so four blocks are in flight.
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


def t_fec_first_beat_worst(stim):
    # Three blocks with e = 16 and 14 or 15 erased data positions each complete their k-th
    # positions within a few cycles on A, B and R, so hfh_era works through three weight sets
    # back to back while a fourth block's packets keep hfh_fix busy.
    x = stim.new_block(51, 1, 32, 16, 1000, sizes=[100] * 16)
    y = stim.new_block(52, 1, 32, 16, 2000, sizes=[100] * 16)
    z = stim.new_block(53, 1, 32, 16, 3000, sizes=[84] * 16)
    w = stim.new_block(50, 1, 20, 16, 100, sizes=[200] * 16)
    stim.send(R, x, 0)
    stim.send(R, y, 0)
    for p in range(16, 30):
        stim.send(R, x, p)
        stim.send(R, y, p)
    for p in range(16, 31):
        stim.send(R, z, p)
    for p in range(w.n):
        if p not in (0, 5, 9, 13):
            stim.send(R, w, p)
    start = stim.now(R)
    stim.send(R, z, 0, at=start)
    frame = stim.now(R) - start
    stim.send(A, x, 1, at=start)
    stim.send(B, y, 1, at=start + max(0, frame - (stim.now(A) - start)))


def t_fec_slow_two_blocks(stim):
    # Blocks X and Y of two channels, n = 64 and k = 48 with 1,472-byte packets, each lose 14
    # data positions and get 3 suspects, so neither reaches k and both go to the slow path.
    # One suspect of each is corrupted in every column after the header, the one error
    # n - k - e = 2 allows. X closes at its BLOCK_TIMEOUT and Y, one frame younger, at its
    # FEC_SETTLE after R moves to Y's next block, and FEC_SETTLE is chosen so both close in
    # the same cycle. Y's next block gets one copy only and fails at its own timeout.
    timeout = 60000
    stim.settings.update(timeout=timeout)
    sizes = [radio.PAYLOAD_COLUMNS] * 48
    x = stim.new_block(60, 0, 64, 48, 1000, sizes=sizes)
    y = stim.new_block(61, 0, 64, 48, 400000, sizes=sizes)
    lost = range(2, 16)
    suspects = (20, 21, 22)
    full = radio.PAYLOAD_COLUMNS - FIRST_MESSAGE
    first = {}
    for p in range(x.n):
        if p in lost:
            continue
        for case in (x, y):
            bad = p in suspects
            copy = stim.send(R, case, p, bad=bad, corrupt=full if p == suspects[0] else 0)
            first.setdefault(case.number + case.channel, copy.header_cycle)
    follow = stim.new_block(61, 1, 12, 8, y.seqs[-1][0] + y.seqs[-1][1], sizes=[100] * 8)
    moved = stim.send(R, follow, 0).header_cycle
    stim.settings["settle"] = first[x.channel] + timeout - moved
    if not 0 < stim.settings["settle"] < 1 << 16:
        raise SystemExit("FEC_SETTLE %d out of range" % stim.settings["settle"])


TESTS = {name[2:]: fn for name, fn in globals().items() if name.startswith("t_fec_")}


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
    model = write(stim, pathlib.Path(args.out))
    for job in model.jobs:
        print("job channel %d block %d freeze %d kth last beat %s rebuild %s"
              % (job["channel"], job["block"], job["cycle"], job.get("kth_last_beat"), job["rebuild"]))


if __name__ == "__main__":
    main()
