#!/usr/bin/env python3
"""Prove that an own-logic piece with its removed children put back is the split unit."""

import argparse
import os
import re
import subprocess
import sys
import time

DUMP = """yosys -import
yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --top {module} {params} {files}
yosys hierarchy -check -top {module}
yosys copy {module} erd_gold
source {root}/syn/remove_children.tcl
erd_remove_children {module} {{{remove}}}
yosys bwmuxmap
yosys write_verilog -noattr -norename {out}
"""

# The children are flattened into both sides under the same instance names, so
# every internal signal has a partner and equiv_simple only has to match the
# wiring around them. Memories stay whole and equiv_struct merges each pair
# with equal inputs. A pair that does not merge stops equiv_simple, which has
# no model of a memory, and so fails the proof.
PROVE = """read_verilog -sv {rebuilt}
hierarchy -check
proc
memory -nomap
flatten
opt_clean
equiv_make erd_gold erd_rebuilt erd_equiv
equiv_struct
hierarchy -top erd_equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
"""


# The same proof with the children left as instances. equiv_struct merges each
# child pair whose inputs are equal, so the SAT calls only see the own logic
# around them. The large units need this, because equiv_simple spent about a
# second on every flattened group of erd_fft_own. A child pair that does not
# merge keeps two free outputs, which cannot be proven equal, so a wrong pin
# still fails. Note that a merged pair counts as one instance, so its state is
# taken as equal on both sides, as equiv_induct already takes it.
PROVE_KEEP = """read_verilog -sv {rebuilt}
hierarchy -check
proc
memory -nomap
opt_clean
equiv_make erd_gold erd_rebuilt erd_equiv
hierarchy -top erd_equiv
equiv_struct
equiv_simple -seq 2 -ignore-unknown-cells
equiv_induct -ignore-unknown-cells
equiv_status -assert
"""


class Failure(Exception):
    pass


def read_table(path):
    values = {}
    for line in open(path):
        match = re.match(r"^(\S+)\s*:=\s*(.*)$", line.rstrip("\n"))
        if match:
            values[match.group(1)] = match.group(2).split()
    return values


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"\\{name} "


def module_block(text, name):
    match = re.search(rf"^module {re.escape(escaped(name))}\s*\(.*?^endmodule\n", text, re.M | re.S)
    if not match:
        raise Failure(f"module {name} not in the dump")
    return match


def ports(block):
    """Direction, range and name of every port of one module."""
    # write_verilog puts helper functions with their own inputs into the module
    block = re.sub(r"^\s*function\b.*?^\s*endfunction\b", "", block, flags=re.M | re.S)
    return [(direction, width.strip(), name) for direction, width, name in
            re.findall(r"^\s*(input|output)\s+(?:signed\s+)?(\[[^\]]*\]\s*)?(\S+)\s*;", block, re.M)]


def rebuild(text, module, removed):
    """Put the removed children back into the own-logic module, named as before."""
    own = module_block(text, module)
    gold = module_block(text, "erd_gold").group(0)
    body = own.group(0)
    exposed = set()
    instances = []
    for child in removed:
        cell = re.search(rf"^\s*(\S+)\s+{re.escape(escaped(child))}\s*\(", gold, re.M)
        if not cell:
            raise Failure(f"instance {child} not in the gold module")
        child_type = cell.group(1)
        name = re.sub(r"[^A-Za-z0-9_]+", "_", child).strip("_")
        child_ports = ports(module_block(text, child_type.lstrip("\\")).group(0))
        pins = []
        for _, _, pin in child_ports:
            if pin == "i_clk":
                pins.append(".i_clk(i_clk)")
                continue
            port = f"{name}_{pin}"
            if not re.search(rf"^\s*(input|output)\s+(?:signed\s+)?(\[[^\]]*\]\s*)?{re.escape(port)}\s*;", body, re.M):
                raise Failure(f"{module} has no port {port}")
            exposed.add(port)
            pins.append(f".{pin}({port})")
        instances.append(f"  {child_type} {escaped(child)}(\n    " + ",\n    ".join(pins) + "\n  );\n")

    # The exposed ports become plain wires, which write_verilog already declares
    lines = []
    for line in body.splitlines(keepends=True):
        declared = re.match(r"^\s*(input|output)\s+(?:signed\s+)?(\[[^\]]*\]\s*)?(\S+)\s*;", line)
        if declared and declared.group(3) in exposed:
            continue
        lines.append(line)
    body = "".join(lines)
    header = re.match(r"^module \S+\s*\((.*?)\);", body, re.S)
    kept = [port.strip() for port in header.group(1).split(",") if port.strip() not in exposed]
    body = body.replace(header.group(0), f"module erd_rebuilt({', '.join(kept)});", 1)
    body = body.replace("endmodule\n", "".join(instances) + "endmodule\n")
    leftover = [port for _, _, port in ports(body) if port not in kept]
    if leftover:
        raise Failure(f"ports left after the rebuild: {' '.join(leftover)}")
    return text[:own.start()] + body + text[own.end():]


def run(command, timeout):
    try:
        return subprocess.run(command, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return f"timeout after {timeout} s"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per yosys run")
    parser.add_argument("--keep", action="append", default=[], metavar="UNIT",
                        help="prove this unit with its children left as instances")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    root = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
    table = read_table(args.table)
    files = " ".join(line.strip() for line in open(args.filelist) if line.strip())
    failed = []
    for unit in args.units:
        start = time.monotonic()
        folder = os.path.join(args.work, unit)
        os.makedirs(folder, exist_ok=True)
        try:
            if f"{unit}.module" not in table or not table.get(f"{unit}.remove"):
                raise Failure("not an own-logic unit of the table")
            module = table[f"{unit}.module"][0]
            values = table[f"{unit}.params"]
            params = " ".join(f"-G {key}={value}" for key, value in zip(values[::2], values[1::2]))
            dump = os.path.join(folder, "dump.v")
            script = os.path.join(folder, "dump.tcl")
            open(script, "w").write(DUMP.format(
                module=module, params=params, files=files, root=root,
                remove=" ".join(table[f"{unit}.remove"]), out=dump))
            log = os.path.join(folder, "dump.log")
            result = run([args.yosys, "-q", "-l", log, "-c", script], args.timeout)
            if result:
                raise Failure(f"yosys failed ({result}), see {log}")

            rebuilt = os.path.join(folder, "rebuilt.v")
            open(rebuilt, "w").write(rebuild(open(dump).read(), module, table[f"{unit}.remove"]))
            script = os.path.join(folder, "prove.ys")
            prove = PROVE_KEEP if unit in args.keep else PROVE
            open(script, "w").write(prove.format(rebuilt=rebuilt))
            log = os.path.join(folder, "prove.log")
            result = run([args.yosys, "-q", "-l", log, "-s", script], args.timeout)
            if result:
                raise Failure(f"not proven ({result}), see {log}")
            print(f"{unit:20s} PASS {time.monotonic() - start:.0f} s")
        except Failure as error:
            print(f"{unit:20s} FAIL {error} ({time.monotonic() - start:.0f} s)")
            failed.append(unit)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
