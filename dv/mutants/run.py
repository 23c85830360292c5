#!/usr/bin/env python3
"""Runs the mutants of dv/mutants/mutants.tsv: each one applied to its own copy of rtl/ and dv/
and run against its test in its configuration.

Usage: run.py BUILD_DIR [-j JOBS] [--only N,N] [--timeout SECONDS]   runs the rows
       run.py BUILD_DIR --report                                      verdicts of every row
A row's old text must occur exactly once in its file (wherever the line is now), else the row
fails. Verdicts: KILLED (the test reports a failing check or its cycle watchdog, or a bound
checker's assertion stops the simulator), SURVIVED (the test passes), NOBUILD (the copy does not
build), TIMEOUT (wall-clock limit; never a kill), ERROR (no results). A row expected
'equivalent' passes when its proof (dv/mutants/eqy/<draw>.eqy) reports PASS and its test
SURVIVED. A row passes only when its result is its expected column: 'killed' needs KILLED,
'waived' (at most two, each with its reason in the table) and 'equivalent' need SURVIVED, so a
waived or equivalent row that its test kills fails as well (the table is stale). Each row's
verdict goes to BUILD_DIR/mNN/verdict.txt; --report collects them into BUILD_DIR/mutants.txt
and fails unless every row was run and passed.
"""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQY_DIR = ROOT / "dv" / "mutants" / "eqy"
ASSERT_RE = re.compile(r"%Error: .*(Assertion failed|\$error|\$fatal)|Assertion failed in")


def load_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        cols = line.split("\t")
        if len(cols) < 10:
            sys.exit(f"mutants.tsv: unparsed row: {line!r}")
        draw, path, drawn_line, cls, old, new, suite, test, cfg, expect = cols[:10]
        if expect not in ("killed", "waived", "equivalent"):
            sys.exit(f"mutants.tsv: draw {draw}: unknown expected result {expect!r}")
        rows.append(dict(draw=int(draw), path=path, line=int(drawn_line), cls=cls, old=old,
                         new=new, suite=suite, test=test, cfg=cfg, expect=expect))
    return rows


def apply(row, tree):
    src = tree / row["path"]
    text = src.read_text()
    count = text.count(row["old"])
    if count != 1:
        return None, f"old text found {count} times in {row['path']}"
    at = text[:text.index(row["old"])].count("\n") + 1
    src.write_text(text.replace(row["old"], row["new"]))
    return at, None


# A mutant's test is short and its build is long: the C++ of the model is compiled without
# optimization (the simulation is the same, only slower).
MAX_WAIVED = 2
FAST_BUILD = "BUILD_ARGS=OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"


def test_command(row, tree, out):
    if row["suite"] == "top":
        cfg = row["cfg"].split("=", 1)[1]
        return ["make", "-C", str(tree / "dv" / "top"), f"CFG={cfg}",
                f"TESTCASE={row['test']}", f"BUILD_DIR={out}", FAST_BUILD]
    cmd = ["make", "-C", str(tree / "dv" / "unit" / row["suite"]), f"BUILD_DIR={out}",
           f"COCOTB_TEST_MODULES={row['test']}", FAST_BUILD]
    if row["cfg"] != "-":
        cmd.append(row["cfg"])
    return cmd


def verdict(out, log_text, rc_timeout):
    if rc_timeout:
        return "TIMEOUT"
    if not any(out.rglob("Vtop")):
        return "NOBUILD"
    results = list(out.rglob("results*.xml"))
    failed = False
    for res in results:
        try:
            root = ET.parse(res).getroot()
        except ET.ParseError:
            continue
        for case in root.iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed = True
    if failed or ASSERT_RE.search(log_text):
        return "KILLED"
    if results:
        return "SURVIVED"
    return "ERROR"


