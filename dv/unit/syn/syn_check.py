#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys
from collections import Counter, defaultdict

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import rs  # noqa: E402

WORDS = 185
COLUMNS = 1478
EVENTS = ["SLOT_SHORTAGE", "BLOCKS_COMPLETE", "BLOCKS_FAST", "BLOCKS_SLOW"]


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def positions(mask):
    return [p for p in range(64) if mask >> p & 1]


def _decode_check(job, words, error, name):
    n, k, b = job["n"], job["k"], job["b"]
    nsym = n - k
    truth = {int(p): bytes.fromhex(row) for p, row in job["truth"].items()}
    stored = {p: bytes.fromhex(job["rows"][str(p)]) for p in job["sus_pos"]}
    bad_columns = []
    for _, w, data in words:
        for j in range(8):
            column = 8 * w + j
            if column >= COLUMNS:
                continue
            syndromes = [field(data, 128 * j + 8 * i, 8) for i in range(16)]
            result = rs.decode_column(bytes(n), job["erase"], b, nsym, syndromes)
            if not result.ok or result.errors:
                bad_columns.append(column)
                continue
            values = dict(zip(sorted(job["erase"]), result.erasure_values))
            for p, row in truth.items():
                byte = values[p] ^ (stored[p][column] if p in stored else 0)
                if byte != row[column]:
                    bad_columns.append(column)
                    break
    if bad_columns:
        error(name + ": %d columns do not decode to the true rows from the words read back, "
              "first column %d" % (len(bad_columns), bad_columns[0]))


