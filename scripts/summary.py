#!/usr/bin/env python3
"""Collect test results and print the closing count line."""
import pathlib
import re
import sys

KNOWN_FILE = pathlib.Path("dv/known_issues.txt")
MISSING = "FAIL missing result (test did not run)"
EMPTY = "FAIL empty result"


class KnownIssuesError(Exception):
    pass


def read_known(path=KNOWN_FILE):
    """Rows of the known-issues file as {test: (pattern, reason)}.

    A row is "test | pattern | reason". The pattern is a Python regular expression searched
    in the first line of the test's verdict. A row without a pattern or reason, a pattern
    that does not compile or that matches a bare FAIL or a missing result, and a test
    listed twice make the file unusable.
    """
    path = pathlib.Path(path)
    if not path.exists():
        raise KnownIssuesError("%s is missing" % path)
    known = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ", 2)]
        where = "%s line %d" % (path, number)
        if len(fields) != 3 or not all(fields):
            raise KnownIssuesError("%s: expected 'test | pattern | reason'" % where)
        test, pattern, reason = fields
        if not re.fullmatch(r"[^\s|]+", test):
            raise KnownIssuesError("%s: test name %r" % (where, test))
        if test in known:
            raise KnownIssuesError("%s: %s is listed twice" % (where, test))
        try:
            compiled = re.compile(pattern)
        except re.error as error:
            raise KnownIssuesError("%s: pattern %r: %s" % (where, pattern, error))
        for general in ("", "FAIL", MISSING, EMPTY):
            if compiled.search(general):
                raise KnownIssuesError("%s: pattern %r names no failure of its own, it matches %r"
                                       % (where, pattern, general))
        known[test] = (compiled, reason)
    return known


def first_line(res):
    """First line of a .res file, or a failing verdict that says why there is none."""
    res = pathlib.Path(res)
    if not res.exists():
        return MISSING
    text = res.read_text().strip()
    return text.splitlines()[0] if text else EMPTY


def classify(name, verdict, known):
    """PASS, KNOWN (a listed test failing the way its row names) or FAIL."""
    if verdict.startswith("PASS"):
        return "PASS"
    if name in known and known[name][0].search(verdict):
        return "KNOWN"
    return "FAIL"


def main():
    root = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/results")
    expected = pathlib.Path(sys.argv[2] if len(sys.argv) > 2 else "build/results.list")
    try:
        known = read_known()
    except (KnownIssuesError, OSError, UnicodeDecodeError) as error:
        print("known issues: FAIL, %s" % error)
        print("0 passed, 1 failed")
        return 1

    names = []
    if expected.exists():
        names = [n for n in expected.read_text().split() if n]
    passed = failed = known_failed = 0
    listed_passing = []
    for name in sorted(set(names)):
        verdict = first_line(root / (name + ".res"))
        result = classify(name, verdict, known)
        if result == "PASS":
            passed += 1
            print(f"  PASS  {name}")
            if name in known:
                listed_passing.append(name)
        elif result == "KNOWN":
            known_failed += 1
            print(f"  KNOWN {name}: {verdict}")
        else:
            failed += 1
            if name in known:
                print(f"  FAIL  {name}: {verdict} (listed, but not as /{known[name][0].pattern}/)")
            else:
                print(f"  FAIL  {name}: {verdict}")
    if not names:
        print("no tests were listed")
        failed += 1
    for name in listed_passing:
        print(f"known issue passes, remove its row from {KNOWN_FILE}: {name}")
    print(f"known issues failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
