#!/usr/bin/env python3
"""Module name and parameters of one instance of the Secure-boot top level.

usage: unit_info.py AST_JSON INSTANCE_PATH
AST_JSON is slang's --ast-json dump of the whole design (hce_top); the instances are those that
syn/pnr/check_units.py walks, with the same paths. Prints the module name on the first line and
its non-local parameters as "NAME VALUE ..." on the second (the flow's VERILOG_TOP_PARAMS).
Fails on a path it can't find, a problem of the walk or a value it can't read as an integer.
"""
import json
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_units  # noqa: E402  (the instance walk of the coverage check)


def as_int(text):
    m = re.fullmatch(r"(?:\d+)?'s?([bodh])([0-9a-fA-F_]+)", text)
    if m:
        return int(m.group(2).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[m.group(1)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(text)


def main():
    ast_path, path = sys.argv[1], sys.argv[2]
    found, problems = check_units.hierarchy(json.load(open(ast_path)))
    if found is None or problems:
        sys.exit(f"unit_info.py: {ast_path}: " + "; ".join(problems))
    if path not in found:
        sys.exit(f"unit_info.py: no instance {path} in {ast_path}")
    module, params, _ = found[path]
    values = []
    for name, value in params:
        try:
            values.append(f"{name} {as_int(value)}")
        except (TypeError, ValueError):
            sys.exit(f"unit_info.py: {path}: parameter {name} value {value!r} is not an integer")
    print(module)
    print(" ".join(values))


if __name__ == "__main__":
    main()
