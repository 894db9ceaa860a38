#!/usr/bin/env python3
"""Collect the synthesis statistics and slow-corner timing into one summary."""

import argparse
import re
import sys


def read_stat(path):
    """Cell count, area and macro use from the Yosys stat report."""
    text = open(path).read()
    cells = re.findall(r"^\s*(\d+)\s+[\d.E+-]+\s+cells\s*$|Number of cells:\s+(\d+)", text, re.M)
    area = re.findall(r"Chip area for (?:top )?module '\\?erd_top':\s+([\d.]+)", text)
    macros = {}
    for match in re.finditer(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?(fake\w+)\s*$", text, re.M):
        macros[match.group(2)] = macros.get(match.group(2), 0) + int(match.group(1))
    if not cells or not area:
        return None
    total = max(int(a or b) for a, b in cells)
    return total, float(area[-1]), macros


def read_macro_area(lef_dir, names):
    """Macro footprints in um2 from their LEF files."""
    areas = {}
    for name in names:
        text = open(f"{lef_dir}/{name}.lef").read()
        match = re.search(r"SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", text)
        areas[name] = float(match.group(1)) * float(match.group(2))
    return areas


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--sta", required=True)
    parser.add_argument("--check", required=True)
    parser.add_argument("--lef-dir", required=True)
    parser.add_argument("--nmax", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    missing = []
    lines = [f"erd_top, NMAX = {args.nmax}, ASAP7 slow corner, 3125 ps clock", ""]

    # Wrapper check
    check = [l for l in open(args.check).read().splitlines() if l.startswith(("PASS", "FAIL"))]
    if check:
        lines.append(f"Macro wrapper check: {check[-1]}")
    else:
        missing.append("macro wrapper check")

    # Size
    stat = read_stat(args.stat)
    if stat is None:
        missing.append("cell count and area")
    else:
        cells, area, macros = stat
        macro_count = sum(macros.values())
        if macro_count == 0:
            missing.append("macros")
        sizes = read_macro_area(args.lef_dir, macros)
        macro_area = sum(count * sizes[name] for name, count in macros.items())
        lines.append(f"Cells: {cells - macro_count} standard cells and {macro_count} macros")
        lines.append(f"Area: {area:.0f} um2 from Liberty, macro footprint {macro_area:.0f} um2 from LEF")
        for name, count in sorted(macros.items()):
            lines.append(f"  {name}: {count}")

    # Timing
    sta = {}
    paths = []
    units = []
    for line in open(args.sta).read().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "path":
            paths.append(fields[1:])
        elif fields[0] == "unit":
            units.append(fields[1:])
        else:
            sta[fields[0]] = fields[1]
    for key in ("wns", "tns", "violating_endpoints"):
        if key not in sta:
            missing.append(f"timing {key}")
    if not paths:
        missing.append("worst paths")
    if not units:
        missing.append("per-unit paths")

    if "wns" in sta:
        lines.append(
            f"Worst setup slack: {sta['wns']} ps, total negative slack {sta.get('tns')} ps, "
            f"{sta.get('violating_endpoints')} failing endpoints"
        )
    if "reset" in sta:
        lines.append(f"Reset paths, not timed before placement: worst slack {sta['reset']} ps")

    lines += ["", "Worst path into each unit (slack ps, logic depth, start unit)"]
    for unit, slack, depth, start_unit, start, end in units:
        lines.append(f"  {unit:5s} {slack:>7s} {depth:>4s}  from {start_unit:5s} {start} -> {end}")

    lines += ["", "Ten worst paths (slack ps, logic depth, start and end unit)"]
    for slack, depth, start_unit, end_unit, start, end in paths:
        lines.append(f"  {slack:>7s} {depth:>4s}  {start_unit:5s} -> {end_unit:5s} {start} -> {end}")

    if missing:
        lines += ["", "Missing: " + ", ".join(missing)]

    text = "\n".join(lines) + "\n"
    open(args.out, "w").write(text)
    sys.stdout.write(text)
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
