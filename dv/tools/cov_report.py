#!/usr/bin/env python3
"""Coverage report of make coverage: merges the suites' Verilator coverage files and checks them.

Usage: cov_report.py COV_BUILD OUT_TXT SUITE [SUITE ...]
COV_BUILD is the coverage build folder (its test/<suite>/ folders). Every SUITE must have left
coverage data: a unit suite its coverage*.dat, a top-level suite one coverage_<cfg>_<test>.dat
per results_<cfg>_<test>.xml (a test whose simulator died leaves none); a suite or test without
data fails the report. The files are merged with verilator_coverage into COV_BUILD/merged.dat.

Lines and branches are counted over every .sv file of rtl/ (Verilator --coverage-line: a line
is hit when a block covering it ran; the branches are the if/else/elsif arms, case items and
?: arms), minus the exclusions of dv/tools/cov_exclude.txt; a table per rtl/ folder and the
totals go to OUT_TXT, the missed lines and branches of every file to COV_BUILD/missed.txt. A
file of rtl/ with no coverage point at all (no suite builds it, or it holds only declarations)
is listed as NOT BUILT and fails the report unless cov_exclude.txt excludes it whole with a
reason; a file without procedural code (instances and continuous assignments only, which
Verilator gives no point) is listed as STRUCTURAL and does not fail. An exclusion whose lines
a test hit fails the report (the code is reachable).
Verilator 5.052 does not count an if/else or case arm whose statement is a return (in a
function; its counter sits after the jump): such an arm with no hit is not counted either way,
and every one is listed by file and line in the report (NOT MEASURED) with that reason.

Cover points: every point named in the cover-point table of doc/testplan.rst against the cover
properties (NAME, or NAME__<part> for a point met in parts) and covergroup coverpoints (NAME,
each bin a part) of the bound checkers (--coverage-user); a point's count is that of its
least-hit part. Fails when lines or branches are below 90 %, or a point has no hit or no cover
property, unless dv/known_coverage_gaps.txt lists that shortfall with a reason.
"""
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_dat(path):
    """Yields (fields, count) for every point of a Verilator coverage file."""
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        yield fields, int(count)


def rtl_path(fname):
    """rtl/<folder>/<file> of a source path, or None outside rtl/."""
    parts = pathlib.PurePath(fname).parts
    for i in range(len(parts) - 1, -1, -1):
        if parts[i] == "rtl" and i + 2 < len(parts):
            return "/".join(parts[i:])
    return None


def suite_data(build, suites):
    """The coverage files of every suite, and the list of suites or tests without data."""
    files, missing = [], []
    for suite in suites:
        sdir = build / "test" / suite
        dats = sorted(sdir.rglob("coverage*.dat")) if sdir.is_dir() else []
        if not dats:
            missing.append(suite)
            continue
        files.extend(dats)
        have = {d.name for d in dats}
        if not suite.startswith("top-"):
            continue  # a unit suite writes one coverage.dat for all its tests
        for res in sorted(sdir.glob("results_*.xml")):  # top level: one file per test
            dat = "coverage_" + res.name[len("results_"):-len(".xml")] + ".dat"
            if dat not in have:
                missing.append(f"{suite}::{res.name[len('results_'):-len('.xml')]}")
    return files, missing


def load_exclusions():
    """[(pattern, lines or None for the whole file, reason)] from dv/tools/cov_exclude.txt."""
    rules = []
    path = ROOT / "dv" / "tools" / "cov_exclude.txt"
    for raw in path.read_text().splitlines() if path.exists() else []:
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        spec, _, reason = line.partition(" ")
        fname, _, rng = spec.rpartition(":")
        if not reason.strip() or not fname or not rng:
            sys.exit(f"cov_exclude.txt: unparsed line or no reason: {raw!r}")
        if rng == "*":
            rules.append((fname, None, reason.strip()))
            continue
        first, _, last = rng.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            sys.exit(f"cov_exclude.txt: unparsed line range: {raw!r}")
        src = ROOT / fname
        if not src.is_file() or int(last or first) > len(src.read_text().splitlines()):
            sys.exit(f"cov_exclude.txt: no such file or lines: {raw!r}")
        rules.append((fname, set(range(int(first), int(last or first) + 1)), reason.strip()))
    return rules


