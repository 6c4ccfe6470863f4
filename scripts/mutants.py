#!/usr/bin/env python3
"""Draw and run one-line RTL mutants. These are deliberate test bugs, applied to copies."""
import argparse
import csv
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Operators, tried in this order on a drawn line; the first that applies is used.
OPERATORS = [
    ("control", r"\bif \((.*)\)", lambda m: "if (!(" + m.group(1) + "))"),
    ("control", r"==", lambda m: "!="),
    ("control", r"!=", lambda m: "=="),
    ("control", r"&&", lambda m: "||"),
    ("control", r"\|\|", lambda m: "&&"),
    ("control", r"<=(?=\s*[^\s=])(?<!\s<=)", lambda m: "<"),
    ("control", r"1'b1", lambda m: "1'b0"),
    ("control", r"1'b0", lambda m: "1'b1"),
    ("data", r"\+ 1'b1|\+ 1\b", lambda m: "+ 2"),
    ("data", r"\s\+\s", lambda m: " - "),
    ("data", r"\s-\s", lambda m: " + "),
    ("data", r"\s\^\s", lambda m: " | "),
    ("data", r"\s&\s", lambda m: " | "),
    ("data", r"\s\|\s", lambda m: " & "),
    ("data", r"~", lambda m: ""),
]

CONTROL_HINT = re.compile(r"\b(if|case|state|valid|ready|busy|pending|_q\s*<=\s*1'b)")


def load():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def candidate_lines(unit_dir, pattern="*.v"):
    """Lines of logic in a unit that an operator can change."""
    out = []
    for path in sorted((ROOT / unit_dir).glob(pattern)):
        text = path.read_text().splitlines()
        if any("generated" in line.lower() for line in text[:5]):
            continue
        for number, line in enumerate(text, 1):
            code = line.split("//", 1)[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("`", "localparam", "parameter", "input", "output",
                                                     "wire ", "reg ", "module", "end", "begin", ")")):
                continue
            kind, _ = mutate(line)
            if kind is not None:
                out.append((path.relative_to(ROOT).as_posix(), number, kind, line))
    return out


def mutate(line):
    code, sep, comment = line.partition("//")
    for kind, pattern, repl in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + repl(match) + code[match.end():]
            return kind, new + sep + comment
    return None, None


def read_column(path, column):
    """First column to another column of a tab-separated table with a header line."""
    table = {}
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            parts = line.split("\t")
            if len(parts) > column:
                table[parts[0]] = parts[column]
    return table


def find_source(name):
    """A source file by base name, as prove.sh copies rtl/include/*.vh and rtl/*/*.v flat."""
    hits = sorted((ROOT / "rtl").glob("*/" + name))
    if len(hits) != 1:
        raise SystemExit(f"proof input {name}: {len(hits)} files of that name under rtl/")
    return hits[0]


def proof_digest(mid, proof):
    """SHA-256 over what an equivalence proof reads: the proof file, every RTL file it names on
    a read_verilog line with the headers these include, and the mutant row's file, line, old
    and new text. Any change to one of them makes the recorded proof stale."""
    rows = {r["id"]: r for r in load()}
    if mid not in rows:
        raise SystemExit(f"{mid} not in {TABLE}")
    row = rows[mid]
    proof_path = ROOT / proof
    text = proof_path.read_text()
    inline = set(re.findall(r"^\[file\s+(\S+)\]", text, re.M))
    names = set()
    for line in text.splitlines():
        if line.strip().startswith("read_verilog"):
            names.update(pathlib.PurePath(t).name for t in line.split()[1:]
                         if re.search(r"\.(v|sv|vh)$", t))
    names -= inline
    names.add(pathlib.PurePath(row["file"]).name)
    files = {}
    pending = sorted(names)
    while pending:
        name = pending.pop()
        if name in files:
            continue
        files[name] = find_source(name)
        pending.extend(re.findall(r'`include\s+"([^"]+)"', files[name].read_text()))
    sha = hashlib.sha256()
    sha.update(b"proof\0" + text.encode() + b"\0")
    sha.update("\t".join([row["file"], row["line"], row["old"], row["new"]]).encode() + b"\0")
    for name in sorted(files):
        sha.update(name.encode() + b"\0" + files[name].read_bytes() + b"\0")
    return sha.hexdigest(), sorted(files)


