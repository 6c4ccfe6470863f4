#!/usr/bin/env python3
"""Read the logs of an sby task of the arbiter's harness and report every property by name."""
import argparse
import json
import re
import sys

# ABC, bmc3 and pdr
ABC_COMMON = [
    r'======== ABC command line ".*"',
    r"Warning: The last \d+ outputs are interpreted as constraints\.",
]
ABC_BMC = ABC_COMMON + [
    r'Running "bmc3"\. PI/PO/Reg = .*',
    r"Params: FramesMax = .*",
    r" *\d+ \+ : Var = +\d+\. Cla = .* sec",
    r"Output \d+ was asserted in frame +\d+ \(solved +\d+ out of +\d+ outputs\)\.",
    r"Runtime: +CNF = .*",
    r"LStart\(P\) = .*",
    r"Buffs = .*",
    r"Some outputs are SAT \(\d+ out of \d+\) after \d+ frames\. +Time = .*",
    r"No output asserted in \d+ frames\. +Time = .*",
]
ABC_PDR = ABC_COMMON + [
    r"VarMax = .*",
    r"Frame +Clauses +Max Queue +Flops +Time",
    r" *\d+ :( \.\.\.)?( +-?\d+)*( +~\d+)? +\d+ +\d+ +[\d.]+ sec +CEX = +\d+ +T/O = +\d+ +PRV = +\d+",
    r"Timing out on output +\d+ in frame +\d+ \(retrying in next anytime pass\)\.",
    r"Proved output +\d+ in frame +-?\d+( \((trivial|converged)\))?\.",
    r"All outputs solved or timed out in frame +\d+\.",
    r"Starting new anytime pass, reusing clauses\.",
    r"Output +\d+ was asserted in frame +\d+\.?.*",
    r"Writing CEX for output \d+ to engine_\d+/.*\.aiw",
    r"Properties: +All = \d+\. +Proved = \d+\. +Disproved = \d+\. +Undecided = \d+\..*",
    r"Block = .*",
    r"(SAT solving|unsat|sat|Generalize|Push clause|Ternary sim|Containment|CNF compute|"
    r"Refinement|TOTAL) += +[\d.]+ sec \( *[\d.]+ %\)",
    r"Reached timeout \(\d+ seconds\)\.",
]
# smtbmc in cover mode
SMTBMC_COVER = [
    r"## +[\d:]+ +Solver: \w+",
    r"## +[\d:]+ +Checking cover reachability in step \d+\.\.",
    r"## +[\d:]+ +Reached cover statement in step \d+ at \S+: \S+",
    r"## +[\d:]+ +Unreached cover statement at \S+: \S+",
    r"## +[\d:]+ +Writing trace to .*",
    r"## +[\d:]+ +Status: (passed|failed)",
]


def fail(text):
    print(f"formal: {text}")
    sys.exit(1)


def task_option(workdir, name):
    for line in open(f"{workdir}/config.sby"):
        words = line.split()
        if len(words) == 2 and words[0] == name:
            return words[1]
    return None


def engine_lines(workdir, patterns):
    path = f"{workdir}/engine_0/logfile.txt"
    compiled = [re.compile(p + r"\s*$") for p in patterns]
    lines = open(path).read().splitlines()
    for line in lines:
        if line.strip() and not any(p.match(line) for p in compiled):
            fail(f"unparsed line in {path}: {line!r}")
    return lines


def engine_finished(workdir):
    """Return code of engine_0 from the sby log, None when it did not finish."""
    match = re.search(r"engine_0: finished \(returncode=(-?\d+)\)",
                      open(f"{workdir}/logfile.txt").read())
    return int(match[1]) if match else None


def output_names(workdir):
    with open(f"{workdir}/model/design_aiger.ywa") as f:
        ywa = json.load(f)
    return [".".join(p.lstrip("\\") for p in path).replace("dut.", "", 1)
            for path in ywa["asserts"]]


def label(name):
    return name.split(".")[-1]


def declared_covers(sources):
    covers = []
    for src in sources:
        covers += re.findall(r"`HFH_ARB_COVER\((\w+),", open(src).read())
    if not covers:
        fail("no cover is declared in " + " ".join(sources))
    return covers


def read_misses(path):
    misses = {}
    for line in open(path):
        if line.strip():
            name, _, reason = line.strip().partition(" ")
            misses[name] = reason.strip()
    return misses


def report_covers(covers, misses, reached, steps):
    """Rows for every declared cover and the number of problems."""
    rows = []
    bad = 0
    for name in covers:
        if name in reached:
            note = ", listed as a miss: update formal/arb/cover_misses.txt" if name in misses else ""
            rows.append(f"cover  {name:24s} first reached at step {reached[name]}{note}")
        elif name in misses:
            rows.append(f"cover  {name:24s} not reached in steps 0 to {steps - 1} (listed miss)")
        else:
            rows.append(f"cover  {name:24s} not reached in steps 0 to {steps - 1} and not listed")
            bad += 1
    for name in misses:
        if name not in covers:
            rows.append(f"cover  {name:24s} listed as a miss but not declared")
            bad += 1
    return rows, bad


