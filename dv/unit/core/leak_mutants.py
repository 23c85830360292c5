#!/usr/bin/env python3
"""Runs the deliberate test bugs of leak_mutants.tsv against the leakage test: each bug's edits
applied to its own copy of rtl/ and dv/, then `make leak` of the core bench in the copy.
Verdicts: KILLED (the test fails on Welch's t), SURVIVED (the test passes), NOBUILD (the copy
does not build), ERROR (no verdict line or another failure). Exits non-zero unless every bug is
KILLED.

Usage: leak_mutants.py BUILD_DIR [--only NAME] [--runs N]
"""
import argparse
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
TABLE = pathlib.Path(__file__).resolve().parent / "leak_mutants.tsv"


def load():
    bugs = {}
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        cols = line.split("\t")
        if len(cols) < 4:
            sys.exit(f"leak_mutants.tsv: unparsed row: {line!r}")
        bugs.setdefault(cols[0], []).append((cols[1], cols[2], cols[3]))
    return bugs


def run(name, edits, out, runs):
    tree = out / name
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for sub in ("rtl", "dv"):
        shutil.copytree(ROOT / sub, tree / sub, ignore=shutil.ignore_patterns("__pycache__"))
    for path, old, new in edits:
        src = tree / path
        text = src.read_text()
        if text.count(old) != 1:
            return f"ERROR (old text found {text.count(old)} times in {path})"
        src.write_text(text.replace(old, new))
    env = dict(os.environ, HCE_LEAK_RUNS=str(runs))
    log = out / f"{name}.log"
    with open(log, "w") as fh:
        rc = subprocess.call(["make", "-C", str(tree / "dv/unit/core"), "leak",
                              f"BUILD_DIR={tree}/build"], stdout=fh, stderr=subprocess.STDOUT,
                             env=env)
    text = log.read_text()
    if "Welch's t beyond" in text:
        return "KILLED"
    if rc == 0 and "PASS=1" in text:
        return "SURVIVED"
    if "%Error" in text and "TESTS=" not in text:
        return "NOBUILD"
    return "ERROR"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("build")
    ap.add_argument("--only")
    ap.add_argument("--runs", type=int, default=2000)
    args = ap.parse_args()
    out = pathlib.Path(args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    status = 0
    lines = []
    for name, edits in load().items():
        if args.only and name != args.only:
            continue
        verdict = run(name, edits, out, args.runs)
        lines.append(f"{name}: {verdict}")
        print(lines[-1], flush=True)
        if verdict != "KILLED":
            status = 1
    (out / "leak_mutants.txt").write_text("\n".join(lines) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
