#!/usr/bin/env python3
"""Collect test results and print the closing count line."""
import pathlib
import sys

root = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/results")
expected = pathlib.Path(sys.argv[2] if len(sys.argv) > 2 else "build/results.list")
known_file = pathlib.Path("dv/known_issues.txt")

known = set()
if known_file.exists():
    for line in known_file.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            known.add(line.split()[0])

names = []
if expected.exists():
    names = [n for n in expected.read_text().split() if n]
passed = failed = known_failed = 0
for name in sorted(set(names)):
    res = root / (name + ".res")
    if not res.exists():
        verdict = "FAIL missing result (test did not run)"
    else:
        text = res.read_text().strip()
        verdict = text.splitlines()[0] if text else "FAIL empty result"
    ok = verdict.startswith("PASS")
    if ok:
        passed += 1
        print(f"  PASS  {name}")
    elif name in known:
        known_failed += 1
        print(f"  KNOWN {name}: {verdict}")
    else:
        failed += 1
        print(f"  FAIL  {name}: {verdict}")
if not names:
    print("no tests were listed")
    failed += 1
print(f"known issues failing: {known_failed}")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
