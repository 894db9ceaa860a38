#!/usr/bin/env python3
"""Collect the place-and-route results of every piece and fail on any violation."""

import argparse
import os
import re
import sys

STA_LINE = re.compile(
    r"^(WC|BC) (setup|hold) wns (-?[\d.]+|-?[Ii][Nn][Ff]) tns (-?[\d.]+) failing (\d+)$"
)
UNIT_WIDTH = 19
STA_KEYS = ("cells", "macros", "cell_area", "signal_nets", "unrouted_nets", "design_is_routed")


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(path)
    return open(path).read()


def read_stat(path, unit):
    """Cells, macros and area from the Yosys stat report."""
    text = read(path)
    cells = re.search(rf"=== {unit} ===.*?^\s*(\d+)\s+[\d.E+-]+\s+cells\s*$", text, re.M | re.S)
    area = re.search(rf"Chip area for module '\\?{unit}':\s+([\d.]+)", text)
    if not cells or not area:
        raise Missing(f"{path}: cell count or area")
    macros = sum(int(m) for m in re.findall(r"^\s*(\d+)\s+[\d.E+-]+\s+fake\w+\s*$", text, re.M))
    return int(cells.group(1)) - macros, macros, float(area.group(1))


def read_sta(path):
    """Our routed timing report, every line parsed."""
    figures = {}
    for line in read(path).splitlines():
        fields = line.split()
        match = STA_LINE.match(line)
        if match:
            corner, check, wns, tns, failing = match.groups()
            figures[(corner, check)] = (float(wns), float(tns), int(failing))
        elif len(fields) == 2 and fields[0] in STA_KEYS + ("unit",):
            figures[fields[0]] = fields[1]
        else:
            raise Missing(f"{path}: unparsed line '{line}'")
    for key in STA_KEYS:
        if key not in figures:
            raise Missing(f"{path}: {key}")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in figures:
                raise Missing(f"{path}: {corner} {check}")
    return figures


def read_drc(report, log):
    """Violations left by the detailed router, from its report and its log."""
    text = read(report)
    listed = len(re.findall(r"^\s*violation type:", text, re.M))
    if text.strip() and not listed:
        raise Missing(f"{report}: no violation entries parsed")
    counts = re.findall(r"Number of violations = (\d+)", read(log))
    if not counts:
        raise Missing(f"{log}: violation count")
    return max(listed, int(counts[-1]))


def read_utilization(path):
    """Placement utilization of the core after the final report, in percent."""
    text = read(path)
    match = re.search(r'"finish__design__instance__utilization":\s*([\d.eE+-]+)', text)
    if not match:
        raise Missing(f"{path}: finish__design__instance__utilization")
    return 100 * float(match.group(1))


def unit_dirs(work, unit, nmax):
    base = f"{work}/flow/%s/asap7/{unit}_{nmax}/base"
    return base % "reports", base % "logs"


def flow_stage(work, unit, nmax):
    """The last step the flow finished and the one it is in, from the log names."""
    _, logs = unit_dirs(work, unit, nmax)
    if not os.path.isdir(logs):
        return "not started"
    names = sorted(os.listdir(logs))
    done = [name[:-4] for name in names if name.endswith(".log") and not name.endswith(".tmp.log")
            and name[0].isdigit()]
    running = [name[:-8] for name in names if name.endswith(".tmp.log")]
    text = f"done {done[-1]}" if done else "nothing done"
    return text + (f", in {running[-1]}" if running else "")


def read_hierarchy(path):
    """Local gates, macros, flops and child instances of every module in a stat report."""
    modules = {}
    text = read(path)
    hierarchy = re.search(r"^=== design hierarchy ===\n.*?^\s*(\d+)\s+cells\s*$", text, re.M | re.S)
    if not hierarchy:
        raise Missing(f"{path}: design hierarchy")
    for name, body in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", text, re.M | re.S):
        if name == "design":
            continue
        # Yosys leaves out the cell count of a module that only holds submodules
        cells = re.search(r"^\s*(\d+)\s+cells\s*$", body, re.M)
        if cells:
            local = int(cells.group(1))
        elif re.search(r"^\s*\d+\s+submodules\s*$", body, re.M):
            local = 0
        else:
            raise Missing(f"{path}: cell count of {name}")
        macros = sum(int(m) for m in re.findall(r"^\s*(\d+)\s+fake\w+\s*$", body, re.M))
        flops = sum(int(m) for m in re.findall(r"^\s*(\d+)\s+\$_S?DFF\w*\s*$", body, re.M))
        children = []
        lines = body.splitlines()
        for index, line in enumerate(lines):
            listed = re.match(r"^\s*(\d+)\s+submodules\s*$", line)
            if not listed:
                continue
            for entry in lines[index + 1:]:
                child = re.match(r"^\s+(\d+)\s+(\S+)\s*$", entry)
                if not child:
                    break
                children += [child.group(2)] * int(child.group(1))
            if len(children) != int(listed.group(1)):
                raise Missing(f"{path}: submodule list of {name}")
        modules[name] = {
            "gates": local - macros,
            "macros": macros,
            "flops": flops,
            "children": children,
        }
    for name, module in modules.items():
        for child in module["children"]:
            if child not in modules:
                raise Missing(f"{path}: {child} below {name}")
    return modules, int(hierarchy.group(1))