def proof_file(command):
    """The .eqy or .sby file of a proof command of equivalent.tsv."""
    for word in command.split():
        if word.endswith((".eqy", ".sby")):
            return word
    raise SystemExit(f"no .eqy or .sby file in proof command: {command}")


def proof_state(mid, command, recorded):
    """CURRENT when the recorded digest matches the files as they are now, else STALE."""
    try:
        digest, _ = proof_digest(mid, proof_file(command))
    except SystemExit as error:
        return "STALE", str(error)
    if recorded != digest:
        return "STALE", ("no input digest recorded" if not recorded
                         else "an input of the proof changed since it ran")
    return "CURRENT", ""


def cmd_digest(args):
    digest, names = proof_digest(args.id, args.proof)
    print(digest)
    if args.verbose:
        for name in names:
            print(name, file=sys.stderr)
    return 0


def cmd_stamp(args):
    """Record the digest that prove.sh took before its proof passed."""
    path = TABLE.parent / "equivalent.tsv"
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    if "inputs" not in header:
        header.append("inputs")
    out = ["\t".join(header)]
    found = False
    for line in lines[1:]:
        parts = line.split("\t")
        parts += [""] * (len(header) - len(parts))
        if parts[0] == args.id:
            found = True
            parts[header.index("inputs")] = args.digest
        out.append("\t".join(parts))
    if not found:
        print(f"{args.id} has no row in {path}, so its digest is not recorded")
        return 0
    path.write_text("\n".join(out) + "\n")
    return 0


def shuf(items, count, seed):
    """Pick with coreutils shuf on a fixed random source."""
    source = ROOT / "build" / "mutants" / f"seed{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in picked]