def _matches(data, want, partial, word, without=None):
    """True when data equals want plus some of the partial words of positions still adding."""
    options = [p for p in partial if p != without]
    for mask in range(1 << len(options)):
        value = want
        for index, p in enumerate(options):
            if mask >> index & 1:
                value ^= partial[p][word]
        if value == data:
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    run = pathlib.Path(args.dir)
    expect = json.loads((run / "expect.json").read_text())
    errors = []
    notes = []

    def error(text):
        if len(errors) < 40:
            errors.append(text)

    jobs = []
    reads = defaultdict(list)
    rows = defaultdict(list)
    fails = []
    events = Counter()
    busy = []
    ended = False
    for line in (run / "log.txt").read_text().splitlines():
        fields = line.split()
        cycle, kind = int(fields[0]), fields[1]
        if kind == "JOB":
            jobs.append((cycle, int(fields[2]), int(fields[3], 16)))
        elif kind == "RDW":
            reads[int(fields[2])].append((cycle, int(fields[3]), int(fields[4], 16)))
        elif kind == "SUS":
            rows[int(fields[2])].append((cycle, int(fields[3], 16), int(fields[4])))
        elif kind == "FAIL":
            fails.append(int(fields[2]))
        elif kind == "EVENT":
            value = int(fields[2], 16)
            for index, name in enumerate(EVENTS):
                events[name] += field(value, 3 * index, 3)
        elif kind == "END":
            ended = True
        elif kind == "TIMEOUT":
            error("simulation timed out: " + " ".join(fields[2:]))
        elif kind == "BUSY":
            busy.append((cycle, int(fields[2], 16)))
        elif kind in ("SKIP", "SUSFREE", "DONE"):
            pass
        else:
            error("unparsed log line: " + line)

    expected = {(job["channel"], job["block"]): job for job in expect["jobs"]}
    seen = set()
    read_index = defaultdict(int)
    row_index = defaultdict(int)
    for cycle, slot, record in jobs:
        channel, number = field(record, 0, 6), field(record, 6, 8)
        key = (channel, number)
        job = expected.get(key)
        name = "job of channel %d block %d (slot %d, cycle %d)" % (channel, number, slot, cycle)
        if job is None:
            error(name + " not expected")
            continue
        if key in seen:
            error(name + " sent twice")
        seen.add(key)
        got = {"n": field(record, 14, 7), "k": field(record, 21, 7), "b": field(record, 28, 8),
               "slow": bool(field(record, 36, 1)), "erase": positions(field(record, 37, 64)),
               "suspect": positions(field(record, 101, 64)),
               "rebuild": positions(field(record, 165, 64))}
        for item, value in got.items():
            if value != job[item]:
                error(name + ": %s %s, expected %s" % (item, value, job[item]))
        used = positions(field(record, 325, 16))
        if used != list(range(len(job["sus_pos"]))):
            error(name + ": suspect rows marked used %s, expected %s"
                  % (used, list(range(len(job["sus_pos"])))))
        for index, position in enumerate(job["sus_pos"]):
            row_position = field(record, 229 + 6 * index, 6)
            if row_position != position:
                error(name + ": suspect row %d holds position %d, expected %d"
                      % (index, row_position, position))

        # Syndromes: the block of reads that follows the job on its slot.
        words = reads[slot][read_index[slot]:read_index[slot] + WORDS]
        read_index[slot] += WORDS
        if [w for _, w, _ in words] != list(range(WORDS)):
            error(name + ": slot read back incompletely")
        else:
            partial = {int(p): [int(v, 16) for v in values]
                       for p, values in job.get("partial", {}).items()}
            bad = [w for _, w, data in words
                   if not _matches(data, int(job["words"][w], 16), partial, w)]
            for p, values in partial.items():
                added = [w for _, w, data in words
                         if data != int(job["words"][w], 16) and
                         _matches(data, int(job["words"][w], 16) ^ values[w], partial, w, p)]
                if added and added != list(range(len(added))):
                    error(name + ": position %d, still adding at the freeze, left words %s, not "
                          "a prefix" % (p, added[:8]))
                if added:
                    notes.append(name + ": position %d was still adding at the freeze and left "
                                 "%d words" % (p, len(added)))
            if bad:
                w = bad[0]
                got_word = words[w][2]
                want = int(job["words"][w], 16)
                column = next(j for j in range(8)
                              if field(got_word, 128 * j, 128) != field(want, 128 * j, 128))
                error(name + ": %d slot words differ from the reference syndromes, first word %d "
                      "column %d: %032x, expected %032x"
                      % (len(bad), w, 8 * w + column, field(got_word, 128 * (column), 128),
                         field(want, 128 * column, 128)))

        # Decode from the words read back: the spare syndromes must agree with the erasures
        # alone, and every rebuilt position must come out as its true row. This holds whatever
        # part of an erased copy entered.
        if len(words) == WORDS and not job["slow"]:
            _decode_check(job, words, error, name)

        # Suspect rows of the job.
        for index, position in enumerate(job["sus_pos"]):
            row = 16 * slot + index
            beats = rows[row][row_index[row]:row_index[row] + WORDS]
            row_index[row] += WORDS
            if len(beats) != WORDS or beats[-1][2] != 1 or any(b[2] for b in beats[:-1]):
                error(name + ": suspect row %d has %d beats" % (row, len(beats)))
                continue
            data = b"".join(b[1].to_bytes(8, "little") for b in beats)[:COLUMNS]
            want = bytes.fromhex(job["rows"][str(position)])
            if data != want:
                first = next(i for i in range(COLUMNS) if data[i] != want[i])
                error(name + ": suspect row %d (position %d) differs at column %d"
                      % (row, position, first))
    for key in expected:
        if key not in seen:
            error("no job for channel %d block %d" % key)

    # fec_busy must read 0 through every quiet window, such as the cycles after a clear.
    for first, last in expect.get("quiet", []):
        value = 0
        for cycle, mask in busy:
            if cycle <= first:
                value = mask
            elif cycle <= last and mask:
                value = mask
                break
        if value:
            error("fec_busy %x in cycles %d to %d, expected 0 (no block placed)"
                  % (value, first, last))

    for name in EVENTS:
        if events[name] != expect["events"][name]:
            error("%s counted %d, expected %d" % (name, events[name], expect["events"][name]))
    if sorted(fails) != sorted(expect["fails"]):
        error("failure pulses for channels %s, expected %s" % (sorted(fails),
                                                              sorted(expect["fails"])))
    notes.append("%d jobs, events %s, failures %s" % (len(jobs), dict(events), sorted(fails)))

    if not ended and not errors:
        error("log has no END line")
    verdict = "PASS" if not errors else "FAIL " + errors[0]
    (run / "verdict.txt").write_text(verdict + "\n")
    for note in notes:
        print(note)
    for text in errors:
        print("ERROR", text)
    print(verdict)


if __name__ == "__main__":
    main()
