#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import block  # noqa: E402
import gf  # noqa: E402
import jobs  # noqa: E402
import radio  # noqa: E402
import rs  # noqa: E402

SLOTS = 4
SLOT_COLUMNS = block.SLOT_WORDS * block.WORD_COLUMNS


class Stimulus:
    def __init__(self, seed):
        self.rnd = jobs.rng(seed)
        self.events = []
        self.syn = [[0] * block.SLOT_WORDS for _ in range(SLOTS)]
        self.jobs = []
        self.settings = {"max_cycles": 200000}

    def event(self, cycle, text):
        self.events.append((cycle, len(self.events), text))

    def job(self, cycle, slot, n, k, b, lost, errors_per_column, past_bound=0.0, suspects=None):
        """A slow block whose column c has errors_per_column(c) errors outside the lost set.

        With past_bound, that share of the columns gets t + 1 to t + 3 errors instead. With
        suspects, errors fall only on those positions.
        """
        nsym = n - k
        lost = sorted(lost)
        e = len(lost)
        t = (nsym - e) // 2
        per_column = []
        expected = []
        failed = []
        errors_total = 0
        for index in range(SLOT_COLUMNS):
            if index >= block.COLUMNS:
                per_column.append([0] * rs.SYNDROMES)
                expected.append([0] * rs.SYNDROMES)
                continue
            data = bytearray(self.rnd.randrange(256) for _ in range(k))
            word = bytearray(radio.codec(nsym, b).encode(data))
            count = errors_per_column(index, t)
            if past_bound and self.rnd.random() < past_bound:
                count = t + self.rnd.randint(1, 3)
            count = min(count, len([p for p in (suspects or range(n)) if p not in lost]))
            others = [p for p in (suspects or range(n)) if p not in lost]
            for p in self.rnd.sample(others, count):
                word[p] ^= self.rnd.randint(1, 255)
            errors_total += count
            for p in lost:
                word[p] = 0
            syndromes = rs.syndromes(word, b, rs.SYNDROMES)
            per_column.append(syndromes)
            result = rs.decode_column(word, lost, b, nsym, syndromes)
            if result.ok:
                expected.append(rs.slow_column_bytes(result))
            else:
                expected.append([0] * rs.SYNDROMES)
                failed.append(index)
        self.syn[slot] = block.slot_words(_pad(per_column))
        locator = rs.erasure_locator(n, lost)
        packed = sum(c << (8 * (d - 1)) for d, c in enumerate(locator) if d >= 1)
        record = jobs.job_record(slot, len(self.jobs), n, k, b, True, lost, [], [], [])
        self.event(cycle, "JOB %d %d %d %d %d %x %x %x" % (slot, n, k, b, e, jobs.mask(lost), packed,
                                                          record))
        self.jobs.append({"cycle": cycle, "slot": slot, "n": n, "k": k, "b": b, "e": e, "t": t,
                          "expected": [bytes(c).hex() for c in expected], "failed": failed,
                          "errors": errors_total, "abandon": None, "cleared": None})

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        with open(out / "events.txt", "w") as handle:
            for cycle, _, text in sorted(self.events):
                handle.write("%d %s\n" % (cycle, text))
        with open(out / "syn.hex", "w") as handle:
            for slot in range(SLOTS):
                for word in self.syn[slot]:
                    handle.write("%0256x\n" % word)
        plus = " ".join("+%s=%d" % item for item in self.settings.items())
        live = [job for job in self.jobs if job.get("cleared") is None]
        (out / "plusargs.txt").write_text(plus + " +jobs=%d\n" % len(live))
        (out / "expect.json").write_text(json.dumps({"jobs": self.jobs}))


def _pad(per_column):
    return per_column[:block.COLUMNS]


def at_bound(index, t):
    return t


