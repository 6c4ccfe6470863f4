#!/usr/bin/env python3
"""Merge the per-test Verilator coverage files and report line and branch coverage per unit."""
import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

import summary

TARGET = 90.0

# RTL folder or file prefix to unit, first match wins
UNITS = [
    ("rtl/fec/hfh_syn", "syn"),
    ("rtl/fec/hfh_era", "era"),
    ("rtl/fec/hfh_kes", "kes"),
    ("rtl/fec/hfh_fix", "fix"),
    ("rtl/fec/hfh_fec", "top"),
    ("rtl/rx/", "rx"),
    ("rtl/arb/", "arb"),
    ("rtl/msg/", "msg"),
    ("rtl/hold/", "hold"),
    ("rtl/gap/", "gap"),
    ("rtl/req/", "req"),
    ("rtl/csr/", "csr"),
    ("rtl/common/", "common"),
    ("rtl/top/", "top"),
]
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
UNIT_ORDER = ["rx", "arb", "msg", "hold", "gap", "syn", "era", "kes", "fix", "req", "csr", "common", "top"]

# Arms of a decision. Verilator marks if, else and case arms as line points and the two
# arms of a conditional operator as branch points.
BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


class DataError(Exception):
    pass


def unit_of(path):
    for prefix, unit in UNITS:
        if path.startswith(prefix):
            return unit
    return None


def source_lines(span):
    """Lines of the statements of one point, from its S field (for example 29,31-32)."""
    numbers = []
    for item in span.split(","):
        low, _, high = item.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise DataError("unparsable line list %r" % span)
        numbers.extend(range(int(low), int(high or low) + 1))
    return numbers


def rtl_modules():
    """Module name to unit, from the module's own file under rtl/."""
    modules = {}
    for path in sorted(pathlib.Path("rtl").rglob("*.v")):
        for name in MODULE.findall(path.read_text()):
            modules[name] = unit_of(path.as_posix())
    return modules


def parse_key(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        name, sep, value = item.partition("\x02")
        if not sep:
            raise DataError("unparsable key field %r" % item)
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise DataError("key without %s: %r" % (name, text))
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if not line.startswith("C '"):
                raise DataError("%s:%d: unparsable line" % (path, number))
            end = line.rfind("' ")
            if end < 3:
                raise DataError("%s:%d: unparsable line" % (path, number))
            try:
                count = int(line[end + 2:])
            except ValueError:
                raise DataError("%s:%d: unparsable count" % (path, number)) from None
            points.append((parse_key(line[3:end]), count))
    return points


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) < 3 or not parts[2].strip():
            raise DataError("%s:%d: need file, lines and a reason, tab separated" % (path, number))
        span = parts[1].strip()
        if span == "*":
            low, high = 0, 1 << 30
        else:
            low_text, _, high_text = span.partition("-")
            try:
                low = int(low_text)
                high = int(high_text) if high_text else low
            except ValueError:
                raise DataError("%s:%d: lines must be *, N or N-M" % (path, number)) from None
        rules.append({"file": parts[0].strip(), "span": span, "low": low, "high": high,
                      "reason": parts[2].strip(), "points": 0, "hit": 0})
    return rules


