#!/usr/bin/env python3
import argparse
import json
import os
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import block  # noqa: E402
import jobs  # noqa: E402
import profiles  # noqa: E402
import radio  # noqa: E402
import rs  # noqa: E402

SLOTS = 4
SYN_BANKS = 2 * SLOTS
ERA_DELAY = 37        # job to first weights, the era share of the block budget
KES_DELAY = 300


class Stimulus:
    def __init__(self, seed):
        self.rnd = jobs.rng(seed)
        self.events = []
        self.syn = [[0] * block.SLOT_WORDS for _ in range(SYN_BANKS)]
        self.sus = [[0] * block.SUSPECT_WORDS for _ in range(SLOTS * 16)]
        self.jobs = []
        self.port_cycles = {}
        self.settings = {"hdr_pct": 100, "beat_pct": 100, "sus_pct": 100, "sus_lat": 3,
                         "max_cycles": 200000}

    def event(self, cycle, kind, *fields):
        self.events.append((cycle, len(self.events), kind, fields))

    # JOBS
    def fast_job(self, slot, case, cycle, rebuild=None, extra_weights=(), stored=None,
                 weight_gap=0, era_delay=ERA_DELAY, bank=None):
        erase = case.not_in()
        suspects = case.suspects()
        if rebuild is None:
            rebuild = [p for p in erase if p < case.k]
        out, weights, per_column = block.fast_path(case.entered, case.states, case.n, case.k,
                                                   case.b)
        self._syndromes(slot, bank, cycle, block.slot_words(per_column))
        self._suspect_rows(slot, case, suspects, stored)
        record = jobs.job_record(case.channel, case.number, case.n, case.k, case.b, False,
                                 erase, suspects, rebuild, suspects)
        self.event(cycle, "JOB", slot, "%x" % record)
        # era_fix_wgt and era_fix_done carry one transfer per cycle across all slots.
        at = cycle + era_delay
        first = None
        send = sorted(set(rebuild) | set(extra_weights))
        for p in send:
            at = self._free_cycle("WGT", at)
            first = at if first is None else first
            word = sum(w << (8 * i) for i, w in enumerate(weights[p]))
            self.event(at, "WGT", slot, p, "%x" % word)
            at += 1 + weight_gap
        self.event(self._free_cycle("WDONE", at), "WDONE", slot)
        rows = self._expected_rows(case, rebuild, out.rows, stored, suspects, weights,
                                   per_column)
        self._record(slot, case, False, rebuild, rows, [], first, cycle)

    def _syndromes(self, slot, bank, cycle, words):
        # A second job on a slot reads its syndromes from a bank of its own.
        if bank is None:
            self.syn[slot] = words
        else:
            self.syn[bank] = words
            self.event(cycle, "SYNBANK", slot, bank)

    def wait_done(self, cycle, slot, count):
        """Hold every later event until the slot has finished count jobs."""
        self.event(cycle, "WAITDONE", slot, count)

    def _free_cycle(self, port, cycle):
        taken = self.port_cycles.setdefault(port, set())
        while cycle in taken:
            cycle += 1
        taken.add(cycle)
        return cycle

    def slow_job(self, slot, case, cycle, fail_columns=None):
        lost = case.lost()
        suspects = case.suspects()
        rebuild = [p for p in case.not_in() if p < case.k]
        out, per_column = block.slow_path(case.entered, case.states, case.n, case.k, case.b)
        failed = list(out.failed_columns) if fail_columns is None else sorted(fail_columns)
        # A failed column is written as 16 zero bytes, so a lost position rebuilds as 0 there
        # and a suspect keeps its stored byte.
        columns = []
        for index in range(block.COLUMNS):
            if index in failed or out.column_bytes[index] is None:
                columns.append([0] * rs.SYNDROMES)
            else:
                columns.append(out.column_bytes[index])
        self.syn[slot] = block.slot_words(columns)
        self._suspect_rows(slot, case, suspects, None)
        record = jobs.job_record(case.channel, case.number, case.n, case.k, case.b, True,
                                 lost, suspects, rebuild, suspects)
        self.event(cycle, "JOB", slot, "%x" % record)
        done = cycle + KES_DELAY
        for index, column in enumerate(failed):
            self.event(self._free_cycle("KFAIL", done - len(failed) + index), "KFAIL", slot, column)
        self.event(self._free_cycle("KDONE", done), "KDONE", slot)
        rows = {}
        for p in rebuild:
            row = bytearray(out.rows[p])
            for index in failed:
                row[index] = 0 if case.states[p] == block.EMPTY else case.entered[p][index]
            rows[p] = bytes(row)
        self._record(slot, case, True, rebuild, rows, failed, None, cycle, out.unchecked)

    def _suspect_rows(self, slot, case, suspects, stored):
        for index, p in enumerate(suspects):
            row = case.entered[p] if stored is None or p not in stored else stored[p]
            self.sus[slot * 16 + index] = jobs.suspect_words(row)

    def _expected_rows(self, case, rebuild, rows, stored, suspects, weights, per_column):
        if not stored:
            return {p: rows[p] for p in rebuild}
        out = {}
        for p in rebuild:
            if p in stored:
                row = bytearray(block.COLUMNS)
                for index in range(block.COLUMNS):
                    row[index] = rs.apply_weights(weights[p], per_column[index]) ^ stored[p][index]
                out[p] = bytes(row)
            else:
                out[p] = rows[p]
        return out

    def _record(self, slot, case, slow, rebuild, rows, failed, first_weight, cycle,
                unchecked=()):
        profile = profiles.RESET_PROFILE
        outcomes = {}
        for p in rebuild:
            row = rows[p]
            length = int.from_bytes(row[1472:1474], "big")
            payload = block.payload_check(row)
            if p in unchecked:
                outcomes[p] = {"outcome": "unchecked"}
            elif any(c < length or c >= block.PAYLOAD_COLUMNS for c in failed):
                outcomes[p] = {"outcome": "decode_fail"}
            elif length < 1 or payload is None:
                outcomes[p] = {"outcome": "crc_fail"}
            else:
                fields = jobs.header_fields(profile, payload)
                outcomes[p] = {"outcome": "release", "payload": payload.hex(), **fields}
        self.jobs.append({
            "slot": slot, "channel": case.channel, "slow": slow, "rebuild": rebuild,
            "rows": {str(p): rows[p].hex() for p in rebuild}, "failed": failed,
            "outcomes": {str(p): o for p, o in outcomes.items()},
            "first_weight": first_weight, "job_cycle": cycle,
            "first_suspect": bool(rebuild) and rebuild[0] in case.suspects(),
        })

    # OUTPUT
    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        with open(out / "events.txt", "w") as handle:
            for cycle, _, kind, fields in sorted(self.events):
                handle.write(" ".join([str(cycle), kind] + [str(f) for f in fields]) + "\n")
        with open(out / "syn.hex", "w") as handle:
            for bank in range(SYN_BANKS):
                for word in self.syn[bank]:
                    handle.write("%0256x\n" % word)
        with open(out / "sus.hex", "w") as handle:
            for row in self.sus:
                for word in row:
                    handle.write("%064x\n" % word)
        with open(out / "prof.hex", "w") as handle:
            for _ in range(8):
                handle.write("%017x\n" % jobs.pack_profile(profiles.RESET_PROFILE))
        plus = " ".join("+%s=%d" % item for item in self.settings.items())
        plus += " +jobs=%d" % len([job for job in self.jobs if job.get("cleared") is None])
        (out / "plusargs.txt").write_text(plus + "\n")
        with open(out / "expect.json", "w") as handle:
            json.dump({"jobs": self.jobs, "settings": self.settings}, handle)


