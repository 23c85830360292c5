#!/usr/bin/env python3
"""Summarize JUnit results of every test suite that `make test` ran.

Usage: summarize.py BUILD_DIR SUITE [SUITE ...]
       summarize.py --times TIMES_DIR
Each SUITE must have left at least one results*.xml under BUILD_DIR/test/SUITE/; a missing or
unreadable file counts as one failed test (a check that cannot run fails). An entry of
dv/known_failures.txt is one line "suite::test  match=REGEX  reason", its fields separated by
two or more spaces (so REGEX has no two spaces in a row). A failure of a listed test case is a
known failure, which does not fail the run, only when REGEX (Python re.search) matches the
failure's text: the message attribute, a newline and the element's text, of every failure and
error element of the case. Any other failure fails, naming the entry that did not match; an
entry that cannot be parsed fails too. A listed test that passes is a pass (PASS*). Ends with
the line 'N passed, N failed'.
With --times: the wall-clock time of every target whose <name>.start and <name>.end (seconds
since the epoch) make ci left in TIMES_DIR; the suites (cov-<suite>) as one span and each alone.
"""
import pathlib
import re
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load_known():
    """{suite::test: (compiled pattern, reason)} and the errors of unparsable entries."""
    known, errors = {}, []
    path = ROOT / "dv" / "known_failures.txt"
    lines = path.read_text().splitlines() if path.exists() else []
    for num, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = re.split(r"\s{2,}", line, maxsplit=2)
        try:
            name, match, reason = fields
            if "::" not in name or not match.startswith("match=") or match == "match=" \
                    or name in known:
                raise ValueError
            known[name] = (re.compile(match[len("match="):]), reason)
        except (ValueError, re.error):
            errors.append(f"dv/known_failures.txt line {num}: not 'suite::test  match=REGEX  "
                          f"reason', a second entry of its test or a bad REGEX: {line}")
    return known, errors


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
    known, errors = load_known()
    for err in errors:
        print(f"FAIL  {err}")
    passed, failed, known_failed = 0, len(errors), 0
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
            bad = case.findall("failure") + case.findall("error")
            text = "\n".join(f"{b.get('message') or ''}\n{b.text or ''}" for b in bad)
            pattern, reason = known.get(name, (None, None))
            if case.find("skipped") is not None:
                print(f"FAIL  {name} (skipped)")
                failed += 1
            elif bad and pattern and pattern.search(text):
                print(f"KNOWN {name}: {reason}")
                known_failed += 1
            elif bad:
                first = (bad[0].get("message") or "").splitlines()[:1]
                note = (f" (does not match its dv/known_failures.txt entry, match="
                        f"{pattern.pattern})" if pattern else "")
                print(f"FAIL  {name}{note}: {first[0] if first else 'no message'}")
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
