#!/usr/bin/env python3
import argparse
import json
import pathlib
from collections import defaultdict

WORDS = 185
COLUMNS = 1478
SLOW_PATH_TARGET = 9000     # 1,478 columns of a slow-path block, requirements target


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

    takes = []
    figures = []
    job_sent = {}
    reads = defaultdict(list)
    writes = defaultdict(list)
    fails = defaultdict(list)
    dones = defaultdict(list)
    ended = False
    for line in (run / "log.txt").read_text().splitlines():
        fields = line.split()
        cycle, kind = int(fields[0]), fields[1]
        if kind == "TAKE":
            takes.append((cycle, int(fields[2])))
        elif kind == "SYNJOB":
            job_sent[int(fields[2])] = cycle
        elif kind == "RD":
            reads[int(fields[2])].append((cycle, int(fields[3])))
        elif kind == "WR":
            writes[int(fields[2])].append((cycle, int(fields[3]), int(fields[4], 16)))
        elif kind == "FAIL":
            fails[int(fields[2])].append((cycle, int(fields[3])))
        elif kind == "DONE":
            dones[int(fields[2])].append(cycle)
        elif kind == "END":
            ended = True
        elif kind == "TIMEOUT":
            error("simulation timed out: " + " ".join(fields[2:]))
        elif kind in ("ABANDON", "CLEAR"):
            pass
        else:
            error("unparsed log line: " + line)

    if [slot for _, slot in takes] != [job["slot"] for job in expect["jobs"]]:
        error("jobs taken for slots %s, offered %s" % ([s for _, s in takes],
                                                        [j["slot"] for j in expect["jobs"]]))
    take_cycle = dict((slot, cycle) for cycle, slot in takes)

    for job in expect["jobs"]:
        slot = job["slot"]
        name = "slot %d (n %d, k %d, b %d, e %d, t %d)" % (slot, job["n"], job["k"], job["b"],
                                                           job["e"], job["t"])
        abandon = job["abandon"]
        slot_writes = writes[slot]
        slot_fails = fails[slot]
        cleared = job.get("cleared")
        if cleared is not None:
            if dones[slot]:
                error(name + ": done pulse after a datapath clear")
            if any(c > cleared for c, _, _ in slot_writes) or any(c > cleared
                                                                   for c, _ in slot_fails):
                error(name + ": write or failure report after the datapath clear")
            bad = [w for _, w, data in slot_writes
                   if any(((data >> (128 * j)) & ((1 << 128) - 1)).to_bytes(16, "little") !=
                          bytes.fromhex(job["expected"][8 * w + j]) for j in range(8))]
            if bad:
                error(name + ": %d words written before the clear differ from the reference"
                      % len(bad))
            continue
        if len(dones[slot]) != 1:
            error(name + ": %d done pulses" % len(dones[slot]))
            continue
        done = dones[slot][0]
        if abandon is not None:
            late = [w for c, w, _ in slot_writes if c > abandon]
            if late:
                error(name + ": %d words written after the abandon" % len(late))
            if any(c > abandon for c, _ in slot_fails):
                error(name + ": failure reported after the abandon")
        words = [w for _, w, _ in slot_writes]
        if abandon is None and words != list(range(WORDS)):
            error(name + ": words written %s" % _short(words))
        if abandon is not None and words != list(range(len(words))):
            error(name + ": words written out of order before the abandon")
        read_words = [w for _, w in reads[slot]]
        if abandon is None and read_words != list(range(WORDS)):
            error(name + ": words read %s" % _short(read_words))

        write_cycle = {}
        mismatches = 0
        for cycle, word, data in slot_writes:
            write_cycle[word] = cycle
            for j in range(8):
                column = 8 * word + j
                got = ((data >> (128 * j)) & ((1 << 128) - 1)).to_bytes(16, "little")
                want = bytes.fromhex(job["expected"][column])
                if got != want:
                    mismatches += 1
                    if mismatches <= 3:
                        error(name + ": column %d written %s, reference %s%s"
                              % (column, got.hex(), want.hex(),
                                 " (reference fails)" if column in job["failed"] else ""))
        if mismatches > 3:
            error(name + ": %d columns differ from the reference in all" % mismatches)

        columns = [c for _, c in slot_fails]
        expected_fails = [c for c in job["failed"]
                          if abandon is None or write_cycle.get(c // 8, abandon + 1) <= abandon]
        if abandon is None and columns != job["failed"]:
            error(name + ": failed columns %s, reference %s" % (_short(columns),
                                                               _short(job["failed"])))
        if abandon is not None and not set(columns) <= set(expected_fails):
            error(name + ": failed columns %s not in the reference" % _short(columns))
        for cycle, column in slot_fails:
            if cycle <= write_cycle.get(column // 8, cycle + 1):
                error(name + ": column %d reported at cycle %d, before its word was written"
                      % (column, cycle))
                break
        last = max([c for c, _, _ in slot_writes] + [c for c, _ in slot_fails] + [0])
        if done < last:
            error(name + ": done at cycle %d before its last write or report at %d" % (done, last))

        if abandon is None and slot in take_cycle and len(slot_writes) > 1:
            start = job_sent.get(slot, take_cycle[slot])
            block_cycles = done - start
            steps = [b[0] - a[0] for a, b in zip(slot_writes, slot_writes[1:])]
            step = max(set(steps), key=steps.count)
            text = ("%s, %d errors in all, %d failed columns: %d cycles from the job to done, "
                    "step %d cycles, %.1f cycles per column per lane"
                    % (name, job["errors"], len(job["failed"]), block_cycles, step, step / 2))
            notes.append(text)
            figures.append(block_cycles)
            if block_cycles > SLOW_PATH_TARGET:
                error(name + ": %d cycles for the block, target %d"
                      % (block_cycles, SLOW_PATH_TARGET))

    if figures:
        boundary = ("job record into hfh_era" if job_sent else "job taken by hfh_kes")
        notes.append("FIGURE slow path, %s to done: max %d cycles for 1,478 columns, target %d"
                     % (boundary, max(figures), SLOW_PATH_TARGET))
    if not ended and not errors:
        error("log has no END line")
    verdict = "PASS" if not errors else "FAIL " + errors[0]
    (run / "verdict.txt").write_text(verdict + "\n")
    for note in notes:
        print(note)
    for text in errors:
        print("ERROR", text)
    print(verdict)


def _short(items):
    items = list(items)
    return str(items) if len(items) < 12 else "%s ... %s (%d)" % (items[:5], items[-3:], len(items))


if __name__ == "__main__":
    main()