# TESTS

def t_fix_fast(stim):
    case = jobs.BlockCase(stim.rnd, 14, 10, 3, channel=5)
    case.lose([2, 11])
    case.suspect([0, 7], stim.rnd, errors_per_row=40)
    stim.fast_job(0, case, 20)


def t_fix_fast_four(stim):
    stim.settings.update(hdr_pct=60, beat_pct=70, sus_pct=50)
    shapes = [(64, 48, 0), (20, 16, 1), (9, 5, 120), (33, 30, 254)]
    for slot, (n, k, b) in enumerate(shapes):
        case = jobs.BlockCase(stim.rnd, n, k, b, channel=10 + slot, number=slot,
                              first_seq=100000 * (slot + 1))
        erase = stim.rnd.sample(range(n), n - k)
        data = [p for p in erase if p < k]
        suspects = data[: len(data) // 2]
        case.lose([p for p in erase if p not in suspects])
        case.suspect(suspects, stim.rnd, errors_per_row=5)
        stim.fast_job(slot, case, 30 + 400 * slot)


def t_fix_crc_fail(stim):
    case = jobs.BlockCase(stim.rnd, 12, 8, 7, channel=3, sizes=[300, 1472, 60, 500, 80, 90, 100, 24])
    case.lose([1, 9])
    case.suspect([3, 5], stim.rnd, errors_per_row=3)
    # The stored copies of 3 and 5 differ from what entered the syndromes, so their rebuilds
    # fail: 3 in a payload byte (CRC-32), 5 in the length (over 1,472).
    stored = {3: bytearray(case.entered[3]), 5: bytearray(case.entered[5])}
    stored[3][17] ^= 0x40
    stored[5][1472] ^= 0x80
    stim.fast_job(1, case, 20, stored={p: bytes(r) for p, r in stored.items()})


def t_fix_slow(stim):
    case = jobs.BlockCase(stim.rnd, 24, 12, 9, channel=40,
                          sizes=[1472, 200, 1472, 700, 24, 60, 1472, 300, 900, 1000, 1200, 50])
    case.lose([1, 4, 13])
    case.suspect([2, 6, 8], stim.rnd, errors_per_row=300)
    stim.slow_job(2, case, 20)


def t_fix_slow_fail(stim):
    case = jobs.BlockCase(stim.rnd, 20, 8, 0, channel=41,
                          sizes=[1472, 100, 1472, 400, 24, 60, 1472, 30])
    case.lose([0, 3, 12])
    case.suspect([1, 5, 7], stim.rnd, errors_per_row=0)
    # Columns that hfh_kes reports failed: inside 0's payload, in 3's padding only (3 is
    # released), and none in the trailer.
    stim.slow_job(3, case, 20, fail_columns=[700, 1300])


def t_fix_slow_zero(stim):
    # Slot 1: k = 10, n = 12, data 4 and parity 11 lost, so no syndrome is left after the
    # erasures. Suspect 6 has two changed bytes in its first message body and the trailer its
    # receiver computed from them. Slot 2: the same shape with only data 4 lost and clean
    # suspects 6 and 11, so one syndrome is left and checks them.
    sizes = [300] * 10
    first = jobs.BlockCase(stim.rnd, 12, 10, 77, channel=44, number=3, first_seq=4000,
                           sizes=sizes)
    first.lose([4, 11])
    changed = bytearray(first.payloads[6])
    body = profiles.RESET_PROFILE.first_message + 2
    changed[body + 5] ^= 0x24
    changed[body + 17] ^= 0x01
    first.states[6] = block.SUSPECT
    first.entered[6] = radio.column_bytes(bytes(changed))
    stim.slow_job(1, first, 20)
    second = jobs.BlockCase(stim.rnd, 12, 10, 77, channel=45, number=4, first_seq=8000,
                            sizes=sizes)
    second.lose([4])
    second.suspect([6, 11], stim.rnd)
    stim.slow_job(2, second, 40)


def t_fix_preempt(stim):
    stim.settings.update(hdr_pct=80, beat_pct=90)
    starts = [20, 700, 703, 1500]
    for slot, start in enumerate(starts):
        case = jobs.BlockCase(stim.rnd, 16, 12, slot * 3, channel=20 + slot, number=slot,
                              first_seq=5000 * (slot + 1))
        case.lose([0, 1, 2, 3] if slot != 2 else [4, 6, 13])
        if slot == 2:
            case.suspect([9], stim.rnd, errors_per_row=10)
        stim.fast_job(slot, case, start)


def t_fix_skip(stim):
    case = jobs.BlockCase(stim.rnd, 12, 8, 2, channel=7)
    case.lose([0, 2, 4, 6])
    stim.fast_job(0, case, 20)
    # Position 2 passes on a line before hfh_fix starts it; 6 passes while 0 is rebuilt.
    stim.event(40, "SKIP", 0, 2, 1)
    stim.event(150, "SKIP", 0, 6, 1)
    job = stim.jobs[-1]
    job["outcomes"]["2"] = {"outcome": "skip"}
    job["outcomes"]["6"] = {"outcome": "skip"}


def t_fix_extra_weights(stim):
    case = jobs.BlockCase(stim.rnd, 10, 6, 5, channel=8)
    case.lose([1, 3, 4, 5])
    # Position 4 was still adding at the freeze: hfh_era sends its weights, but the job
    # does not ask for it.
    stim.fast_job(0, case, 20, rebuild=[1, 3, 5], extra_weights=[4])


def t_fix_chan_clear(stim):
    # Channel 9's reset completes while its first packet is being released and its second
    # is being rebuilt. The first finishes, the rest are dropped without a failure report.
    case = jobs.BlockCase(stim.rnd, 10, 6, 4, channel=9, sizes=[1472, 1472, 1472, 60, 60, 60])
    case.lose([0, 1, 2, 6])
    stim.fast_job(0, case, 20)
    stim.event(300, "CHCLEAR", 9)
    job = stim.jobs[-1]
    job["outcomes"]["1"] = {"outcome": "abandon"}
    job["outcomes"]["2"] = {"outcome": "abandon"}


def t_fix_clear(stim):
    # A datapath clear while slot 2's first packet is being rebuilt: nothing of that job
    # comes out after it, and a job that arrives after the clear is rebuilt in full.
    first = jobs.BlockCase(stim.rnd, 12, 8, 6, channel=30)
    first.lose([0, 1, 2, 3])
    stim.fast_job(2, first, 20)
    stim.event(150, "CLEAR")
    job = stim.jobs[-1]
    job["cleared"] = 150
    for p in job["outcomes"]:
        job["outcomes"][p] = {"outcome": "abandon"}
    second = jobs.BlockCase(stim.rnd, 12, 8, 6, channel=31, first_seq=90000)
    second.lose([1, 4])
    second.suspect([6], stim.rnd, errors_per_row=9)
    stim.fast_job(1, second, 200)


def t_fix_slot_reuse(stim):
    # Slot 1 takes a second block once its first is done. The first left weights behind at
    # every position the second rebuilds: used ones (0, 2), one for a position still adding
    # (4) and one of a position skipped before it started (5). The second block's weights come
    # late and one at a time, so no position may start before its own weights.
    first = jobs.BlockCase(stim.rnd, 14, 8, 3, channel=12, number=40, first_seq=3000,
                           sizes=[200] * 8)
    first.lose([0, 2, 4, 5, 9])
    stim.fast_job(1, first, 20, rebuild=[0, 2, 5], extra_weights=[4])
    stim.event(61, "SKIP", 1, 5, 1)
    stim.jobs[-1]["outcomes"]["5"] = {"outcome": "skip"}
    stim.wait_done(100, 1, 1)
    stim.event(101, "SKIP", 1, 5, 0)
    second = jobs.BlockCase(stim.rnd, 14, 8, 3, channel=13, number=41, first_seq=6000,
                            sizes=[300] * 8)
    second.lose([0, 2, 4, 5, 10])
    stim.fast_job(1, second, 102, era_delay=150, weight_gap=40, bank=5)


def t_fix_slot_reuse_abandon(stim):
    # Channel 14's reset abandons slot 2 while its first packet is being released and its
    # second is being rebuilt. The slot takes channel 15's block as soon as it is done, while
    # the abandoned packet may still be leaving.
    stim.settings.update(beat_pct=30)
    first = jobs.BlockCase(stim.rnd, 10, 6, 4, channel=14, number=7, first_seq=800,
                           sizes=[1472, 1472, 1472, 60, 60, 60])
    first.lose([0, 1, 2, 6])
    stim.fast_job(2, first, 20)
    stim.event(300, "CHCLEAR", 14)
    job = stim.jobs[-1]
    job["outcomes"]["1"] = {"outcome": "abandon"}
    job["outcomes"]["2"] = {"outcome": "abandon"}
    stim.wait_done(301, 2, 1)
    second = jobs.BlockCase(stim.rnd, 10, 6, 4, channel=15, number=8, first_seq=20000,
                            sizes=[400, 400, 400, 60, 60, 60])
    second.lose([0, 1, 2, 7])
    stim.fast_job(2, second, 302, bank=6)


def t_fix_slot_reuse_queued(stim):
    # As above, but the reset comes while the first packet is still leaving, the second is
    # rebuilt and waits in the release queue, and the third waits for a buffer. The second
    # must be dropped although the slot runs a new block by the time it reaches the head.
    stim.settings.update(beat_pct=20)
    first = jobs.BlockCase(stim.rnd, 10, 6, 4, channel=18, number=7, first_seq=800,
                           sizes=[1472, 1472, 1472, 60, 60, 60])
    first.lose([0, 1, 2, 6])
    stim.fast_job(0, first, 20)
    stim.event(520, "CHCLEAR", 18)
    job = stim.jobs[-1]
    job["outcomes"]["1"] = {"outcome": "abandon"}
    job["outcomes"]["2"] = {"outcome": "abandon"}
    stim.wait_done(521, 0, 1)
    second = jobs.BlockCase(stim.rnd, 10, 6, 4, channel=19, number=8, first_seq=20000,
                            sizes=[200, 200, 200, 60, 60, 60])
    second.lose([0, 1, 2, 7])
    stim.fast_job(0, second, 522, bank=4)


def t_fix_sus_preempt(stim):
    # The hold store answers suspect reads after 400 cycles. Slot 0 rebuilds a suspect
    # position when slot 1's block takes the datapath and gives it back within that time, so
    # the reads slot 0 had issued come back after it resumed and must not be taken as the
    # answers to its new reads.
    stim.settings.update(sus_lat=400)
    first = jobs.BlockCase(stim.rnd, 12, 8, 6, channel=21, number=1, first_seq=500,
                           sizes=[900] * 8)
    first.lose([4])
    first.suspect([1], stim.rnd, errors_per_row=30)
    stim.fast_job(0, first, 20)
    second = jobs.BlockCase(stim.rnd, 12, 8, 6, channel=22, number=2, first_seq=9000,
                            sizes=[300] * 8)
    second.lose([2])
    stim.fast_job(1, second, 500)
    third = jobs.BlockCase(stim.rnd, 12, 8, 6, channel=23, number=3, first_seq=19000,
                           sizes=[300] * 8)
    third.lose([5])
    stim.fast_job(2, third, 1400)


def t_fix_slot_reuse_slow(stim):
    # Slot 3 runs a slow-path block, then takes a fast-path block whose weights come late.
    first = jobs.BlockCase(stim.rnd, 16, 8, 5, channel=16, number=2, first_seq=100,
                           sizes=[300] * 8)
    first.lose([1, 3])
    first.suspect([5], stim.rnd, errors_per_row=40)
    stim.slow_job(3, first, 20)
    stim.wait_done(400, 3, 1)
    second = jobs.BlockCase(stim.rnd, 16, 8, 5, channel=17, number=3, first_seq=9000,
                            sizes=[300] * 8)
    second.lose([1, 3, 5, 9])
    stim.fast_job(3, second, 401, era_delay=120, weight_gap=60, bank=7)


def t_fix_random(stim):
    stim.settings.update(hdr_pct=70, beat_pct=60, sus_pct=40, sus_lat=5)
    cycle = 20
    for slot in range(4):
        n = stim.rnd.randint(5, 64)
        k = stim.rnd.randint(max(1, n - 16), n - 1)
        b = stim.rnd.randrange(256)
        case = jobs.BlockCase(stim.rnd, n, k, b, channel=stim.rnd.randrange(64), number=slot,
                              first_seq=7000 * (slot + 1))
        erase = stim.rnd.sample(range(n), n - k)
        data = [p for p in erase if p < k][:4]
        case.lose([p for p in erase if p not in data or stim.rnd.random() < 0.5])
        case.suspect([p for p in erase if case.states[p] == block.IN], stim.rnd, 20)
        if [p for p in erase if p < k]:
            stim.fast_job(slot, case, cycle)
        cycle += stim.rnd.randint(100, 900)


TESTS = {name[2:]: fn for name, fn in globals().items() if name.startswith("t_fix_")}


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
    print("%s: %d jobs, %d events" % (args.test, len(stim.jobs), len(stim.events)))


if __name__ == "__main__":
    main()