def total(modules, name, key):
    children = modules[name]["children"]
    return modules[name][key] + sum(total(modules, child, key) for child in children)


def instance_path(name, top):
    """u_est.u_plt for erd_plt$erd_top.u_est.u_plt, and the top for the top module."""
    return name.split("$", 1)[1].split(".", 1)[1] if "$" in name else top


def choose_pieces(modules, name, limit, small, depth=0):
    """An instance within the limit is one piece. A larger one is split. Its children of
    at least the small size become pieces, and its own logic with the smaller children
    becomes one more piece that holds the others as blocks."""
    gates = total(modules, name, "gates")
    if gates <= limit:
        macros = total(modules, name, "macros")
        return [(depth, name, gates, macros, total(modules, name, "flops"), "whole")]
    module = modules[name]
    children = sorted(module["children"], key=lambda child: instance_path(child, ""))
    kept = [child for child in children if total(modules, child, "gates") < small]
    own = [name] + kept
    own_gates = module["gates"] + sum(total(modules, child, "gates") for child in kept)
    own_macros = module["macros"] + sum(total(modules, child, "macros") for child in kept)
    own_flops = module["flops"] + sum(total(modules, child, "flops") for child in kept)
    rows = []
    if own_gates or own_macros:
        kind = f"own logic and {len(kept)} small" if kept else "own logic"
        rows.append((depth, name, own_gates, own_macros, own_flops, kind))
    for child in children:
        if child not in own:
            rows += choose_pieces(modules, child, limit, small, depth + 1)
    return rows


def read_table(path):
    """Units, with module and pieces, from the table that pnr_pieces.py writes."""
    units, values = [], {}
    for line in read(path).splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^(\S+)\s*:=\s*(.*)$", line)
        if not match:
            raise Missing(f"{path}: unparsed line '{line}'")
        values[match.group(1)] = match.group(2).split()
    if "PNR_TABLE_UNITS" not in values:
        raise Missing(f"{path}: PNR_TABLE_UNITS")
    for unit in values["PNR_TABLE_UNITS"]:
        module, pieces = values.get(f"{unit}.module"), values.get(f"{unit}.pieces")
        if not module or not pieces:
            raise Missing(f"{path}: module or pieces of {unit}")
        units.append((unit, module[0], pieces))
    return units


def unit_figures(work, unit, module, nmax):
    """Figures of one routed unit and the reasons it fails, if any."""
    reports, logs = unit_dirs(work, unit, nmax)
    _, macros, _ = read_stat(f"{reports}/synth_stat.txt", module)
    sta = read_sta(f"{work}/{unit}.sta")
    drc = read_drc(f"{reports}/5_route_drc.rpt", f"{logs}/5_2_route.log")
    utilization = read_utilization(f"{logs}/6_report.json")

    problems = []
    final_cells, final_macros = int(sta["cells"]), int(sta["macros"])
    unrouted = int(sta["unrouted_nets"])
    if sta.get("unit") != module:
        problems.append(f"timing report is for {sta.get('unit')}")
    if final_macros != macros:
        problems.append(f"{final_macros} macros placed, {macros} synthesized")
    if unrouted or sta["design_is_routed"] != "1":
        problems.append(f"{unrouted} unrouted nets")
    if drc:
        problems.append(f"{drc} router DRC violations")
    for (corner, check), (wns, tns, failing) in sorted(
        (key, value) for key, value in sta.items() if isinstance(key, tuple)
    ):
        if wns < 0 or tns < 0 or failing:
            problems.append(f"{corner} {check} wns {wns:.1f} ps, {failing} failing endpoints")

    figures = {
        "cells": final_cells,
        "macros": final_macros,
        "util": utilization,
        "setup_wc": sta[("WC", "setup")][0],
        "hold_bc": sta[("BC", "hold")][0],
        "drc": drc,
        "unrouted": unrouted,
    }
    return figures, problems


