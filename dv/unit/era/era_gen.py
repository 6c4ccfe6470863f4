#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import jobs  # noqa: E402
import rs  # noqa: E402

SLOTS = 4


class Stimulus:
    def __init__(self, seed):
        self.rnd = jobs.rng(seed)
        self.events = []
        self.jobs = []
        self.taken = set()
        self.clears = []
        self.settings = {"kes_pct": 100, "max_cycles": 100000}

    def event(self, cycle, text):
        self.events.append((cycle, len(self.events), text))

    def job(self, cycle, slot, n, k, b, slow, erase):
        # One job port: jobs due in one cycle go in consecutive cycles.
        while cycle in self.taken:
            cycle += 1
        self.taken.add(cycle)
        erase = sorted(erase)
        record = jobs.job_record(slot * 3, len(self.jobs) & 0xFF, n, k, b, slow, erase, [], [], [])
        self.event(cycle, "JOB %d %x" % (slot, record))
        entry = {"cycle": cycle, "slot": slot, "n": n, "k": k, "b": b, "slow": slow,
                 "erase": erase, "locator": rs.erasure_locator(n, erase)}
        if not slow:
            weights = rs.fast_weights(n, erase, b, n - k)
            entry["weights"] = {str(p): weights[p] for p in erase if p < k}
        self.jobs.append(entry)

    def random_job(self, cycle, slot, slow=None, e=None, n=None, k=None):
        n = n or self.rnd.randint(2, 64)
        k = k or self.rnd.randint(max(1, n - 16), n - 1)
        slow = self.rnd.random() < 0.5 if slow is None else slow
        e = self.rnd.randint(0, n - k) if e is None else e
        b = self.rnd.randrange(256)
        self.job(cycle, slot, n, k, b, slow, self.rnd.sample(range(n), e))

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        with open(out / "events.txt", "w") as handle:
            for cycle, _, text in sorted(self.events):
                handle.write("%d %s\n" % (cycle, text))
        plus = " ".join("+%s=%d" % item for item in self.settings.items())
        live = [j for j in self.jobs if not self.clears or j["cycle"] > max(self.clears)]
        (out / "plusargs.txt").write_text(plus + " +jobs=%d\n" % len(live))
        (out / "expect.json").write_text(json.dumps({"jobs": self.jobs, "clears": self.clears,
                                                     "settings": self.settings}))


# TESTS
# Jobs of one slot are spaced so that the previous job of the slot has left hfh_era.

def t_era_fast_each_e(stim):
    cycle = 10
    for e in range(17):
        n = 64 if e else 40
        k = n - 16
        erase = sorted(stim.rnd.sample(range(n), e))
        stim.job(cycle, e % SLOTS, n, k, stim.rnd.randrange(256), False, erase)
        cycle += 80


def t_era_fast_edges(stim):
    # Only parity erased, every data position erased, n = 2, b at 0 and 255, e at the top.
    stim.job(10, 0, 20, 16, 0, False, [16, 17, 18, 19])
    stim.job(90, 1, 17, 1, 255, False, list(range(17))[:16])
    stim.job(170, 2, 2, 1, 1, False, [0])
    stim.job(250, 3, 64, 48, 0, False, list(range(48, 64)))
    stim.job(330, 0, 64, 48, 255, False, list(range(16)))
    stim.job(410, 1, 64, 63, 7, False, [62])
    stim.job(490, 2, 64, 48, 128, False, [0, 63] + list(range(20, 34)))


def t_era_slow(stim):
    stim.settings["kes_pct"] = 30
    cycle = 10
    for index, e in enumerate(list(range(17)) + [3, 16, 0]):
        n = stim.rnd.randint(max(e + 1, 17), 64)
        stim.job(cycle, index % SLOTS, n, n - 16, stim.rnd.randrange(256), True,
                 stim.rnd.sample(range(n), e))
        cycle += 60


def t_era_mixed(stim):
    # Fast and slow jobs of four slots meet, with hfh_kes taking the locator late.
    stim.settings["kes_pct"] = 5
    cycle = 10
    for round_index in range(6):
        for slot in range(SLOTS):
            stim.random_job(cycle + stim.rnd.randint(0, 3), slot,
                            slow=(slot + round_index) % 3 == 0)
        cycle += 400


def t_era_back_to_back(stim):
    for round_index in range(4):
        cycle = 10 + 300 * round_index
        for slot in range(SLOTS):
            stim.random_job(cycle, slot, slow=round_index == 3 and slot == 0, e=16 - slot,
                            n=64, k=48)


def t_era_clear(stim):
    # A clear while a fast job is in the weight pipeline and a slow locator waits for
    # hfh_kes. Nothing of either job may come out after it.
    stim.settings["kes_pct"] = 2
    stim.job(10, 0, 64, 48, 3, True, list(range(5, 21)))
    stim.job(40, 1, 64, 48, 9, False, list(range(0, 16)))
    stim.job(41, 2, 30, 20, 1, False, [1, 2, 3])
    stim.clears.append(52)
    stim.event(52, "CLEAR")
    stim.job(60, 0, 64, 48, 3, False, list(range(5, 21)))
    stim.job(61, 1, 64, 48, 9, True, list(range(0, 16)))
    stim.job(62, 2, 30, 20, 1, False, [1, 2, 3])


def t_era_random(stim):
    stim.settings["kes_pct"] = 60
    free = [0] * SLOTS
    cycle = 10
    for _ in range(60):
        slot = stim.rnd.randrange(SLOTS)
        cycle = max(cycle + stim.rnd.randint(0, 40), free[slot])
        stim.random_job(cycle, slot)
        free[slot] = cycle + 200


TESTS = {name[2:]: fn for name, fn in globals().items() if name.startswith("t_era_")}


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
    stim.write(pathlib.Path(args.out))
    print("%s: %d jobs" % (args.test, len(stim.jobs)))


if __name__ == "__main__":
    main()