def prove(row, tree, out):
    """Equivalence of the mutated file with the original (eqy), for rows marked equivalent."""
    spec = EQY_DIR / f"{row['draw']}.eqy"
    if not spec.exists():
        return "NOPROOF"
    work = out / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    shutil.copy(spec, work / spec.name)
    (work / "gold").mkdir(exist_ok=True)
    (work / "gate").mkdir(exist_ok=True)
    for sub in ("pkg", "common", "tech", row["path"].split("/")[1]):
        shutil.copytree(ROOT / "rtl" / sub, work / "gold" / sub, dirs_exist_ok=True)
        shutil.copytree(tree / "rtl" / sub, work / "gate" / sub, dirs_exist_ok=True)
    with open(out / "eqy.log", "w") as log:
        proc = subprocess.run(["eqy", "-f", spec.name, "-d", "run"], cwd=work, stdout=log,
                              stderr=subprocess.STDOUT, check=False)
    text = (out / "eqy.log").read_text()
    return ("PROVED" if proc.returncode == 0 and "Successfully proved designs equivalent" in text
            else "NOTPROVED")


def run_one(row, build, timeout):
    work = build / f"m{row['draw']:02d}"
    shutil.rmtree(work, ignore_errors=True)
    tree = work / "tree"
    out = work / "out"
    out.mkdir(parents=True)
    for sub in ("rtl", "dv", "lint"):
        shutil.copytree(ROOT / sub, tree / sub, ignore=shutil.ignore_patterns("__pycache__"))
    at, err = apply(row, tree)
    if err:
        return row, "ERROR", err, 0.0
    start = time.time()
    timed_out = False
    with open(work / "test.log", "w") as log:
        try:
            subprocess.run(test_command(row, tree, out), stdout=log, stderr=subprocess.STDOUT,
                           timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            timed_out = True
    elapsed = time.time() - start
    result = verdict(out, (work / "test.log").read_text(errors="replace"), timed_out)
    note = f"line {at}" + (f" (drawn at {row['line']})" if at != row["line"] else "")
    if row["expect"] == "equivalent":
        note += f", proof {prove(row, tree, work)}"
    shutil.rmtree(tree, ignore_errors=True)
    return row, result, note, elapsed


def passed(row, result, note):
    """The row's result is its expected column, in either direction."""
    if row["expect"] == "equivalent":
        return "proof PROVED" in note and result == "SURVIVED"
    if row["expect"] == "waived":
        return result == "SURVIVED"
    if row["expect"] == "killed":
        return result == "KILLED"
    return False


def report(build, rows):
    lines = []
    bad = 0
    for row in rows:
        verdict = build / f"m{row['draw']:02d}" / "verdict.txt"
        if verdict.exists():
            line = verdict.read_text().strip()
        else:
            line = f"FAIL draw {row['draw']:2d} {row['path']} not run"
        bad += not line.startswith("PASS")
        lines.append(line)
    waived = sum(row["expect"] == "waived" for row in rows)
    if waived > MAX_WAIVED:
        lines.append(f"FAIL {waived} rows waived, at most {MAX_WAIVED} may be")
        bad += 1
    lines.append(f"{len(rows) - bad} of {len(rows)} mutants killed, proved equivalent or waived "
                 f"({waived} waived)")
    (build / "mutants.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if bad or not rows else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("build")
    ap.add_argument("-j", "--jobs", type=int, default=2)
    ap.add_argument("--only", default="")
    ap.add_argument("--timeout", type=int, default=3600)
    ap.add_argument("--report", action="store_true")
    args = ap.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = load_rows()
    if args.report:
        return report(build, rows)
    if args.only:
        keep = {int(x) for x in args.only.split(",")}
        rows = [r for r in rows if r["draw"] in keep]
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, r, build, args.timeout) for r in rows]
        for fut in concurrent.futures.as_completed(futures):
            row, result, note, elapsed = fut.result()
            ok = passed(row, result, note)
            bad += not ok
            line = (f"{'PASS' if ok else 'FAIL'} draw {row['draw']:2d} {row['path']} "
                    f"{result} by {row['suite']}::{row['test']} ({row['cfg']}), "
                    f"expected {row['expect']}, {note}, {elapsed:.0f} s")
            print(line, flush=True)
            (build / f"m{row['draw']:02d}" / "verdict.txt").write_text(line + "\n")
    return 1 if bad or len(rows) == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
