#!/usr/bin/env python3
"""Module name and parameters of one instance of the Secure-boot top level.

usage: unit_info.py AST_JSON INSTANCE_PATH
AST_JSON is slang's --ast-json dump of the whole design (hce_top). slang writes an instance body
that equals one already written as a reference ("ADDR name"), so bodies are looked up by their
address; a generate-loop block is named by its loop parameter's value (gen_lane[1]). Prints the
module name on the first line and its non-local parameters as "NAME VALUE ..." on the second
(the flow's VERILOG_TOP_PARAMS). Fails on a path it can't find or a value it can't read as an
integer.
"""
import json
import re
import sys


def index_bodies(node, bodies):
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody" and "addr" in node:
            bodies[str(node["addr"])] = node
        for value in node.values():
            index_bodies(value, bodies)
    elif isinstance(node, list):
        for value in node:
            index_bodies(value, bodies)


def body_of(inst, bodies):
    body = inst["body"]
    if isinstance(body, str):
        body = bodies[body.split()[0]]
    return body


def loop_index(block, genvar, position):
    for m in block.get("members", []):
        if m.get("kind") == "Parameter" and m.get("name") == genvar:
            return int(m["value"])
    return position


def children(scope, bodies):
    """(name, node) of every instance and named generate block directly in a scope."""
    for m in scope.get("members", []):
        kind = m.get("kind")
        if kind == "Instance":
            yield m["name"], m
        elif kind == "GenerateBlock" and not m.get("isUninstantiated"):
            if m.get("name"):
                yield m["name"], m
            else:
                yield from children(m, bodies)
        elif kind == "GenerateBlockArray":
            genvar = next((g["name"] for g in m.get("members", []) if g.get("kind") == "Genvar"),
                          None)
            blocks = [g for g in m.get("members", []) if g.get("kind") == "GenerateBlock"]
            for pos, g in enumerate(blocks):
                if not g.get("isUninstantiated"):
                    yield f"{m['name']}[{loop_index(g, genvar, pos)}]", g


def find_top(node):
    if isinstance(node, dict):
        if node.get("kind") == "Instance" and node.get("name") == "hce_top":
            return node
        for value in node.values():
            found = find_top(value)
            if found:
                return found
    elif isinstance(node, list):
        for value in node:
            found = find_top(value)
            if found:
                return found
    return None


def scope_members(node, bodies):
    return body_of(node, bodies) if node.get("kind") == "Instance" else node


def find_instance(ast, path, bodies):
    names = path.split(".")
    node = find_top(ast)
    if node is None or names[0] != "hce_top":
        return None
    for name in names[1:]:
        node = dict(children(scope_members(node, bodies), bodies)).get(name)
        if node is None:
            return None
    return node if node.get("kind") == "Instance" else None


def as_int(text):
    m = re.fullmatch(r"(?:\d+)?'s?([bodh])([0-9a-fA-F_]+)", text)
    if m:
        return int(m.group(2).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[m.group(1)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(text)


def main():
    ast_path, path = sys.argv[1], sys.argv[2]
    ast = json.load(open(ast_path))
    bodies = {}
    index_bodies(ast, bodies)
    inst = find_instance(ast, path, bodies)
    if inst is None:
        sys.exit(f"unit_info.py: no instance {path} in {ast_path}")
    body = body_of(inst, bodies)
    params = []
    for m in body.get("members", []):
        if m.get("kind") == "Parameter" and not m.get("isLocal"):
            try:
                params.append(f"{m['name']} {as_int(m['value'])}")
            except (KeyError, ValueError):
                sys.exit(f"unit_info.py: {path}: parameter {m.get('name')} value "
                         f"{m.get('value')!r} is not an integer")
    print(body["name"])
    print(" ".join(params))


if __name__ == "__main__":
    main()
