#!/usr/bin/env python3
"""Rewrite the combinational cells of a flat netlist as continuous assigns, for Verilator."""

import argparse
import re
import sys

GATES = {"and": " & ", "or": " | ", "xor": " ^ ", "nand": " & ", "nor": " | ", "xnor": " ^ "}

MODULE = re.compile(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", re.S | re.M)
SPECIFY = re.compile(r"\bspecify\b.*?\bendspecify\b", re.S)
COMMENT = re.compile(r"//[^\n]*")
PRIMITIVE = re.compile(r"^(and|or|xor|nand|nor|xnor|not|buf)\s*(?:\w+\s*)?\(([^()]*)\)$")
DECLARATION = re.compile(r"^(input|output|wire)\s+(.*)$", re.S)

HEADER = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\S.*?)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
CLOSE = re.compile(r"^\s*\);\s*$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")


class Cell:
    def __init__(self, name, inputs, outputs, drivers):
        self.name = name
        self.inputs = inputs
        self.outputs = outputs
        self.templates = {port: self.render(port, drivers, set()) for port in outputs}

    def render(self, net, drivers, path):
        if net in self.inputs:
            return "{" + net + "}"
        if re.fullmatch(r"1'b[01]", net):
            return net
        if net not in drivers or net in path:
            raise ValueError(f"{self.name}: net {net} has no driver or loops")
        kind, operands = drivers[net]
        terms = [self.render(operand, drivers, path | {net}) for operand in operands]
        if kind == "buf":
            return terms[0]
        if kind == "not":
            return "~" + terms[0]
        body = "(" + GATES[kind].join(terms) + ")"
        return "~" + body if kind in ("nand", "nor", "xnor") else body

    def expression(self, port, pins):
        return self.templates[port].format(**{name: "(" + pins[name] + ")" for name in self.inputs})


def read_cells(paths):
    """Cells built only from gate primitives. Any other cell is left out and stays an instance."""
    cells = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for match in MODULE.finditer(text):
            name, body = match.group(1), match.group(3)
            body = COMMENT.sub("", SPECIFY.sub("", body))
            inputs, outputs, drivers, usable = [], [], {}, True
            for statement in (part.strip() for part in body.split(";")):
                if not statement:
                    continue
                declared = DECLARATION.match(statement)
                if declared:
                    names = [item.strip() for item in declared.group(2).split(",")]
                    if declared.group(1) == "input":
                        inputs += names
                    elif declared.group(1) == "output":
                        outputs += names
                    continue
                gate = PRIMITIVE.match(statement)
                if not gate:
                    usable = False
                    break
                nets = [item.strip() for item in gate.group(2).split(",")]
                if gate.group(1) in ("not", "buf"):
                    for net in nets[:-1]:
                        drivers[net] = (gate.group(1), nets[-1:])
                else:
                    drivers[nets[0]] = (gate.group(1), nets[1:])
            if usable and outputs:
                cells[name] = Cell(name, inputs, outputs, drivers)
    return cells


def flatten(cells, source, target):
    counts = {}
    kept = 0
    instance = None
    for line in source:
        if instance is None:
            if ATTRIBUTE.match(line):
                continue
            header = HEADER.match(line)
            if header and header.group(1) in cells:
                instance = (cells[header.group(1)], header.group(2), {})
                continue
            target.write(line)
            continue

        cell, name, pins = instance
        pin = PIN.match(line)
        if pin:
            pins[pin.group(1)] = pin.group(2)
            continue
        if not CLOSE.match(line):
            raise ValueError(f"unexpected line in cell {name}: {line.rstrip()}")

        missing = [port for port in cell.inputs if not pins.get(port, "").strip()]
        if missing:
            raise ValueError(f"cell {name} leaves input {missing[0]} open")
        for port in cell.outputs:
            if pins.get(port, "").strip():
                target.write(f"  assign {pins[port]} = {cell.expression(port, pins)};\n")
            else:
                kept += 1
        counts[cell.name] = counts.get(cell.name, 0) + 1
        instance = None

    if instance is not None:
        raise ValueError("netlist ends inside a cell")
    return counts, kept


# Each used cell against its library model over every input value, in Icarus
def write_check(cells, used, path):
    lines = ["module gate_flatten_check;", "  int errors = 0;", ""]
    for index, name in enumerate(sorted(used)):
        cell = cells[name]
        width = len(cell.inputs)
        stimulus = f"in{index}"
        lines.append(f"  logic [{max(width, 1) - 1}:0] {stimulus};")
        pins = {port: f"{stimulus}[{bit}]" for bit, port in enumerate(cell.inputs)}
        connections = [f".{port}({pins[port]})" for port in cell.inputs]
        for port in cell.outputs:
            lines.append(f"  wire model{index}_{port}, flat{index}_{port};")
            lines.append(f"  assign flat{index}_{port} = {cell.expression(port, pins)};")
            connections.append(f".{port}(model{index}_{port})")
        lines.append(f"  {name} cell{index} ({', '.join(connections)});")
        lines.append("")

    lines.append("  initial begin")
    for index, name in enumerate(sorted(used)):
        cell = cells[name]
        width = len(cell.inputs)
        lines.append(f"    for (int value = 0; value < {1 << width}; value++) begin")
        if width:
            lines.append(f"      in{index} = value[{width - 1}:0];")
        lines.append("      #1;")
        for port in cell.outputs:
            lines.append(f"      if (model{index}_{port} !== flat{index}_{port} || $isunknown(flat{index}_{port})) begin")
            lines.append(f'        $display("ERROR {name}.{port} input %b model %b assign %b", '
                         f"in{index}, model{index}_{port}, flat{index}_{port});")
            lines.append("        errors++;")
            lines.append("      end")
        lines.append("    end")
    lines += [
        f'    if (errors == 0) $display("PASS {len(used)} cell types, every input value");',
        '    else $display("FAIL %0d mismatches", errors);',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--cells", nargs="+", required=True, help="library models of the cells")
    parser.add_argument("--out", required=True)
    parser.add_argument("--check", required=True, help="truth-table bench of the rewritten cells")
    args = parser.parse_args()

    cells = read_cells(args.cells)
    with open(args.netlist) as source, open(args.out, "w") as target:
        counts, kept = flatten(cells, source, target)
    write_check(cells, counts, args.check)

    total = sum(counts.values())
    print(f"{total} cells of {len(counts)} types rewritten, {kept} outputs left open")
    for name in sorted(counts, key=counts.get, reverse=True):
        print(f"  {counts[name]:8d} {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
