#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys
from collections import Counter, defaultdict
from types import SimpleNamespace

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import block  # noqa: E402
import placement  # noqa: E402
import rs  # noqa: E402
import syn_gen  # noqa: E402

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


# DROP TESTS
ENGINE_RATE = 0.95   # steps a cycle, below the engine's own rate
RISK_BACKLOG = 64    # steps owed above which a ring may be overrun


def _ring_writes(items):
    """Write cycle of every ring beat of each line, by ring beat number."""
    ring = {line: [] for line in range(len(LINES))}
    for item in sorted(items, key=lambda entry: (entry["line"], entry["ring_first"])):
        ring[item["line"]].extend(item["beat_cycles"])
    return ring


def _backlog(items):
    """Steps an engine of ENGINE_RATE steps a cycle still owes at each cycle, with one step per
    raw beat when it arrives and two more per copy at its last beat."""
    last = max(item["beat_cycles"][-1] for item in items) + 2
    arrivals = [0] * last
    for item in items:
        for cycle in item["beat_cycles"]:
            arrivals[cycle] += 1
        arrivals[item["beat_cycles"][-1]] += 2
    owed = [0.0] * last
    value = 0.0
    for cycle in range(last):
        value = max(0.0, value + arrivals[cycle] - ENGINE_RATE)
        owed[cycle] = value
    return owed


def _risk_cycles(items, ring):
    """First cycle at which each copy can lose its record: its line writes over its first
    beat, or one of its beats would write over the first beat of an older copy of its line,
    while the engine is behind by more than RISK_BACKLOG steps. None when neither happens."""
    owed = _backlog(items)
    by_line = defaultdict(list)
    for item in items:
        by_line[item["line"]].append(item["ring_first"])
    out = []
    for item in items:
        line, first, beats = item["line"], item["ring_first"], len(item["beat_cycles"])
        cycles = []
        if first + RING_BEATS < len(ring[line]):
            cycles.append(ring[line][first + RING_BEATS])
        for older in by_line[line]:
            if older < first <= older + RING_BEATS < first + beats:
                cycles.append(ring[line][older + RING_BEATS])
        cycles = [cycle for cycle in cycles if owed[min(cycle, len(owed) - 1)] > RISK_BACKLOG]
        out.append(min(cycles) if cycles else None)
    return out


def check_drops(drops, jobs, reads, rows, events, fails, end_cycle, error, notes):
    """Overrun tests with a replay of the placement model. A copy may be dropped only if its
    ring could lose its record before the block's job or failure. Which of those copies were
    dropped is read from the job: an erased position drops every such copy of it, and an in
    or suspect position drops such copies, in header order, up to the first whose frame check
    gives that state. The model is then run with exactly those copies placed but not added,
    and the jobs, slot words, rows, events and failures must equal its results."""
    items = drops["copies"]
    ring = _ring_writes(items)
    risk = _risk_cycles(items, ring)
    blocks = {(entry["channel"], entry["block"]): entry for entry in drops["blocks"]}
    records = {}
    for cycle, slot, record in jobs:
        records.setdefault((field(record, 0, 6), field(record, 6, 8)),
                           (cycle, job_fields(record)))
    failed = {}
    for cycle, channel in fails:
        failed.setdefault(channel, cycle)

    def outcome(key):
        if key in records:
            return records[key][0]
        return failed.get(key[0], end_cycle)

    def observed(key, p):
        if key in records:
            got = records[key][1]
            if p in got["suspect"]:
                return "suspect"
            return "out" if p in got["erase"] else "in"
        if key[0] in failed:
            return "out"
        return "in" if p < blocks[key]["k"] else None

    copies = []
    at_risk = []
    for index, item in enumerate(items):
        copy = placement.Copy(item["line"], item["channel"], item["kind"], item["seq"],
                              item["count"], bytes.fromhex(item["payload"]),
                              tuple(item["fec"]) if item["fec"] else None, item["bad"])
        copy.header_cycle = item["header_cycle"]
        copy.check_cycle = item["check_cycle"]
        copy.last_beat_cycle = item["last_beat_cycle"]
        copies.append(copy)
        at_risk.append(risk[index] is not None and risk[index] <= outcome(tuple(item["block"])))

    groups = defaultdict(list)
    for index, item in enumerate(items):
        groups[(tuple(item["block"]), item["position"])].append(index)
    for (key, p), members in groups.items():
        state = observed(key, p)
        if state is None:
            continue
        members.sort(key=lambda i: (items[i]["header_cycle"], items[i]["line"]))
        for i in members:
            if state != "out" and ("suspect" if items[i]["bad"] else "in") == state:
                break
            if at_risk[i]:
                copies[i].dropped = True
            elif state != "out":
                break

    settings = drops["settings"]
    model = syn_gen.replay(copies, settings, drops["fec_channels"], [], [], set())
    cases = {key: SimpleNamespace(rows=[bytes.fromhex(row) for row in entry["rows"]])
             for key, entry in blocks.items()}
    expected = syn_gen.expected_entries(model, cases, set())

    def row_may_drop(key, p):
        return any(at_risk[i] and items[i]["bad"] for i in groups[(key, p)])

    compare_jobs(expected, jobs, reads, rows, error, notes, row_may_drop)
    for name in EVENTS:
        if events[name] != model.events[name]:
            error("%s counted %d, expected %d" % (name, events[name], model.events[name]))
    want_fails = sorted(channel for _, channel in model.fails)
    if sorted(channel for _, channel in fails) != want_fails:
        error("failure pulses for channels %s, expected %s"
              % (sorted(channel for _, channel in fails), want_fails))

    # What the drops came to
    counts = Counter()
    failed_at_risk = Counter()
    for (key, p), members in sorted(groups.items()):
        dropped = [i for i in members if copies[i].dropped and
                   items[i]["header_cycle"] < outcome(key)]
        if not dropped:
            continue
        if key not in records and key[0] in failed:
            # Any of the copies at risk may have been dropped, so the failure is checked
            # against the model with all of them dropped.
            failed_at_risk[key] += len(dropped)
            continue
        counts["drop"] += len(dropped)
        later = [i for i in members if copies[i].added and
                 items[i]["header_cycle"] > items[dropped[0]]["header_cycle"]]
        if later:
            result = "the model adds its %s copy on line %s" % (items[later[0]]["role"],
                                                             LINES[items[later[0]]["line"]])
            counts["refill"] += 1
            # With a frame check unlike the dropped copy's, the position's state shows that
            # the later copy came in.
            if items[later[0]]["bad"] != items[dropped[0]]["bad"]:
                counts["refill_shown"] += 1
        elif key in records:
            result = "erased in the job"
            counts["erasure"] += 1
        else:
            result = "not in"
        notes.append("channel %d block %d position %d: %s copies taken as dropped (%s), %s"
                     % (key[0], key[1], p, len(dropped),
                        ", ".join("line %s %s, record at risk from cycle %d"
                                  % (LINES[items[i]["line"]], items[i]["role"], risk[i])
                                  for i in dropped), result))
    for key, number in sorted(failed_at_risk.items()):
        notes.append("channel %d block %d failed, with %d copies at risk" % (key[0], key[1], number))
        counts["erasure"] += 1
    notes.append("dropped copies %d, positions refilled %d (%d shown by their state), positions "
                 "erased or blocks failed %d" % (counts["drop"], counts["refill"],
                                          counts["refill_shown"], counts["erasure"]))
    notes.append("%d jobs, events %s, failures %s" % (len(jobs), dict(events),
                                                      sorted(channel for _, channel in fails)))
    for need in drops["need"]:
        if not counts[need]:
            error("the stimulus gave no case of kind '%s' (a dropped copy%s)"
                  % (need, {"drop": "", "refill": " whose position came in from a later copy",
                            "refill_shown": " whose later copy came in with another frame "
                                            "check",
                            "erasure": " whose position was erased or failed"}[need]))


