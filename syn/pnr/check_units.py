#!/usr/bin/env python3
"""Check that the layout units cover every instance of the Secure-boot hierarchy.

usage: check_units.py AST_JSON [UNITS_TXT]
AST_JSON is slang's --ast-json dump of the whole Secure-boot top level (hce_top); UNITS_TXT is
syn/pnr/units.txt unless given. An instance is covered when it is a unit, lies inside a unit or
a "none" entry, is a "glue" level, or repeats a unit (the same module and the same non-local
parameter values as slang prints them) directly under a glue level; a repeat's own instances
are covered with it. Fails, listing every problem, on an instance not covered, a unit, glue
or none path that is not an instance, a unit or none entry inside a unit, a glue level inside
a unit or without a child instance, and a line it can't parse. Prints a PASS line otherwise.
"""
import json
import os
import re
import sys

CLOCKS = ("eclk", "aclk", "both", "a2e", "e2a")
PCT = r"\d+(\.\d+)?"


def index_bodies(node, bodies):
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody":
            bodies[str(node["addr"])] = node
        for value in node.values():
            index_bodies(value, bodies)
    elif isinstance(node, list):
        for value in node:
            index_bodies(value, bodies)


def body_of(inst, bodies):
    """An instance body, or the one already written that "ADDR name" refers to."""
    body = inst["body"]
    return bodies[body.split()[0]] if isinstance(body, str) else body


def params_of(body):
    return tuple((m["name"], m.get("value")) for m in body.get("members", [])
                 if m.get("kind") == "Parameter" and not m.get("isLocal"))


def instances(scope, path, parent, bodies, found, problems):
    """Every instance in a scope and below: found[path] = (module, parameters, parent)."""
    for m in scope.get("members", []):
        kind = m.get("kind")
        if kind == "Instance":
            body = body_of(m, bodies)
            child = f"{path}.{m['name']}"
            found[child] = (body["name"], params_of(body), parent)
            instances(body, child, child, bodies, found, problems)
        elif kind == "GenerateBlock" and not m["isUninstantiated"]:
            instances(m, f"{path}.{m['name']}", parent, bodies, found, problems)
        elif kind == "GenerateBlockArray":
            blocks = m.get("members", [])
            genvar = next((g["name"] for g in blocks if g["kind"] == "Genvar"), None)
            for block in blocks:
                if block["kind"] != "GenerateBlock" or block["isUninstantiated"]:
                    continue
                index = [p["value"] for p in block.get("members", [])
                         if p.get("kind") == "Parameter" and p["name"] == genvar]
                if len(index) != 1:
                    problems.append(f"{path}.{m['name']}: a loop block without its index")
                    continue
                instances(block, f"{path}.{m['name']}[{index[0]}]", parent, bodies, found,
                          problems)
        elif kind == "InstanceArray":
            problems.append(f"{path}.{m['name']}: an instance array, which this check can't name")


def hierarchy(ast):
    """(found, problems) of slang's AST of the whole design: found[path] = (module, parameters,
    parent) of hce_top and every instance below it, the problems met on the way; found is None
    when the AST has no instance hce_top."""
    bodies = {}
    index_bodies(ast, bodies)
    top = next((m for m in ast["design"]["members"]
                if m.get("kind") == "Instance" and m["name"] == "hce_top"), None)
    if top is None:
        return None, ["no instance hce_top"]
    top_body = body_of(top, bodies)
    found = {"hce_top": (top_body["name"], params_of(top_body), None)}
    problems = []
    instances(top_body, "hce_top", "hce_top", bodies, found, problems)
    return found, problems


def read_units(path, problems):
    units, glue, none, port_units = {}, [], [], []
    for num, raw in enumerate(open(path), 1):
        f = raw.split("#")[0].split()
        where = f"{path}:{num}"
        if not f:
            continue
        if f[0] == "glue" and len(f) == 2:
            glue.append((f[1], where))
        elif f[0] == "none" and len(f) == 2:
            none.append((f[1], where))
        elif f[0] == "ports" and len(f) >= 3 and all(re.fullmatch(r"[^=]+=" + PCT, p)
                                                     for p in f[2:]):
            port_units.append((f[1], where))
        elif (f[0] not in ("glue", "none", "ports") and len(f) in (4, 6) and f[2] in CLOCKS
              and all(re.fullmatch(PCT, p) for p in f[3:])):
            if f[0] in units:
                problems.append(f"{where}: unit {f[0]} named twice")
            units[f[0]] = (f[1], where)
        else:
            problems.append(f"{where}: can't parse: {raw.strip()}")
    for unit, where in port_units:
        if unit not in units:
            problems.append(f"{where}: ports line of unknown unit {unit}")
    return units, glue, none


def plural(n, one, many=None):
    return f"{n} {one if n == 1 else many or one + 's'}"


def inside(path, levels):
    """The level of levels that path lies strictly inside, or None."""
    return next((lv for lv in levels if path.startswith(lv + ".")), None)


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: check_units.py AST_JSON [UNITS_TXT]")
    units_txt = sys.argv[2] if len(sys.argv) == 3 else os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "units.txt")
    found, problems = hierarchy(json.load(open(sys.argv[1])))
    if found is None:
        sys.exit(f"check_units.py: no instance hce_top in {sys.argv[1]}")
    units, glue, none = read_units(units_txt, problems)

    unit_paths = [p for p, _ in units.values()]
    listed = [(p, w, "unit") for p, w in units.values()]
    listed += [(p, w, "glue") for p, w in glue] + [(p, w, "none") for p, w in none]
    seen = {}
    for path, where, what in listed:
        if path in seen:
            problems.append(f"{where}: {path} listed twice (also {seen[path]})")
        seen[path] = where
        if path not in found:
            problems.append(f"{where}: {what} {path}: no such instance")
        outer = inside(path, unit_paths)
        if outer:
            problems.append(f"{where}: {what} {path} lies inside unit {outer}")
    glue_paths = {p for p, _ in glue}
    for path, where in glue:
        if path in found and not any(v[2] == path for v in found.values()):
            problems.append(f"{where}: glue {path} has no child instance")

    unit_kinds = {found[p][:2] for p in unit_paths if p in found}
    none_paths = [p for p, _ in none]
    repeats, uncovered = [], []
    for path, (module, params, parent) in found.items():
        if (path in seen or inside(path, unit_paths) or inside(path, none_paths)
                or inside(path, repeats)):
            continue
        if parent in glue_paths and (module, params) in unit_kinds:
            repeats.append(path)
        else:
            uncovered.append(path)
    for path in uncovered:
        if not inside(path, uncovered):
            below = sum(1 for p in uncovered if p.startswith(path + "."))
            problems.append(f"not covered: {path} ({found[path][0]}"
                            + (f"; {plural(below, 'instance')} inside it too)" if below else ")"))

    if problems:
        print(f"check_units.py: FAIL ({units_txt}, {plural(len(problems), 'problem')}):")
        for p in problems:
            print(f"  {p}")
        sys.exit(1)
    print(f"check_units.py: PASS: {plural(len(units), 'unit')}, {plural(len(glue), 'glue level')}, "
          f"{plural(len(none), 'none entry', 'none entries')}, {plural(len(repeats), 'repeat')}, "
          f"{plural(len(found), 'instance')} checked ({units_txt})")


if __name__ == "__main__":
    main()
