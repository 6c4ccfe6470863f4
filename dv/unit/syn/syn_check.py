#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys
from collections import Counter, defaultdict

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import block  # noqa: E402
import rs  # noqa: E402

WORDS = 185
COLUMNS = 1478
EVENTS = ["SLOT_SHORTAGE", "BLOCKS_COMPLETE", "BLOCKS_FAST", "BLOCKS_SLOW"]


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def positions(mask):
    return [p for p in range(64) if mask >> p & 1]


def job_fields(record):
    return {"n": field(record, 14, 7), "k": field(record, 21, 7), "b": field(record, 28, 8),
            "slow": bool(field(record, 36, 1)), "erase": positions(field(record, 37, 64)),
            "suspect": positions(field(record, 101, 64)),
            "rebuild": positions(field(record, 165, 64)),
            "used": positions(field(record, 325, 16))}


def each_job(jobs, table, seen, error):
    """Jobs with an entry in table, keyed by channel and block; others are errors. The keys
    of the jobs are added to seen."""
    for cycle, slot, record in jobs:
        channel, number = field(record, 0, 6), field(record, 6, 8)
        key = (channel, number)
        entry = table.get(key)
        name = "job of channel %d block %d (slot %d, cycle %d)" % (channel, number, slot, cycle)
        if entry is None:
            error(name + " not expected")
            continue
        if key in seen:
            error(name + " sent twice")
        seen.add(key)
        yield cycle, slot, record, key, name, entry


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


# OVERRUN TESTS
RING_BEATS = 384
LINES = "ABR"
SETTLE = 12        # cycles from a copy's last engine step to its syn_fix_skip bit, with margin


def _position_words(rows, n, b):
    """Slot words of every position alone."""
    out = []
    for p in range(n):
        alone = [rows[p] if q == p else None for q in range(n)]
        out.append(block.slot_words(block.block_syndromes(alone, n, b)))
    return out


def _explain(residual, vectors):
    """Names of vectors whose XOR is residual (GF(2) elimination), or None."""
    pivots = {}
    for name, vector in vectors.items():
        names = {name}
        while vector:
            top = vector.bit_length() - 1
            if top not in pivots:
                pivots[top] = (vector, names)
                break
            vector ^= pivots[top][0]
            names = names ^ pivots[top][1]
    names = set()
    while residual:
        top = residual.bit_length() - 1
        if top not in pivots:
            return None
        residual ^= pivots[top][0]
        names ^= pivots[top][1]
    return names


