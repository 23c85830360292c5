#!/usr/bin/env python3
"""Module name and parameters of one instance of the Secure-boot top level.

usage: unit_info.py AST_JSON INSTANCE_PATH
AST_JSON is slang's --ast-json dump of the instance (--ast-json-scope INSTANCE_PATH). Prints
the module name on the first line and its non-local parameters as "NAME VALUE ..." on the
second (the flow's VERILOG_TOP_PARAMS). Fails on a value it can't read as an integer.
"""
import json
import re
import sys


def find_instance(node, name):
    if isinstance(node, dict):
        if node.get("kind") == "Instance" and node.get("name") == name:
            return node
        for value in node.values():
            found = find_instance(value, name)
            if found:
                return found
    elif isinstance(node, list):
        for value in node:
            found = find_instance(value, name)
            if found:
                return found
    return None


def as_int(text):
    m = re.fullmatch(r"(?:\d+)?'s?([bodh])([0-9a-fA-F_]+)", text)
    if m:
        return int(m.group(2).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[m.group(1)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(text)


def main():
    ast, path = sys.argv[1], sys.argv[2]
    inst = find_instance(json.load(open(ast)), path.split(".")[-1])
    if inst is None:
        sys.exit(f"unit_info.py: no instance {path} in {ast}")
    body = inst["body"]
    module = body["name"]
    params = []
    for m in body.get("members", []):
        if m.get("kind") == "Parameter" and not m.get("isLocal"):
            try:
                params.append(f"{m['name']} {as_int(m['value'])}")
            except (KeyError, ValueError):
                sys.exit(f"unit_info.py: {path}: parameter {m.get('name')} value "
                         f"{m.get('value')!r} is not an integer")
    print(module)
    print(" ".join(params))


if __name__ == "__main__":
    main()
