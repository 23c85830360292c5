#!/usr/bin/env python3
"""Coverage report of make coverage, from the merged Verilator coverage file.

Usage: cov_report.py MERGED_DAT OUT_TXT
Lines and branches over every file of rtl/ (Verilator --coverage-line points: a line is hit when
a block that covers it ran; the branches are the if/else, case-item and ?: arms), minus the
exclusions of dv/tools/cov_exclude.txt; a table per rtl/ folder, then the totals. Cover points:
every point named in the cover-point table of doc/testplan.rst against the cover properties of
the bound checkers (--coverage-user) named after it (NAME, or NAME__<part> for a point checked
in parts: the point's count is the lowest of its parts). Fails when lines or branches are below
90 %, or a point has no hit or no cover property, unless dv/known_coverage_gaps.txt lists that
shortfall (a figure the measurement may not fall below, or the point's name) with a reason.
"""
import collections
import pathlib
import re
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


def load_exclusions():
    """file -> set of excluded lines, from dv/tools/cov_exclude.txt (file:first[-last] reason)."""
    excl = collections.defaultdict(set)
    path = ROOT / "dv" / "tools" / "cov_exclude.txt"
    for raw in path.read_text().splitlines() if path.exists() else []:
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        spec, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"cov_exclude.txt: exclusion without a reason: {raw!r}")
        fname, _, rng = spec.rpartition(":")
        first, _, last = rng.partition("-")
        for n in range(int(first), int(last or first) + 1):
            excl[fname].add(n)
    return excl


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


def main():
    dat, out = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
    excl = load_exclusions()
    lines = collections.defaultdict(dict)  # file -> line -> hit
    branches = {}  # (file, line, column, kind) -> count
    users = collections.defaultdict(int)  # cover label -> count
    for fields, count in parse_dat(dat):
        kind = fields.get("t", "")
        if kind == "user":
            users[fields.get("o", "")] += count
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
        src = [n for n in src if n not in excl.get(fname, ())]
        for n in src:
            lines[fname][n] = lines[fname].get(n, False) or count > 0
        obj = fields.get("o", "")
        if obj in BRANCH_KINDS and int(fields.get("l", 0)) not in excl.get(fname, ()):
            key = (fname, fields.get("l"), fields.get("n"), obj)
            branches[key] = branches.get(key, 0) + count

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    for fname, ln in lines.items():
        unit = fname.split("/")[1]
        per_unit[unit][0] += sum(ln.values())
        per_unit[unit][1] += len(ln)
    for (fname, *_), count in branches.items():
        unit = fname.split("/")[1]
        per_unit[unit][2] += count > 0
        per_unit[unit][3] += 1
    rows = ["rtl/ folder      lines hit/total        branches hit/total"]
    tot = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        u = per_unit[unit]
        tot = [a + b for a, b in zip(tot, u)]
        rows.append(f"{unit:14s} {u[0]:6d}/{u[1]:<6d} {100*u[0]/max(u[1],1):5.1f} %   "
                    f"{u[2]:6d}/{u[3]:<6d} {100*u[2]/max(u[3],1):5.1f} %")
    line_pct = 100 * tot[0] / max(tot[1], 1)
    br_pct = 100 * tot[2] / max(tot[3], 1)
    rows.append(f"{'all of rtl/':14s} {tot[0]:6d}/{tot[1]:<6d} {line_pct:5.1f} %   "
                f"{tot[2]:6d}/{tot[3]:<6d} {br_pct:5.1f} %")

    figures, gap_points = load_gaps()
    fail = []
    if not lines:
        fail.append("no rtl/ coverage points in the merged file")
    for kind, pct in (("lines", line_pct), ("branches", br_pct)):
        if pct >= TARGET:
            continue
        listed = figures.get(kind)
        if listed is None:
            fail.append(f"{kind} {pct:.1f} % below {TARGET:.0f} % and not listed")
        elif pct + 1e-9 < listed:
            fail.append(f"{kind} {pct:.1f} % below the listed shortfall of {listed:.1f} %")
        else:
            rows.append(f"KNOWN {kind} {pct:.1f} % below {TARGET:.0f} % (listed: {listed:.1f} %)")

    rows.append("")
    rows.append("cover point                              hits")
    for name in testplan_points():
        parts = {k: v for k, v in users.items() if k == name or k.startswith(name + "__")}
        if not parts:
            status, hits = "NO COVER PROPERTY", 0
        else:
            hits = min(parts.values())
            status = "" if hits else "NOT HIT " + ",".join(k for k, v in parts.items() if not v)
        if status and name in gap_points:
            status = f"KNOWN ({gap_points[name]})"
        elif status:
            fail.append(f"cover point {name}: {status}")
        rows.append(f"{name:40s} {hits:8d}  {status}")
    rows.append("")
    rows.extend(f"FAIL {f}" for f in fail)
    rows.append(f"coverage: lines {line_pct:.1f} %, branches {br_pct:.1f} % of rtl/; "
                f"{'FAIL' if fail else 'PASS'}")
    out.write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    return 1 if fail else 0


if __name__ == "__main__":
    sys.exit(main())