def _skip_rises(skips):
    rises = defaultdict(list)
    previous = 0
    for cycle, mask in skips:
        rose = mask & ~previous
        while rose:
            bit = rose.bit_length() - 1
            rises[(bit // 64, bit % 64)].append(cycle)
            rose ^= 1 << bit
        previous = mask
    return rises


def _completions(info, rises, slots):
    """Cycle each position of a block became in, from its syn_fix_skip bit. An add ends
    within a ring's hold of its check, so a rise later than that belongs to another block."""
    best = (-1, {})
    for slot in slots:
        done = {}
        for copy in info["copies"]:
            later = [c for c in rises.get((slot, copy["position"]), [])
                     if copy["check_cycle"] <= c <= copy["check_cycle"] + 2000]
            if later:
                done[copy["position"]] = later[0]
        if len(done) > best[0]:
            best = (len(done), done)
    return best[1]


def check_overrun(overrun, jobs, reads, skips, events, fails, error, notes):
    blocks = {(item["channel"], item["block"]): item for item in overrun["blocks"]}
    ring = {int(line): cycles for line, cycles in overrun["ring_cycles"].items()}
    rises = _skip_rises(skips)
    seen = set()
    read_index = defaultdict(int)
    dropped_all = []
    held = []          # (ring beats written past the first beat at completion, line, position)

    def written_by(line, cycle):
        cycles = ring[line]
        low, high = 0, len(cycles)
        while low < high:
            middle = (low + high) // 2
            if cycles[middle] <= cycle:
                low = middle + 1
            else:
                high = middle
        return low

    for cycle, slot, record, key, name, info in each_job(jobs, blocks, seen, error):
        n, k, b = info["n"], info["k"], info["b"]
        got = job_fields(record)
        copy_of = {copy["position"]: copy for copy in info["copies"]}
        never = [p for p in range(n) if p not in copy_of]
        want = {"n": n, "k": k, "b": b, "slow": False, "suspect": [], "used": [],
                "rebuild": [p for p in never if p < k]}
        for item, value in want.items():
            if got[item] != value:
                error(name + ": %s %s, expected %s" % (item, got[item], value))
        erase = got["erase"]
        info["in"] = [p for p in range(n) if p not in erase]
        info["slot"] = slot
        if len(erase) != n - k:
            error(name + ": %d positions erased, a fast path erases n - k = %d" % (len(erase), n - k))
        for p in never:
            if p not in erase:
                error(name + ": position %d reported in, but no copy of it was sent" % p)
        # A sent position that is not in must be one lost to an overrun: a burst copy whose
        # first beat its line overwrote before the freeze. Parity after the freeze is not added.
        dropped = []
        for p in erase:
            copy = copy_of.get(p)
            if copy is None or copy["check_cycle"] + SETTLE >= cycle:
                continue
            overwrite = ring[copy["line"]][copy["ring_first"] + RING_BEATS] \
                if copy["ring_first"] + RING_BEATS < len(ring[copy["line"]]) else None
            if not copy["burst"] or overwrite is None or overwrite > cycle:
                error(name + ": position %d (line %s) is not in, but its line did not overwrite it"
                      % (p, LINES[copy["line"]]))
                continue
            dropped.append((p, copy, overwrite))
        dropped_all += [(info, p, copy, overwrite) for p, copy, overwrite in dropped]

        # Syndromes: exactly the positions the unit reports added.
        words = reads[slot][read_index[slot]:read_index[slot] + WORDS]
        read_index[slot] += WORDS
        if [w for _, w, _ in words] != list(range(WORDS)):
            error(name + ": slot read back incompletely")
            continue
        truth = [bytes.fromhex(row) for row in info["rows"]]
        alone = _position_words(truth, n, b)
        added = [p for p in range(n) if p not in erase]
        expected_words = []
        for w in range(WORDS):
            value = 0
            for p in added:
                value ^= alone[p][w]
            expected_words.append(value)
        wrong = [w for _, w, data in words if data != expected_words[w]]
        if wrong:
            share = defaultdict(list)
            unexplained = []
            for w in wrong:
                vectors = {p: alone[p][w] for p in copy_of if alone[p][w]}
                names = _explain(words[w][2] ^ expected_words[w], vectors)
                if names is None:
                    unexplained.append(w)
                    continue
                for p in names:
                    share[p].append(w)
            for p, found in sorted(share.items()):
                copy = copy_of[p]
                nonzero = sum(1 for w in range(WORDS) if alone[p][w])
                if p in erase:
                    error(name + ": position %d (line %s) is reported not received, but %d of its "
                          "%d nonzero words are in the syndromes (%s copy, words %d to %d)"
                          % (p, LINES[copy["line"]], len(found), nonzero,
                             "whole" if len(found) == nonzero else "partial",
                             found[0], found[-1]))
                else:
                    error(name + ": position %d (line %s) is reported added, but %d of its words "
                          "are missing from the syndromes (words %d to %d)"
                          % (p, LINES[copy["line"]], len(found), found[0], found[-1]))
            if unexplained:
                error(name + ": %d slot words are no sum of the copies sent (overwritten data), "
                      "first word %d" % (len(unexplained), unexplained[0]))

        # Decode every column with the reported erasures: every erased position, parity
        # included, must come out as its true row and no column may show an error.
        failed = set()
        for _, w, data in words:
            for j in range(8):
                column = 8 * w + j
                if column >= COLUMNS:
                    continue
                syndromes = [field(data, 128 * j + 8 * i, 8) for i in range(16)]
                result = rs.decode_column(bytes(n), erase, b, n - k, syndromes)
                if not result.ok or result.errors:
                    failed.add(-1)
                    continue
                for p, value in zip(sorted(erase), result.erasure_values):
                    if value != truth[p][column]:
                        failed.add(p)
        if failed:
            error(name + ": decoding with the reported erasures does not give the true rows of "
                  "positions %s (rebuilt positions %s)" % (sorted(failed), got["rebuild"]))
        notes.append(name + ": erased %s, lost to overruns %s" % (erase, [p for p, _, _ in dropped]))

    for key in blocks:
        if key not in seen:
            notes.append("channel %d block %d completed without a job" % key)
    if events["BLOCKS_FAST"] != len(jobs) or events["BLOCKS_FAST"] + events["BLOCKS_COMPLETE"] != \
            len(blocks) or events["BLOCKS_SLOW"] or events["SLOT_SHORTAGE"]:
        error("events %s, expected one fast or complete block each of %d" % (dict(events),
                                                                             len(blocks)))
    if fails:
        error("failure pulses for channels %s, none expected" % sorted(fails))
    if not dropped_all:
        error("no copy was lost to an overrun, so the stimulus did not overrun a ring")

    # Completion of every copy that is in, from its syn_fix_skip bit. A block with no job
    # completed, so all its data positions are in.
    for key, info in blocks.items():
        done = _completions(info, rises, [info["slot"]] if "slot" in info else range(4))
        present = info.get("in", range(info["k"]))
        info["done"] = {p: at for p, at in done.items() if p in present}
        for copy in info["copies"]:
            if copy["position"] not in info["done"]:
                continue
            at = info["done"][copy["position"]]
            lag = written_by(copy["line"], at - SETTLE) - copy["ring_first"]
            held.append((lag, LINES[copy["line"]], copy["position"], info["channel"]))
            if lag >= RING_BEATS:
                error("channel %d position %d (line %s) became in after its line wrote %d beats "
                      "past its first beat, more than the ring holds"
                      % (info["channel"], copy["position"], LINES[copy["line"]], lag))

    # Where each overrun fell. A ring's cursor feeds its line's copies to the engine in line
    # order, so a copy is offered once the previous copy of its line is in or dropped. From
    # the later of that and the end of every copy of the other lines that was in flight, the
    # engine had this copy alone to add, so an overwrite after that hit it in its add.
    ends = []
    for info in blocks.values():
        for copy in info["copies"]:
            if copy["position"] in info["done"]:
                ends.append((copy, info["done"][copy["position"]] - SETTLE))
    for info, p, copy, overwrite in dropped_all:
        ends.append((copy, overwrite))
    middle = 0
    for info, p, copy, overwrite in dropped_all:
        line = copy["line"]
        earlier = [end for other, end in ends if other["line"] == line and
                   other["ring_first"] < copy["ring_first"]]
        offered = max(earlier + [copy["first_cycle"]])
        others = [end + SETTLE for other, end in ends if other["line"] != line and
                  other["first_cycle"] < overwrite]
        alone = max([offered] + [end for end in others if end > offered])
        if overwrite <= offered:
            where = "before it was offered to the engine"
        elif overwrite > alone + SETTLE:
            where = "in its add, which it had alone for the last %d cycles" % (overwrite - alone)
            middle += 1
        else:
            where = "while copies of other lines were in flight"
        notes.append("overrun: channel %d position %d (line %s), first beat overwritten at cycle "
                     "%d, %s" % (info["channel"], p, LINES[line], overwrite, where))
    if overrun["mid_copy"] and not middle:
        error("no overrun fell in the middle of an add with the engine free of other lines")

    # FIGURES
    if held:
        lag, line, p, channel = max(held)
        notes.append("FIGURE longest hold of an added copy: %d ring beats (channel %d position %d, "
                     "line %s), ring %d beats" % (lag, channel, p, line, RING_BEATS))
    measured = [(info["done"].get(copy["position"]), copy) for info in blocks.values()
                for copy in info["copies"] if copy["measure"]]
    if not measured or any(at is None for at, _ in measured):
        error("a copy of the engine measurement did not come in")
    else:
        span = max(at for at, _ in measured) - min(copy["first_cycle"] for _, copy in measured)
        beats = sum(copy["beats"] for _, copy in measured)
        notes.append("FIGURE engine rate: at least %.3f raw beats per cycle, %d copies of %d raw "
                     "beats from the first beat to the last syn_fix_skip bit in %d cycles"
                     % (beats / span, len(measured), beats, span))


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
    skips = []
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
        elif kind == "SKIP":
            skips.append((cycle, int(fields[2], 16)))
        elif kind in ("SUSFREE", "DONE"):
            pass
        else:
            error("unparsed log line: " + line)

    if (run / "overrun.json").exists():
        overrun = json.loads((run / "overrun.json").read_text())
        check_overrun(overrun, jobs, reads, skips, events, fails, error, notes)
        finish(run, ended, errors, notes)
        return

    expected = {(job["channel"], job["block"]): job for job in expect["jobs"]}
    seen = set()
    read_index = defaultdict(int)
    row_index = defaultdict(int)
    for cycle, slot, record, key, name, job in each_job(jobs, expected, seen, error):
        got = job_fields(record)
        for item in ("n", "k", "b", "slow", "erase", "suspect", "rebuild"):
            if got[item] != job[item]:
                error(name + ": %s %s, expected %s" % (item, got[item], job[item]))
        used = got["used"]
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

    finish(run, ended, errors, notes)


def finish(run, ended, errors, notes):
    if not ended and not errors:
        errors.append("log has no END line")
    verdict = "PASS" if not errors else "FAIL " + errors[0]
    (run / "verdict.txt").write_text(verdict + "\n")
    for note in notes:
        print(note)
    for text in errors:
        print("ERROR", text)
    print(verdict)


if __name__ == "__main__":
    main()
