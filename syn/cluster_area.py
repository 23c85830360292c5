#!/usr/bin/env python3
"""Cells and flops per submodule of a hierarchical netlist (syn/cluster_area.sh).

usage: cluster_area.py NETLIST TOP [DEPTH]
Prints one row per instance down to DEPTH levels below TOP (default 2): instance path, module,
standard cells and flops including everything below it, share of the top's cells, and a
final row with the top's own glue. RAM macro instances are counted apart.
"""
import re
import sys

FLOP = re.compile(r"^(DFF|DHL|DLL|ASYNC_DFF|SDF|ICG)")


def parse(path):
    mods = {}
    cur = None
    inst = re.compile(r"^\s*(\\?\S+)\s+(\\?\S+)\s*\($")
    for line in open(path):
        m = re.match(r"^module\s+(\\?\S+?)\s*\(", line)
        if m:
            cur = mods.setdefault(m.group(1).lstrip("\\"), {"cells": 0, "flops": 0,
                                                            "macros": 0, "subs": []})
            continue
        if line.startswith("endmodule"):
            cur = None
            continue
        m = inst.match(line)
        if cur is None or not m:
            continue
        typ, name = m.group(1).lstrip("\\"), m.group(2).lstrip("\\")
        if typ.endswith("_ASAP7_75t_R"):
            cur["cells"] += 1
            cur["flops"] += bool(FLOP.match(typ))
        else:
            cur["subs"].append((name, typ))
    return mods


def totals(mods, name, memo):
    if name not in memo:
        m = mods[name]
        c, f, r = m["cells"], m["flops"], m["macros"]
        for _, typ in m["subs"]:
            if typ in mods:
                sc, sf, sr = totals(mods, typ, memo)
                c, f, r = c + sc, f + sf, r + sr
            else:
                r += 1  # a black box: a RAM macro
        memo[name] = (c, f, r)
    return memo[name]


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    depth = int(sys.argv[3]) if len(sys.argv) > 3 else 2
    mods = parse(netlist)
    if top not in mods:
        sys.exit(f"cluster_area.py: no module {top} in {netlist}")
    memo = {}
    all_c, all_f, all_r = totals(mods, top, memo)
    rows = []

    def walk(mod, path, level):
        subs = [(n, t) for n, t in mods[mod]["subs"] if t in mods]  # RAM macros counted apart
        for name, typ in sorted(subs, key=lambda s: -totals(mods, s[1], memo)[0]):
            c, f, r = totals(mods, typ, memo)
            rows.append(("  " * (level - 1) + path + name, typ.split("$")[0], c, f, r))
            if level < depth:
                walk(typ, path + name + ".", level + 1)
    walk(top, "", 1)
    glue = dict(mods[top])
    glue["macros"] = sum(1 for _, t in mods[top]["subs"] if t not in mods)
    print(f"{'instance':44} {'module':22} {'cells':>8} {'flops':>7} {'share':>6} macros")
    for inst, mod, c, f, r in rows:
        print(f"{inst:44} {mod:22} {c:8d} {f:7d} {100.0 * c / all_c:5.1f}% {r}")
    print(f"{'(glue of ' + top + ')':44} {'':22} {glue['cells']:8d} {glue['flops']:7d} "
          f"{100.0 * glue['cells'] / all_c:5.1f}% {glue['macros']}")
    print(f"{'total':44} {top:22} {all_c:8d} {all_f:7d} 100.0% {all_r}")


if __name__ == "__main__":
    main()