def unit_result(work, unit, module, copies, nmax):
    figures, problems = unit_figures(work, unit, module, nmax)
    line = (
        f"{unit:{UNIT_WIDTH}s} {figures['cells']:7d} {figures['macros']:6d} {figures['util']:10.1f} "
        f"{figures['setup_wc']:13.1f} {figures['hold_bc']:12.1f} {figures['drc']:5d} "
        f"{figures['unrouted']:8d} {copies:6d}"
    )
    return line, problems, figures["cells"] * copies, figures["macros"] * copies


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--nmax", required=True)
    parser.add_argument("--out")
    parser.add_argument("--table", help="piece table of pnr_pieces.py, every unit is reported")
    parser.add_argument("--size", metavar="TOP", help="choose the pieces of TOP after synthesis")
    parser.add_argument("--limit", type=int, default=40000, help="largest piece in generic gates")
    parser.add_argument("--small", type=int, default=2000, help="smallest child laid out apart")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()

    if args.size:
        try:
            modules, cells = read_hierarchy(f"{args.work}/size/{args.size}.stat")
        except Missing as error:
            print(f"Missing: {error}")
            return 1
        top = args.size
        if top not in modules:
            print(f"Missing: {top} in {args.work}/size/{top}.stat")
            return 1
        rows = choose_pieces(modules, top, args.limit, args.small)
        print(f"Pieces of {top}, NMAX = {args.nmax}, generic gates before technology mapping")
        print(f"{'instance':34s} {'module':20s} {'gates':>7s} {'macros':>6s} {'flops':>6s}  piece")
        for depth, name, gates, macros, flops, kind in rows:
            label = "  " * depth + instance_path(name, top)
            print(f"{label:34s} {name.split('$')[0]:20s} {gates:7d} {macros:6d} {flops:6d}  {kind}")
        pieces = sum(gates + macros for _, _, gates, macros, _, _ in rows)
        print(f"\n{len(rows)} pieces, {pieces} cells with macros, {cells} in {top}")
        listed = sorted(args.units)
        chosen = sorted(instance_path(name, top) for _, name, _, _, _, _ in rows)
        if listed != chosen:
            print("FAIL: the piece list differs")
            print("  not chosen: " + " ".join(sorted(set(listed) - set(chosen))))
            print("  not listed: " + " ".join(sorted(set(chosen) - set(listed))))
            return 1
        if pieces != cells:
            print("FAIL: the pieces do not add up to the whole build")
            return 1
        large = [instance_path(name, top) for _, name, gates, _, _, _ in rows if gates > args.limit]
        if large:
            print(f"FAIL: above {args.limit} gates: " + " ".join(large))
            return 1
        return 0

    if not args.table:
        parser.error("--table is needed for the layout summary")
    try:
        units = read_table(args.table)
    except Missing as error:
        print(f"Missing: {error}")
        return 1
    unknown = sorted(set(args.units) - {unit for unit, _, _ in units})
    if unknown:
        print("Not in the piece table: " + " ".join(unknown))
        return 1

    lines = [
        f"Place and route, NMAX = {args.nmax}, ASAP7, 3125 ps clock, slack in ps",
        "",
        f"{'piece':{UNIT_WIDTH}s}   cells macros util (%) WNS setup WC  WNS hold BC"
        "   DRC unrouted copies",
    ]
    failed = []
    cells = macros = 0
    for unit, module, pieces in units:
        try:
            line, problems, unit_cells, unit_macros = unit_result(
                args.work, unit, module, len(pieces), args.nmax)
            cells += unit_cells
            macros += unit_macros
        except Missing as error:
            line = f"{unit:{UNIT_WIDTH}s} missing ({flow_stage(args.work, unit, args.nmax)})"
            problems = [f"missing or unparsed: {error}"]
        lines.append(line)
        failed += [f"{unit}: {problem}" for problem in problems]

    instances = sum(len(pieces) for _, _, pieces in units)
    lines += ["", f"{len(units)} layouts for {instances} pieces. The layouts read hold "
              f"{cells} cells and {macros} macros, counting every copy."]
    lines += [""] + (["FAIL"] + [f"  {problem}" for problem in failed] if failed else ["PASS"])
    text = "\n".join(lines) + "\n"
    if args.out:
        open(args.out, "w").write(text)
    sys.stdout.write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