RETURN_ARM = re.compile(r"^\s*(?:[^;:]*:\s*)?(?:else\s+)?(?:if\s*\(.*\)\s*)?return\b[^;]*;"
                        r"\s*(?://.*)?$")
_SRC = {}


def return_arm(fname, nums):
    """True when every source line of a point is a return arm (Verilator leaves it uncounted)."""
    if fname not in _SRC:
        path = ROOT / fname
        _SRC[fname] = path.read_text(errors="replace").splitlines() if path.is_file() else []
    text = _SRC[fname]
    return bool(nums) and all(0 < n <= len(text) and RETURN_ARM.match(text[n - 1])
                              for n in nums)


PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial|final|function|"
                        r"task)\b")


def structural(fname):
    """True when a file has no procedural code (instances and continuous assignments only), so
    that Verilator gives it no line or branch point even where it is built."""
    path = ROOT / fname
    text = path.read_text(errors="replace") if path.is_file() else ""
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    return not PROCEDURAL.search(text)


def excluded(rules, fname, n):
    for pat, lines, _ in rules:
        if fnmatch.fnmatch(fname, pat) and (lines is None or n in lines):
            return True
    return False


def load_gaps():
    figures, points = {}, {}
    path = ROOT / "dv" / "known_coverage_gaps.txt"
    for raw in path.read_text().splitlines() if path.exists() else []:
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        kind, _, rest = line.partition(" ")
        arg, _, reason = rest.strip().partition(" ")
        if not reason.strip():
            sys.exit(f"known_coverage_gaps.txt: entry without a reason: {raw!r}")
        if kind in ("lines", "branches"):
            figures[kind] = float(arg)
        elif kind == "cover":
            points[arg] = reason.strip()
        else:
            sys.exit(f"known_coverage_gaps.txt: unparsed line: {raw!r}")
    return figures, points


def testplan_points():
    text = (ROOT / "doc" / "testplan.rst").read_text()
    table = text.split("Cover points\n------------", 1)[1]
    names = []
    for m in re.finditer(r"^   \* - ([A-Z0-9_ /]+)$", table, re.M):
        for name in m.group(1).split("/"):
            name = name.strip()
            if name and name not in names and name != "Cover point":
                names.append(name)
    return names


def ranges(nums):
    """'3-5,9' for [3, 4, 5, 9]."""
    out, nums = [], sorted(nums)
    for n in nums:
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return ",".join(f"{a}-{b}" if b > a else f"{a}" for a, b in out)