def excluded_by(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatch(path, rule["file"]) and rule["low"] <= line <= rule["high"]:
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder of the per-test .dat files")
    parser.add_argument("--tests", required=True, help="list of the tests of make test")
    parser.add_argument("--results", required=True, help="folder of the .res files")
    parser.add_argument("--no-data", default="", help="tests that simulate no RTL")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--top", default="", help="folder of the top-level case runs")
    args = parser.parse_args()

    folder = pathlib.Path(args.dir)
    report = []
    errors = []

    def say(text=""):
        report.append(text)
        print(text)

    # DATA FILES
    tests_file = pathlib.Path(args.tests)
    if not tests_file.exists():
        print("coverage: FAIL, %s is missing, run make test first" % tests_file)
        return 1
    tests = sorted(set(tests_file.read_text().split()))
    no_data = set(args.no_data.split())
    try:
        known = summary.read_known(args.known)
    except (summary.KnownIssuesError, OSError, UnicodeDecodeError) as error:
        print("coverage: FAIL, known issues unusable: %s" % error)
        return 1
    data_files = []
    missing_known = []
    for test in tests:
        if test in no_data:
            continue
        dat = folder / (test + ".dat")
        if dat.exists() and dat.stat().st_size > 0:
            data_files.append(dat)
            continue
        verdict = summary.first_line(pathlib.Path(args.results) / (test + ".res"))
        if summary.classify(test, verdict, known) == "KNOWN":
            missing_known.append((test, verdict))
        else:
            errors.append("%s: no coverage data (%s)" % (test, verdict))
    if not data_files:
        errors.append("no coverage data in %s" % folder)

    # MERGE
    merged = folder / "merged.dat"
    if data_files:
        merged.unlink(missing_ok=True)
        command = ["verilator_coverage", "--write", str(merged)] + [str(d) for d in data_files]
        proc = subprocess.run(command, capture_output=True, text=True)
        if proc.returncode != 0 or not merged.exists():
            errors.append("verilator_coverage --write failed: " + (proc.stderr or proc.stdout)[-400:])
        else:
            annotate = subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotate"),
                                       str(merged)], capture_output=True, text=True)
            if annotate.returncode != 0:
                errors.append("verilator_coverage --annotate failed: " + annotate.stderr[-400:])

    points = []
    if not errors:
        try:
            points = read_points(merged)
            rules = read_exclusions(pathlib.Path(args.exclusions))
        except (DataError, OSError, UnicodeDecodeError) as error:
            errors.append(str(error))

    if errors:
        for error in errors:
            print("coverage: " + error)
        print("coverage: FAIL, data missing or unparsable")
        return 1

    # MERGE INSTANCES
    # A point counts once per module, hit when any instance of the module executed it. Code of
    # an include file counts in every module that includes it.
    modules = rtl_modules()
    code = collections.OrderedDict()
    cover = collections.OrderedDict()
    for fields, count in points:
        path = fields["f"]
        kind = fields["t"]
        # A parameterized module is named <module>__<parameters>.
        module = fields.get("page", "").partition("/")[2].split("__")[0]
        if kind == "user":
            key = (path, int(fields["l"]), fields.get("o", ""))
            cover[key] = cover.get(key, 0) + count
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/") or module not in modules:
            continue
        key = (module, path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""),
               fields.get("S", fields["l"]))
        code[key] = code.get(key, 0) + count

    # COUNT PER UNIT
    lines = collections.defaultdict(dict)      # unit -> (module, file, line) -> all points hit
    branches = collections.defaultdict(lambda: [0, 0])
    holes = collections.defaultdict(list)
    unmapped = set()
    for (module, path, line, _, kind, arm, span), count in code.items():
        rule = excluded_by(rules, path, line)
        if rule:
            rule["points"] += 1
            rule["hit"] += 1 if count else 0
            continue
        unit = modules[module]
        if unit is None:
            unmapped.add(module)
            continue
        if kind == "line":
            for number in source_lines(span):
                place = (module, path, number)
                lines[unit][place] = lines[unit].get(place, True) and count > 0
        if arm in BRANCH_ARMS:
            branches[unit][1] += 1
            branches[unit][0] += 1 if count else 0
        if count == 0:
            holes[unit].append("%s:%d %s (%s)" % (path, line, arm, module))
    if unmapped:
        print("coverage: FAIL, RTL modules outside every unit: " + " ".join(sorted(unmapped)))
        return 1

    # A module without procedural code or conditional operators has no points, and neither
    # has a module that no test built. Both are listed.
    seen = {key[0] for key in code}
    absent = collections.defaultdict(list)
    for module, unit in sorted(modules.items()):
        if module not in seen:
            absent[unit].append(module)

    say("Line and branch coverage of rtl/ over %d tests (merged %s)" % (len(data_files), merged))
    say()
    say("%-7s %15s %7s %15s %7s  %s" % ("unit", "lines", "%", "branches", "%", "target 90%"))
    all_lines = [0, 0]
    all_branches = [0, 0]
    missed = []
    for unit in UNIT_ORDER:
        line_total = len(lines[unit])
        line_hit = sum(1 for value in lines[unit].values() if value)
        branch_hit, branch_total = branches[unit]
        all_lines[0] += line_hit
        all_lines[1] += line_total
        all_branches[0] += branch_hit
        all_branches[1] += branch_total
        if line_total == 0:
            say("%-7s %15s %7s %15s %7s  %s" % (unit, "no data", "", "", "", "MISS"))
            missed.append(unit)
            continue
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        met = line_pct >= TARGET and (branch_total == 0 or branch_pct >= TARGET)
        if not met:
            missed.append(unit)
        say("%-7s %15s %6.1f%% %15s %6.1f%%  %s" % (
            unit, "%d / %d" % (line_hit, line_total), line_pct,
            "%d / %d" % (branch_hit, branch_total), branch_pct, "met" if met else "MISS"))
    say("%-7s %15s %6.1f%% %15s %6.1f%%" % (
        "all", "%d / %d" % tuple(all_lines), percent(*all_lines),
        "%d / %d" % tuple(all_branches), percent(*all_branches)))
    for unit in UNIT_ORDER:
        if absent[unit]:
            say("%s: modules without points: %s" % (unit, " ".join(absent[unit])))

    # EXCLUSIONS
    say()
    say("Exclusions (%s)" % args.exclusions)
    if not rules:
        say("  none")
    for rule in rules:
        say("  %s:%s  %d points, %d hit  %s%s" % (
            rule["file"], rule["span"], rule["points"], rule["hit"], rule["reason"],
            "" if rule["points"] else "  (matches no point)"))

    # COVER POINTS
    say()
    say("Cover points (cover property, merged over instances)")
    if not cover:
        say("  none")
    for (path, line, name), count in sorted(cover.items()):
        say("  %-28s %10d  %s:%d" % (name, count, path, line))

    # TOP-LEVEL COVER POINTS
    # The top-level checker writes cover.txt in every case run and fails a case that misses
    # its minimums; here they are summed over the cases.
    if args.top:
        totals = collections.defaultdict(lambda: [0, 0])
        files = sorted(pathlib.Path(args.top).glob("*/cover.txt"))
        for path in files:
            for number, line in enumerate(path.read_text().splitlines(), 1):
                parts = line.split()
                if len(parts) != 2 or not parts[1].lstrip("-").isdigit():
                    print("coverage: FAIL, %s:%d: unparsable line" % (path, number))
                    return 1
                totals[parts[0]][0] += 1 if int(parts[1]) else 0
                totals[parts[0]][1] += int(parts[1])
        say()
        say("Top-level cover points (cover.txt of %d cases: cases with a hit, sum)" % len(files))
        for name, (cases, total) in sorted(totals.items()):
            say("  %-40s %5d %10d" % (name, cases, total))

    say()
    if missing_known:
        for test, verdict in missing_known:
            say("no data from %s, a known issue (%s)" % (test, verdict))
    for unit in UNIT_ORDER:
        (folder / ("holes_" + unit + ".txt")).write_text("".join(h + "\n" for h in holes[unit]))
    say("coverage: %s; holes per unit in %s/holes_<unit>.txt, annotated sources in %s/annotate" % (
        "every unit meets the 90% target" if not missed
        else "below the 90% target or without data: " + " ".join(missed), folder, folder))
    (folder / "report.txt").write_text("\n".join(report) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
