#!/usr/bin/env python3
"""Collect the place-and-route results of every unit and fail on any violation."""

import argparse
import glob
import os
import re
import sys

STA_LINE = re.compile(
    r"^(WC|BC) (setup|hold) wns (-?[\d.]+|INF|-INF) tns (-?[\d.]+) failing (\d+)$"
)
STA_KEYS = ("cells", "macros", "cell_area", "signal_nets", "unrouted_nets", "design_is_routed")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")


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
    macros = sum(int(m) for m in re.findall(r"^\s*(\d+)\s+[\d.]+\s+fake\w+\s*$", text, re.M))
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


def read_times(log_dir):
    """Wall time of placement through routing, and of routing alone, in minutes."""
    total = route = 0.0
    peak = 0
    logs = sorted(glob.glob(f"{log_dir}/[2-6]_*.log"))
    if not any(os.path.basename(log).startswith("5_2_route") for log in logs):
        raise Missing(f"{log_dir}/5_2_route.log")
    for log in logs:
        match = ELAPSED.search(read(log))
        if not match:
            continue
        hours, minutes, seconds, memory = match.groups()
        elapsed = int(hours or 0) * 60 + int(minutes) + float(seconds) / 60
        total += elapsed
        if os.path.basename(log).startswith("5_"):
            route += elapsed
        peak = max(peak, int(memory))
    return total, route, peak / 1e6


def unit_dirs(work, unit, nmax):
    base = f"{work}/flow/%s/asap7/{unit}_{nmax}/base"
    return base % "reports", base % "logs"


def size_line(work, unit):
    """Generic gates, macros and flops of one unit before technology mapping."""
    path = f"{work}/size/{unit}.stat"
    text = read(path)
    cells = re.search(r"^\s*(\d+)\s+cells\s*$", text, re.M)
    if not cells:
        raise Missing(f"{path}: cell count")
    macros = sum(int(m) for m in re.findall(r"^\s*(\d+)\s+fake\w+\s*$", text, re.M))
    flops = sum(int(m) for m in re.findall(r"^\s*(\d+)\s+\$_S?DFF\w*\s*$", text, re.M))
    return int(cells.group(1)), macros, flops


def unit_result(work, unit, nmax):
    reports, logs = unit_dirs(work, unit, nmax)
    cells, macros, _ = read_stat(f"{reports}/synth_stat.txt", unit)
    sta = read_sta(f"{work}/{unit}.sta")
    drc = read_drc(f"{reports}/5_route_drc.rpt", f"{logs}/5_2_route.log")
    total, route, peak = read_times(logs)

    problems = []
    final_cells, final_macros = int(sta["cells"]), int(sta["macros"])
    final_area = float(sta["cell_area"])
    if sta.get("unit") != unit:
        problems.append(f"timing report is for {sta.get('unit')}")
    if final_macros != macros:
        problems.append(f"{final_macros} macros placed, {macros} synthesized")
    if int(sta["unrouted_nets"]) or sta["design_is_routed"] != "1":
        problems.append(f"{sta['unrouted_nets']} unrouted nets")
    if drc:
        problems.append(f"{drc} router DRC violations")
    for (corner, check), (wns, tns, failing) in sorted(
        (key, value) for key, value in sta.items() if isinstance(key, tuple)
    ):
        if wns < 0 or tns < 0 or failing:
            problems.append(f"{corner} {check} wns {wns:.1f} ps, {failing} failing endpoints")

    slack = []
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            wns, tns, _ = sta[(corner, check)]
            slack.append(f"{wns:7.1f} {tns:7.1f}")
    line = (
        f"{unit:9s} {cells:7d} {macros:4d} {final_cells:7d} {final_area:9.0f} "
        + " ".join(slack)
        + f" {drc:4d} {int(sta['unrouted_nets']):4d} {route:6.1f} {total:6.1f} {peak:5.1f}"
    )
    return line, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--nmax", required=True)
    parser.add_argument("--out")
    parser.add_argument("--size", action="store_true", help="cell count after synthesis only")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    if args.size:
        print(f"Generic gates before technology mapping, NMAX = {args.nmax}")
        print("unit              gates  macros  flops")
        try:
            sizes = {unit: size_line(args.work, unit) for unit in args.units}
        except Missing as error:
            print(f"Missing: {error}")
            return 1
        for unit, (cells, macros, flops) in sorted(sizes.items(), key=lambda item: item[1][0]):
            print(f"{unit:15s} {cells:8d} {macros:7d} {flops:6d}")
        return 0

    lines = [
        f"Place and route, NMAX = {args.nmax}, ASAP7, 3125 ps clock, slack in ps, times in minutes",
        "",
        "unit        synth macro   final  area um2  WC setup wns/tns  WC hold wns/tns"
        "  BC setup wns/tns  BC hold wns/tns  DRC open  route  total  GB",
    ]
    failed = []
    for unit in args.units:
        try:
            line, problems = unit_result(args.work, unit, args.nmax)
        except Missing as error:
            line, problems = f"{unit:9s} missing", [f"missing or unparsed: {error}"]
        lines.append(line)
        failed += [f"{unit}: {problem}" for problem in problems]

    lines += [""] + (["FAIL"] + [f"  {problem}" for problem in failed] if failed else ["PASS"])
    text = "\n".join(lines) + "\n"
    if args.out:
        open(args.out, "w").write(text)
    sys.stdout.write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