def compare_jobs(expected_jobs, jobs, reads, rows, error, notes, row_may_drop=None):
    """Job records, slot words, rebuilt rows and suspect rows against the expected jobs.
    A row whose position row_may_drop(key, position) allows can be left unused, and its
    position then drops out of REBUILD."""
    expected = {(job["channel"], job["block"]): job for job in expected_jobs}
    seen = set()
    read_index = defaultdict(int)
    row_index = defaultdict(int)
    for cycle, slot, record, key, name, job in each_job(jobs, expected, seen, error):
        got = job_fields(record)
        used = got["used"]
        unused = [job["sus_pos"][i] for i in range(len(job["sus_pos"])) if i not in used]
        if row_may_drop is not None and all(row_may_drop(key, p) for p in unused):
            job = dict(job, rebuild=[p for p in job["rebuild"] if p not in unused])
            notes.append(name + ": suspect rows of positions %s were left unused" % unused)
        elif used != list(range(len(job["sus_pos"]))):
            error(name + ": suspect rows marked used %s, expected %s"
                  % (used, list(range(len(job["sus_pos"])))))
        for item in ("n", "k", "b", "slow", "erase", "suspect", "rebuild"):
            if got[item] != job[item]:
                error(name + ": %s %s, expected %s" % (item, got[item], job[item]))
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
            if position in unused:
                # A row cut short ends with its last beat, and one never started has none.
                rest = rows[row][row_index[row]:]
                if rest and rest[0][0] <= cycle:
                    ends = [i for i, beat in enumerate(rest) if beat[2]]
                    row_index[row] += ends[0] + 1 if ends else len(rest)
                continue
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
    fail_cycles = []
    ended = False
    end_cycle = 0
    for line in (run / "log.txt").read_text().splitlines():
        fields = line.split()
        cycle, kind = int(fields[0]), fields[1]
        end_cycle = max(end_cycle, cycle)
        if kind == "JOB":
            jobs.append((cycle, int(fields[2]), int(fields[3], 16)))
        elif kind == "RDW":
            reads[int(fields[2])].append((cycle, int(fields[3]), int(fields[4], 16)))
        elif kind == "SUS":
            rows[int(fields[2])].append((cycle, int(fields[3], 16), int(fields[4])))
        elif kind == "FAIL":
            fails.append(int(fields[2]))
            fail_cycles.append((cycle, int(fields[2])))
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

    if (run / "drops.json").exists():
        drops = json.loads((run / "drops.json").read_text())
        check_drops(drops, jobs, reads, rows, events, fail_cycles, end_cycle, error, notes)
        finish(run, ended, errors, notes)
        return

    if (run / "overrun.json").exists():
        overrun = json.loads((run / "overrun.json").read_text())
        check_overrun(overrun, jobs, reads, skips, events, fails, error, notes)
        finish(run, ended, errors, notes)
        return

    compare_jobs(expect["jobs"], jobs, reads, rows, error, notes)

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