def cmd_draw(args):
    rows = load()
    have = {(r["file"], r["line"]) for r in rows}
    lines = [c for c in candidate_lines(args.unit_dir, args.glob) if (c[0], str(c[1])) not in have]
    control = [c for c in lines if c[2] == "control" or CONTROL_HINT.search(c[3])]
    data = [c for c in lines if c not in control]
    half = args.count // 2
    chosen = shuf(control, min(len(control), args.count - half), args.seed)
    chosen += shuf(data, min(len(data), half), args.seed + 1)
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    tests = dict(item.split("=", 1) for item in args.test.split(",") if "=" in item)
    for path, number, _, line in chosen:
        kind, new = mutate(line)
        if kind is None:
            continue
        stem = pathlib.Path(path).stem
        test = next((tests[key] for key in sorted(tests, key=len, reverse=True) if stem.startswith(key)),
                    args.test)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": str(number),
                     "class": "control" if (path, number, kind, line) in control else "data",
                     "old": line.strip(), "new": new.strip(), "test": test})
        next_id += 1
    save(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


# Copies build with the flags of make test. Their C++ differs from the build of make test
# only where the mutant changed it, so the compiler cache that make test filled serves the
# rest, and the results of make test are the verdicts without a mutant.
BUILD_ERROR = re.compile(r"FAIL (build error|build failed|testbench build)")
WALL_CLOCK = re.compile(r"exit (code )?124\b|wall-clock time-out")
MAKE_TIMEOUT = 3600


def copy_tree(work):
    """Hard-linked copy of the sources; a file is replaced, never written in place."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "Makefile"):
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, work / item, copy_function=os.link,
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(src, work / item)


def first_line(path):
    text = path.read_text().strip() if path.exists() else ""
    return text.splitlines()[0] if text else ""


def run_make(cwd, name, targets, make_vars, log_path, jobs=1, limit=MAKE_TIMEOUT):
    """Run make and return its log tail and the CPU seconds of make and everything it ran."""
    command = ["make", "-s", "-k", "-j%d" % jobs] + make_vars + targets
    start = time.monotonic()
    with log_path.open("w") as log:
        proc = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
    timer = None
    if limit:
        timer = threading.Timer(limit, os.killpg, (proc.pid, signal.SIGKILL))
        timer.start()
    # wait4 gives the CPU time of this make alone, also when several copies run at once.
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    timed_out = timer is not None and not timer.is_alive() and proc.returncode < 0
    if timer:
        timer.cancel()
    text = log_path.read_text(errors="replace")
    log_path.unlink()
    log = text[-8000:]
    if timed_out:
        log += "\nmake did not finish in %d s" % limit
    cpu = usage.ru_utime + usage.ru_stime
    print("%s\t%.0f s, %.0f s CPU\t%s" % (name, time.monotonic() - start, cpu, " ".join(targets)),
          flush=True)
    return log, cpu


def run_reference(rows, tree_build, make_vars, jobs):
    """Verdict of every catching test on the tree itself. After make test its results are up
    to date and make only reads them. Run alone, make builds and runs the catching tests with
    the flags of make test, which also fills the compiler cache for the copies."""
    tests = sorted({r["test"] for r in rows})
    results = ROOT / tree_build / "results"
    targets = ["%s/results/%s.res" % (tree_build, t) for t in tests]
    logs = ROOT / tree_build / "mutants"
    logs.mkdir(parents=True, exist_ok=True)
    log, cpu = run_make(ROOT, "reference", targets, make_vars, logs / "reference.make.log", jobs,
                        limit=None)
    (logs / "reference.log").write_text(log)
    return {t: first_line(results / (t + ".res")) for t in tests}, cpu


def run_one(row, build, make_vars):
    work = pathlib.Path(build) / row["id"]
    copy_tree(work)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        shutil.rmtree(work)
        return row["id"], "GONE", "line no longer matches the table", 0.0
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.unlink()
    target.write_text("".join(lines))
    result = f"build/results/{row['test']}.res"
    log, cpu = run_make(work, row["id"], [result], make_vars + ["BUILD=build", "JOBS=1"],
                        work / "make.log")
    res = work / result
    verdict = first_line(res)

    # Each copy holds a full simulation build of a few hundred MB, so only its result is kept.
    (work.parent / f"{row['id']}.res").write_text((res.read_text() if res.exists() else "") + log)
    shutil.rmtree(work)
    if not verdict:
        return row["id"], "ERROR", "no result: " + log[-200:], cpu
    if verdict.startswith("PASS"):
        return row["id"], "SURVIVED", verdict, cpu
    if BUILD_ERROR.match(verdict):
        return row["id"], "BUILD", verdict, cpu
    if WALL_CLOCK.search(verdict):
        return row["id"], "TIMEOUT", verdict, cpu
    return row["id"], "KILLED", verdict, cpu


def cmd_run(args):
    rows = load()
    waived = read_column(TABLE.parent / "waivers.tsv", 1)
    proven = read_column(TABLE.parent / "equivalent.tsv", 2)
    commands = read_column(TABLE.parent / "equivalent.tsv", 1)
    digests = read_column(TABLE.parent / "equivalent.tsv", 3)
    active = [r for r in rows if r["unit"] in set(args.units.split(","))] if args.units else rows

    # Copies start in the order of the units list, which names the costliest testbenches
    # first, so that a long copy does not run alone at the end of the step.
    order = args.units.split(",") if args.units else []
    active = sorted(active, key=lambda r: order.index(r["unit"]) if r["unit"] in order else len(order))
    if not active:
        print("no mutants to run")
        return 1

    # Rows proven equivalent are not simulated. A proof counts only while every file it read is
    # as it was when the proof ran, else its row fails until the proof is run again.
    stale = 0
    current = 0
    for row in active:
        if row["id"] not in proven:
            continue
        state, why = proof_state(row["id"], commands[row["id"]], digests.get(row["id"], ""))
        if state == "CURRENT":
            current += 1
            print(f"{row['id']}\tEQUIVALENT\t{proven[row['id']]}")
        else:
            stale += 1
            print(f"{row['id']}\tSTALE PROOF\t{why}; rerun: EQY_JOBS=2 {commands[row['id']]}")
    active = [r for r in active if r["id"] not in proven]
    if args.only:
        active = [r for r in active if r["id"] in set(args.only.split(","))]

    # Every copy uses one compiler cache, with paths taken relative to the tree it sits in.
    os.environ.setdefault("CCACHE_DIR", str(ROOT / args.tree_build / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    make_vars = args.make_vars.split()
    reference, reference_cpu = run_reference(active, args.tree_build,
                                             make_vars + ["BUILD=" + args.tree_build], args.jobs)
    for test, verdict in sorted(reference.items()):
        print(f"reference\t{test}\t{verdict or 'no result'}")

    # A unit testbench build can take several GB in the C++ compiler, so at most two copies of
    # one unit build at a time, and a row whose build failed in the parallel run is built
    # again alone before it counts as a build failure.
    unit_slots = {unit: threading.Semaphore(2) for unit in {r["unit"] for r in active}}

    def run_limited(row):
        with unit_slots[row["unit"]]:
            return run_one(row, args.build, make_vars)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_limited, active))
    copy_cpu = sum(r[3] for r in results)
    for index, (mid, status, _, _) in enumerate(results):
        if status in ("BUILD", "TIMEOUT", "ERROR"):
            row = next(r for r in active if r["id"] == mid)
            print(f"{mid}\t{status.lower()} in the parallel run, run again alone")
            results[index] = run_one(row, args.build, make_vars)
            copy_cpu += results[index][3]

    # A kill counts only when the catching test passes without the mutant.
    failed = 0
    killed = 0
    for (mid, status, detail, _), row in zip(results, active):
        note = ""
        base = reference.get(row["test"], "")
        if status == "KILLED" and not base.startswith("PASS"):
            status = "UNCHECKED"
            note = (" (the test fails without the mutant too: " + base + ")" if base
                    else " (the test gave no result without the mutant)")
        if status == "KILLED":
            killed += 1
        elif status == "SURVIVED" and mid in waived:
            note = " (waived: " + waived[mid] + ")"
        else:
            failed += 1
        print(f"{mid}\t{status}\t{detail}{note}")
    print(f"mutants: {killed} killed of {len(results)} run, {current} proven equivalent,"
          f" {stale} with a stale proof, {len(rows) - len(results) - current - stale} of units"
          f" not in this run")
    print(f"mutants: {reference_cpu:.0f} CPU seconds for the catching tests without a mutant,"
          f" {copy_cpu:.0f} in the copies")
    failed += stale
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--unit-dir", required=True)
    draw.add_argument("--glob", default="*.v", help="files of the unit within its folder")
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--test", required=True)
    draw.add_argument("--seed", type=int, default=1)
    run = sub.add_parser("run")
    run.add_argument("--build", default="build/mutants", help="folder of the copies")
    run.add_argument("--tree-build", default="build", help="build folder of the tree itself")
    run.add_argument("--make-vars", default="", help="simulation flags of make test, as VAR=value")
    run.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--only", default="", help="row ids to run, comma separated")
    digest = sub.add_parser("digest", help="digest of the files an equivalence proof reads")
    digest.add_argument("id")
    digest.add_argument("proof", help=".eqy or .sby file, from the repository root")
    digest.add_argument("--verbose", action="store_true", help="list the files on stderr")
    stamp = sub.add_parser("stamp", help="record a passed proof's digest in equivalent.tsv")
    stamp.add_argument("id")
    stamp.add_argument("digest")
    args = parser.parse_args()
    if args.cmd == "digest":
        return cmd_digest(args)
    if args.cmd == "stamp":
        return cmd_stamp(args)
    if args.cmd == "draw":
        cmd_draw(args)
        return 0
    return cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