def main():
    build, out, suites = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2]), sys.argv[3:]
    fail = []
    files, missing = suite_data(build, suites)
    for m in missing:
        fail.append(f"no coverage data from {m}")
    merged = build / "merged.dat"
    if merged.exists():
        merged.unlink()
    if files:
        run = subprocess.run(["verilator_coverage", "--write", str(merged)] +
                             [str(f) for f in files], capture_output=True, text=True)
        if run.returncode != 0 or not merged.exists():
            fail.append(f"verilator_coverage failed: {run.stderr.strip()[:400]}")
    rules = load_exclusions()
    lines = collections.defaultdict(dict)  # file -> line -> hit
    branches = {}  # (file, line, column, kind) -> count
    excl_hit = collections.defaultdict(set)  # file -> excluded lines that ran
    users = collections.defaultdict(int)  # cover label -> count
    pending_ret = {}  # uncounted return arms: (file, line, column, kind) -> source lines
    for fields, count in parse_dat(merged) if merged.exists() else []:
        kind = fields.get("t", "")
        if kind == "user":
            users[fields.get("o", "").replace("___05F", "__")] += count
            continue
        if kind == "covergroup":  # h = <covergroup>.<coverpoint>.<bin>
            hier = fields.get("h", "").split(".")
            if len(hier) >= 3:
                users[f"{hier[-2]}__{hier[-1]}"] += count
            continue
        fname = rtl_path(fields.get("f", ""))
        if fname is None or kind not in ("line", "branch"):
            continue
        src = []
        for span in fields.get("S", fields.get("l", "")).split(","):
            if not span:
                continue
            a, _, b = span.partition("-")
            src.extend(range(int(a), int(b or a) + 1))
        obj = fields.get("o", "")
        ln = int(fields.get("l", 0))
        if not count and obj in BRANCH_KINDS and return_arm(fname, src or [ln]):
            pending_ret[(fname, ln, fields.get("n"), obj)] = src or [ln]
            continue
        for n in src:
            if excluded(rules, fname, n):
                if count:
                    excl_hit[fname].add(n)
                continue
            lines[fname][n] = lines[fname].get(n, False) or count > 0
        if obj in BRANCH_KINDS:
            if excluded(rules, fname, ln):
                if count:
                    excl_hit[fname].add(ln)
                continue
            key = (fname, ln, fields.get("n"), obj)
            branches[key] = branches.get(key, 0) + count

    # A return arm left uncounted in one build and counted in another (never expected) counts
    # as run; the others are listed as not measured.
    not_measured = collections.defaultdict(set)
    nm_arms = 0
    for key, src in pending_ret.items():
        if branches.get(key):
            continue
        nm_arms += 1
        branches.pop(key, None)
        nm = {n for n in src if not lines[key[0]].get(n)}
        if nm:
            not_measured[key[0]].update(nm)
        for n in src:
            if not lines[key[0]].get(n):
                lines[key[0]].pop(n, None)

    # Every file of rtl/: the ones with no point (not built, or declarations only) are listed.
    all_files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.sv"))
    seen = set(lines) | {k[0] for k in branches} | set(excl_hit)
    not_built = [f for f in all_files if f not in seen]

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for fname, ln in lines.items():
        for acc in (per_unit[fname.split("/")[1]], per_file[fname]):
            acc[0] += sum(ln.values())
            acc[1] += len(ln)
    br_missed = collections.defaultdict(list)
    for (fname, ln, _, obj), count in branches.items():
        for acc in (per_unit[fname.split("/")[1]], per_file[fname]):
            acc[2] += count > 0
            acc[3] += 1
        if not count:
            br_missed[fname].append(f"{ln}:{obj}")

    def pct(a, b):
        return 100 * a / b if b else 100.0

    rows = ["rtl/ folder      lines hit/total        branches hit/total"]
    tot = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        u = per_unit[unit]
        tot = [a + b for a, b in zip(tot, u)]
        rows.append(f"{unit:14s} {u[0]:6d}/{u[1]:<6d} {pct(u[0], u[1]):5.1f} %   "
                    f"{u[2]:6d}/{u[3]:<6d} {pct(u[2], u[3]):5.1f} %")
    line_pct = pct(tot[0], tot[1])
    br_pct = pct(tot[2], tot[3])
    rows.append(f"{'all of rtl/':14s} {tot[0]:6d}/{tot[1]:<6d} {line_pct:5.1f} %   "
                f"{tot[2]:6d}/{tot[3]:<6d} {br_pct:5.1f} %")
    rows.append(f"({len(all_files)} files of rtl/, {len(per_file)} with coverage points, "
                f"{len(files)} coverage files from {len(suites)} suites)")

    figures, gap_points = load_gaps()
    if not lines:
        fail.append("no rtl/ coverage points in the merged file")
    for kind, val in (("lines", line_pct), ("branches", br_pct)):
        if val >= TARGET:
            continue
        listed = figures.get(kind)
        if listed is None:
            fail.append(f"{kind} {val:.1f} % below {TARGET:.0f} % and not listed")
        elif val + 1e-9 < listed:
            fail.append(f"{kind} {val:.1f} % below the listed shortfall of {listed:.1f} %")
        else:
            rows.append(f"KNOWN {kind} {val:.1f} % below {TARGET:.0f} % (listed: {listed:.1f} %)")

    rows.append("")
    rows.append("exclusions (dv/tools/cov_exclude.txt)")
    for pat, lns, reason in rules:
        rows.append(f"  {pat}:{'*' if lns is None else ranges(lns)}  {reason}")
    if not rules:
        rows.append("  none")
    for fname, lns in sorted(excl_hit.items()):
        fail.append(f"excluded lines ran (reachable, not excludable): {fname}:{ranges(lns)}")
    n_nm = sum(len(v) for v in not_measured.values())
    rows.append(f"NOT MEASURED: {nm_arms} if/else or case arms whose statement is a return "
                f"({n_nm} lines of {len(not_measured)} files not counted otherwise), which "
                "Verilator 5.052 does not count (its counter sits after the jump); left out of "
                "the totals:")
    for fname, lns in sorted(not_measured.items()):
        rows.append(f"  {fname}:{ranges(lns)}")
    rows.append("files of rtl/ with no coverage point")
    for fname in not_built:
        reason = next((r for p, lns, r in rules if lns is None and fnmatch.fnmatch(fname, p)),
                      None)
        if reason is None and structural(fname):
            rows.append(f"  STRUCTURAL {fname} (instances and continuous assignments only: no "
                        "point to count; whether a suite builds it is not known from the data)")
        elif reason is None:
            fail.append(f"NOT BUILT {fname}: no suite builds it, or it has no statement; "
                        "exclude it whole with a reason or add a suite")
            rows.append(f"  NOT BUILT {fname}")
        else:
            rows.append(f"  excluded  {fname}")
    if not not_built:
        rows.append("  none")

    rows.append("")
    rows.append("cover point                              hits")
    for name in testplan_points():
        parts = {k: v for k, v in users.items() if k == name or k.startswith(name + "__")}
        if not parts:
            status, hits = "NO COVER PROPERTY", 0
        else:
            hits = min(parts.values())
            status = "" if hits else "NOT HIT " + ",".join(
                k[len(name) + 2:] or name for k, v in sorted(parts.items()) if not v)
        if status and name in gap_points:
            status = f"KNOWN {status} ({gap_points[name]})"
        elif status:
            fail.append(f"cover point {name}: {status}")
        rows.append(f"{name:40s} {hits:8d}  {status}")
    rows.append("")
    rows.extend(f"FAIL {f}" for f in fail)
    rows.append(f"coverage: lines {line_pct:.1f} %, branches {br_pct:.1f} % of rtl/; "
                f"{'FAIL' if fail else 'PASS'}")
    out.write_text("\n".join(rows) + "\n")

    detail = ["missed lines and branches per file (lines hit/total, branches hit/total)"]
    for fname in sorted(per_file, key=lambda f: per_file[f][0] - per_file[f][1]):
        f = per_file[fname]
        miss = [n for n, hit in lines[fname].items() if not hit]
        if not miss and not br_missed[fname]:
            continue
        detail.append(f"{fname}  {f[0]}/{f[1]}  {f[2]}/{f[3]}")
        detail.append(f"  lines: {ranges(miss)}")
        brs = sorted(br_missed[fname], key=lambda s: int(s.split(":")[0]))
        detail.append(f"  branches: {' '.join(brs)}")
    (build / "missed.txt").write_text("\n".join(detail) + "\n")
    print("\n".join(rows))
    return 1 if fail else 0


if __name__ == "__main__":
    sys.exit(main())