def report_bmc(args):
    depth = int(task_option(args.workdir, "depth"))
    if engine_finished(args.workdir) != 0:
        fail(f"the bounded run did not finish, see {args.workdir}/logfile.txt")
    lines = engine_lines(args.workdir, ABC_BMC)
    names = output_names(args.workdir)
    asserted = {}
    frames = None
    for line in lines:
        match = re.match(r"Output (\d+) was asserted in frame +(\d+)", line)
        if match:
            asserted.setdefault(int(match[1]), int(match[2]))
        match = re.match(r"(?:Some outputs are SAT \(\d+ out of \d+\) after|No output asserted in)"
                         r" (\d+) frames", line)
        if match:
            frames = int(match[1])
    if frames is None or frames < depth:
        fail(f"the bounded run stopped after {frames} of {depth} steps")

    covers = declared_covers(args.covers)
    reached = {}
    failed = []
    seen = set()
    for index, name in enumerate(names):
        if label(name) in covers:
            seen.add(label(name))
            if index in asserted:
                reached[label(name)] = asserted[index]
        elif index in asserted:
            failed.append(f"assert {name} fails at step {asserted[index]}")
    rows, bad = report_covers(covers, read_misses(args.misses), reached, frames)
    for name in covers:
        if name not in seen:
            rows.append(f"cover  {name:24s} missing from the model")
            bad += 1
    asserts = len(names) - len(seen)
    print(f"formal arb bmc: {asserts - len(failed)} of {asserts} assertions hold "
          f"in steps 0 to {frames - 1}")
    for row in failed + rows:
        print(row)
    if failed or bad:
        fail(f"{len(failed)} failing assertions, {bad} cover problems")


def report_prove(args):
    status = engine_finished(args.workdir)
    timeout = task_option(args.workdir, "timeout")
    if status is None and not (timeout and args.allow_undecided):
        fail(f"the unbounded run did not finish, see {args.workdir}/logfile.txt")
    lines = engine_lines(args.workdir, ABC_PDR)
    names = output_names(args.workdir)
    proved = {}
    failed = {}
    for line in lines:
        match = re.match(r"Proved output +(\d+) in frame +(-?\d+)", line)
        if match:
            proved[int(match[1])] = int(match[2])
        match = re.match(r"Output +(\d+) was asserted in frame +(\d+)", line)
        if match:
            failed[int(match[1])] = int(match[2])
    undecided = [n for i, n in enumerate(names) if i not in proved and i not in failed]
    print(f"formal arb prove: {len(proved)} of {len(names)} assertions proven unbounded")
    for index, name in enumerate(names):
        if index in failed:
            print(f"assert {name} fails at step {failed[index]}")
        elif index not in proved:
            print(f"assert {name} undecided")
    if failed:
        fail(f"{len(failed)} failing assertions")
    if undecided and not args.allow_undecided:
        fail(f"{len(undecided)} undecided assertions")


def report_cover(args):
    depth = int(task_option(args.workdir, "depth"))
    if engine_finished(args.workdir) is None:
        fail(f"the cover run did not finish, see {args.workdir}/logfile.txt")
    lines = engine_lines(args.workdir, SMTBMC_COVER)
    covers = declared_covers(args.covers)
    reached = {}
    unreached = set()
    for line in lines:
        match = re.search(r"Reached cover statement in step (\d+) at \S+: (\S+)", line)
        if match:
            reached.setdefault(label(match[2]), int(match[1]))
        match = re.search(r"Unreached cover statement at \S+: (\S+)", line)
        if match:
            unreached.add(label(match[1]))
    rows, bad = report_covers(covers, read_misses(args.misses), reached, depth)
    for name in covers:
        if name not in reached and name not in unreached:
            rows.append(f"cover  {name:24s} missing from the log")
            bad += 1
    print(f"formal arb cover: {len(reached)} of {len(covers)} covers reached")
    for row in rows:
        print(row)
    if bad:
        fail(f"{bad} cover problems")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["bmc", "prove", "cover"])
    parser.add_argument("workdir")
    parser.add_argument("--covers", nargs="+", default=[])
    parser.add_argument("--misses")
    parser.add_argument("--allow-undecided", action="store_true")
    args = parser.parse_args()
    if args.mode != "prove" and not (args.covers and args.misses):
        fail("--covers and --misses are needed")
    try:
        {"bmc": report_bmc, "prove": report_prove, "cover": report_cover}[args.mode](args)
    except (OSError, ValueError, TypeError) as err:
        fail(f"cannot read the run in {args.workdir}: {err}")


if __name__ == "__main__":
    main()
