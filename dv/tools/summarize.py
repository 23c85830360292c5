#!/usr/bin/env python3
"""Summarize JUnit results of every test suite that `make test` ran.

Usage: summarize.py BUILD_DIR SUITE [SUITE ...]
       summarize.py --times TIMES_DIR
Each SUITE must have left at least one results*.xml under BUILD_DIR/test/SUITE/; a missing or
unreadable file counts as one failed test (a check that cannot run fails). Test cases listed in
dv/known_failures.txt ("suite::test  reason") are reported as known failures and do not
fail the run; every other failure does. Ends with the line 'N passed, N failed'.
With --times: the wall-clock time of every target whose <name>.start and <name>.end (seconds
since the epoch) make ci left in TIMES_DIR; the suites (cov-<suite>) as one span and each alone.
"""
import pathlib
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load_known():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def times(tdir):
    span = {}
    for start in sorted(tdir.glob("*.start")):
        end = start.with_suffix(".end")
        if end.exists():
            span[start.stem] = (int(start.read_text()), int(end.read_text()))
        else:
            print(f"{start.stem}: no end time (did not finish)")

    def fmt(sec):
        return f"{sec // 60:3d} min {sec % 60:02d} s"

    suites = {k: v for k, v in span.items() if k.startswith("cov-") and k != "cov-report"}
    if suites:
        first = min(a for a, _ in suites.values())
        last = max(b for _, b in suites.values())
        print(f"{'test suites, coverage build (all)':40s} {fmt(last - first)}")
    for name, (a, b) in sorted(span.items(), key=lambda kv: kv[1][0] - kv[1][1]):
        if name not in suites:
            print(f"{name:40s} {fmt(b - a)}")
    for name, (a, b) in sorted(suites.items(), key=lambda kv: kv[1][0] - kv[1][1]):
        print(f"  {name:38s} {fmt(b - a)}")
    return 0


def main():
    if sys.argv[1] == "--times":
        return times(pathlib.Path(sys.argv[2]))
    build = pathlib.Path(sys.argv[1])
    suites = sys.argv[2:]
    known = load_known()
    passed = failed = known_failed = 0
    for suite in suites:
        files = sorted((build / "test" / suite).rglob("results*.xml"))
        if not files:
            print(f"FAIL  {suite}: no results file; see {suite}.log")
            failed += 1
            continue
        try:
            cases = [c for f in files for c in ET.parse(f).getroot().iter("testcase")]
        except ET.ParseError as exc:
            print(f"FAIL  {suite}: unreadable results ({exc}); see {suite}.log")
            failed += 1
            continue
        if not cases:
            print(f"FAIL  {suite}: results file lists no test")
            failed += 1
            continue
        for case in cases:
            name = f"{suite}::{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            if skipped:
                print(f"FAIL  {name} (skipped)")
                failed += 1
            elif bad and name in known:
                print(f"KNOWN {name}: {known[name]}")
                known_failed += 1
            elif bad:
                print(f"FAIL  {name}")
                failed += 1
            else:
                tag = "PASS* (listed as known failure)" if name in known else "PASS "
                print(f"{tag} {name}")
                passed += 1
    print(f"known failures (listed in dv/known_failures.txt): {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
