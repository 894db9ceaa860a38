#!/usr/bin/env python3
"""Write the flow settings of every place-and-route piece from the elaborated hierarchy."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

LITERAL = re.compile(r"^(-?)(?:(\d+)'[sS]?([bdhoBDHO]))?([0-9a-fA-F_]+)$")
RADIX = {"b": 2, "o": 8, "d": 10, "h": 16}


class Failure(Exception):
    pass


def integer(text):
    """2048 for 32'd2048, 1 for 1'b1. Anything else is an error."""
    match = LITERAL.match(text.strip())
    if not match:
        raise Failure(f"parameter value '{text}' is not an integer literal")
    sign, _, radix, digits = match.groups()
    value = int(digits.replace("_", ""), RADIX[(radix or "d").lower()])
    return -value if sign else value


def elaborate(slang, files, top, nmax, defines):
    """The slang AST of the build as JSON."""
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "ast.json")
        # The fake macros have no Verilog, and the flow reads them from Liberty
        command = [slang, "-q", "--compat=vcs", "--ignore-unknown-modules", "--top", top,
                   "-G", f"NMAX={nmax}", "--ast-json", path]
        command += [f"-D{define}" for define in defines] + files
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise Failure("slang failed:\n" + result.stdout + result.stderr)
        return json.load(open(path))


def instance_tree(ast, top):
    """Module, parameters and child instance names of every instance, by path."""
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[node["addr"]] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(ast["design"])

    # slang shares the body of instances with equal parameters and refers to it by address
    def body_of(instance):
        body = instance["body"]
        return bodies[int(body.split()[0])] if isinstance(body, str) else body

    tree = {}

    def walk(instance, path):
        body = body_of(instance)
        params = []
        for member in body["members"]:
            if member["kind"] == "TypeParameter" and not member["isLocal"]:
                raise Failure(f"{path}: type parameter {member['name']}")
            if member["kind"] == "Parameter" and not member["isLocal"]:
                params.append((member["name"], integer(member["value"])))
        node = {"module": body["definition"].split()[1], "params": params, "children": []}
        tree[path] = node

        def scan(scope, prefix):
            for member in scope.get("members", []):
                if member["kind"] == "Instance":
                    name = prefix + member["name"]
                    node["children"].append(name)
                    walk(member, f"{path}.{name}" if path != top else name)
                elif member["kind"] == "GenerateBlock" and not member.get("isUninstantiated"):
                    scan(member, prefix + member["name"] + ".")
                elif member["kind"] == "GenerateBlockArray":
                    genvar = member["loopVariable"].split()[1]
                    for block in member.get("members", []):
                        if block["kind"] != "GenerateBlock" or block.get("isUninstantiated"):
                            continue
                        # The block is named by the genvar value, not by its position
                        number = [item["value"] for item in block["members"]
                                  if item["kind"] == "Parameter" and item["name"] == genvar]
                        if len(number) != 1:
                            raise Failure(f"{path}: no value of {genvar} in {member['name']}")
                        scan(block, f"{prefix}{member['name']}[{integer(number[0])}].")
                elif member["kind"] == "InstanceArray":
                    raise Failure(f"{path}: instance arrays are not handled ({member['name']})")

        scan(body, "")

    roots = [member for member in ast["design"]["members"] if member["kind"] == "Instance"]
    if len(roots) != 1 or roots[0]["name"] != top:
        raise Failure(f"expected one top instance {top}")
    walk(roots[0], top)
    return tree


def child_path(parent, child, top):
    return child if parent == top else f"{parent}.{child}"


def build_units(tree, pieces, top):
    """One flow unit per distinct piece. Equal instances share one layout."""
    for piece in pieces:
        if piece not in tree:
            raise Failure(f"piece {piece} is not an instance of {top}")

    def holds_piece(path):
        return path in pieces or any(other.startswith(path + ".") for other in pieces)

    entries = []
    for piece in pieces:
        node = tree[piece]
        removed = [child for child in node["children"]
                   if holds_piece(child_path(piece, child, top))]
        own = bool(removed) or piece == top
        entries.append({"piece": piece, "module": node["module"], "params": node["params"],
                        "removed": removed, "own": own})

    # Name a unit after its module unless one module gives pieces that differ
    configs = {}
    for entry in entries:
        key = (entry["module"], tuple(entry["params"]), tuple(entry["removed"]))
        configs.setdefault(entry["module"], set()).add(key)
    units = {}
    for entry in entries:
        if entry["own"]:
            name = entry["module"] + "_own"
        elif len(configs[entry["module"]]) == 1:
            name = entry["module"]
        else:
            parent = entry["piece"].rsplit(".", 1)[0] if "." in entry["piece"] else top
            stem = tree[parent]["module"]
            leaf = re.sub(r"^u_", "", entry["piece"].rsplit(".", 1)[-1])
            name = f"{stem}_{leaf}"
        key = (entry["module"], tuple(entry["params"]), tuple(entry["removed"]))
        if name in units:
            if units[name]["key"] != key:
                raise Failure(f"two different pieces would both be named {name}")
            units[name]["pieces"].append(entry["piece"])
        else:
            units[name] = {"key": key, "pieces": [entry["piece"]], **entry}
    return units


def write_table(units, nmax, out):
    lines = [
        "# Generated by syn/pnr_pieces.py from the elaborated 2K-maximum hierarchy, do not edit",
        f"PNR_TABLE_NMAX := {nmax}",
        "PNR_TABLE_UNITS := " + " ".join(units),
        "",
    ]
    for name, unit in units.items():
        params = " ".join(f"{key} {value}" for key, value in unit["params"])
        lines += [
            f"{name}.module := {unit['module']}",
            f"{name}.params := {params}",
            f"{name}.remove := {' '.join(unit['removed'])}",
            f"{name}.pieces := {' '.join(unit['pieces'])}",
            "",
        ]
    text = "\n".join(lines)
    if out:
        open(out, "w").write(text)
    else:
        sys.stdout.write(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--top", default="erd_top")
    parser.add_argument("--nmax", type=int, required=True)
    parser.add_argument("--define", action="append", default=["SYNTHESIS", "ERD_MACROS"])
    parser.add_argument("--out")
    parser.add_argument("pieces", nargs="+", help="instance paths below the top, or the top")
    args = parser.parse_args()

    files = [line.strip() for line in open(args.filelist) if line.strip()]
    try:
        ast = elaborate(args.slang, files, args.top, args.nmax, args.define)
        tree = instance_tree(ast, args.top)
        units = build_units(tree, args.pieces, args.top)
    except Failure as error:
        print(f"pnr_pieces: {error}", file=sys.stderr)
        return 1
    write_table(units, args.nmax, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