def lanes_differ(index, t):
    # Columns 2l and 2l + 1 of a word get different error counts, so the two columns of
    # one lane finish their solver in different iterations.
    return (index * 5 + (index // 8)) % (t + 1) if index % 2 else t


# TESTS
# One block per slot. A slot is written once per test, so jobs use different slots.

def t_kes_e0_t8(stim):
    stim.job(10, 0, 64, 48, 0, [], at_bound)


def t_kes_e14_t1(stim):
    stim.job(10, 1, 64, 48, 1, stim.rnd.sample(range(64), 14), at_bound)


def t_kes_e16(stim):
    stim.job(10, 2, 64, 48, 200, stim.rnd.sample(range(64), 16), at_bound)


def t_kes_slow_path(stim):
    # Largest e and error counts that still decode at n - k = 16, queued back to back.
    stim.job(10, 0, 64, 48, 0, [], at_bound)
    stim.job(11, 1, 64, 48, 1, stim.rnd.sample(range(64), 14), at_bound)
    stim.job(12, 2, 64, 48, 2, stim.rnd.sample(range(64), 15), at_bound)
    stim.job(13, 3, 64, 48, 3, stim.rnd.sample(range(64), 6), at_bound)


def t_kes_lanes(stim):
    stim.job(10, 3, 64, 48, 7, stim.rnd.sample(range(64), 4), lanes_differ)


def t_kes_odd(stim):
    # n - k - e odd, so the last syndrome is unused.
    stim.job(10, 0, 40, 27, 33, stim.rnd.sample(range(40), 4), at_bound)
    stim.job(20, 1, 21, 16, 254, [20], lambda index, t: index % (t + 1))


def t_kes_odd_fail(stim):
    # n - k - e odd with t + 1 errors in some columns. The code left after the erasures has
    # distance 2t + 2, so every such column must fail, also when 2t syndromes would pass it.
    # Slot 0 is a radio block with one lost packet and two suspects, one check symbol left.
    stim.job(10, 0, 12, 10, stim.rnd.randrange(256), [4], lambda index, t: int(index % 3 == 0),
             suspects=[6, 11])
    stim.job(11, 1, 64, 48, stim.rnd.randrange(256), stim.rnd.sample(range(64), 15),
             lambda index, t: index % 2)
    stim.job(12, 2, 20, 15, stim.rnd.randrange(256), stim.rnd.sample(range(20), 2),
             lambda index, t: index % (t + 2))
    stim.job(13, 3, 64, 48, stim.rnd.randrange(256), stim.rnd.sample(range(64), 1),
             lambda index, t: t + 1 if index % 5 < 2 else index % (t + 1))


def t_kes_odd_correct(stim):
    # n - k - e odd and at most t errors in every column, t = 0 included.
    stim.job(10, 0, 12, 10, stim.rnd.randrange(256), [4], at_bound)
    stim.job(11, 1, 3, 1, stim.rnd.randrange(256), [0], at_bound)
    stim.job(12, 2, 64, 48, stim.rnd.randrange(256), stim.rnd.sample(range(64), 1), at_bound)
    stim.job(13, 3, 33, 28, stim.rnd.randrange(256), [], lambda index, t: index % (t + 1))


def t_kes_past_bound(stim):
    stim.job(10, 2, 64, 48, 5, stim.rnd.sample(range(64), 6), at_bound, past_bound=0.3)
    stim.job(20, 3, 30, 20, 1, [], lambda index, t: index % (t + 1), past_bound=0.5)


def t_kes_small(stim):
    stim.job(10, 0, 2, 1, 0, [], at_bound)
    stim.job(20, 1, 2, 1, 255, [1], at_bound)
    stim.job(30, 2, 3, 1, 9, [], lambda index, t: index % 2)
    stim.job(40, 3, 17, 1, 128, [0, 16], lambda index, t: index % (t + 1), past_bound=0.2)


def t_kes_queue(stim):
    # Four blocks offered back to back, so jobs wait at the era_kes port.
    for slot in range(SLOTS):
        n = stim.rnd.randint(20, 64)
        k = n - stim.rnd.randint(1, 16)
        e = stim.rnd.randint(0, n - k)
        stim.job(10 + slot, slot, n, k, stim.rnd.randrange(256), stim.rnd.sample(range(n), e),
                 lambda index, t: (index * 7) % (t + 2), past_bound=0.05)


def t_kes_abandon(stim):
    stim.job(10, 0, 64, 48, 3, [1, 2], at_bound)
    stim.job(11, 1, 64, 50, 4, [3], at_bound)
    stim.job(12, 2, 40, 30, 5, [], at_bound)
    # Slot 0 is abandoned while it decodes, slot 2 before it reaches hfh_kes.
    stim.event(2000, "ABANDON 0")
    stim.event(2001, "ABANDON 2")
    stim.jobs[0]["abandon"] = 2000
    stim.jobs[2]["abandon"] = 2001


def t_kes_clear(stim):
    # A datapath clear in the middle of slot 0's block: it gets no done pulse and no write
    # after the clear, and the next block decodes in full.
    stim.job(10, 0, 64, 48, 9, [3, 30], at_bound)
    stim.event(3000, "CLEAR")
    stim.jobs[0]["cleared"] = 3000
    stim.job(3100, 1, 40, 30, 77, [1], lambda index, t: index % (t + 1))


def t_kes_random(stim):
    for slot in range(SLOTS):
        n = stim.rnd.randint(2, 64)
        k = stim.rnd.randint(max(1, n - 16), n - 1)
        e = stim.rnd.randint(0, n - k)
        stim.job(10 + 3 * slot, slot, n, k, stim.rnd.randrange(256),
                 stim.rnd.sample(range(n), e), lambda index, t: stim.rnd.randint(0, t),
                 past_bound=0.1)



def t_kes_era_slow_path(stim):
    # As kes_slow_path, but each job starts with hfh_era and hfh_kes idle, so a block's
    # figure holds no wait behind another block.
    stim.job(10, 0, 64, 48, 0, [], at_bound)
    stim.job(8010, 1, 64, 48, 1, stim.rnd.sample(range(64), 14), at_bound)
    stim.job(16010, 2, 64, 48, 2, stim.rnd.sample(range(64), 15), at_bound)
    stim.job(24010, 3, 64, 48, 3, stim.rnd.sample(range(64), 6), at_bound)


TESTS = {name[2:]: fn for name, fn in globals().items() if name.startswith("t_kes_")}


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
