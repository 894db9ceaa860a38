#!/usr/bin/env python3
"""Merges the coverage data of a test run and reports rtl/ line and branch coverage."""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

GENERATED = ("rtl/fft/erd_fft_twiddle_rom.sv",)


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
            points.append((fields, int(count)))
    return points


def synthesis_off_regions(lines):
    regions = []
    depth = 0
    start = 0
    for number, text in enumerate(lines, 1):
        word = text.strip()
        if depth == 0 and word.startswith("`ifndef SYNTHESIS"):
            depth = 1
            start = number
        elif depth > 0 and word.startswith("`if"):
            depth += 1
        elif depth > 0 and word.startswith("`endif"):
            depth -= 1
            if depth == 0:
                regions.append((start, number))
    return regions


class Exclusions:
    """Lines of rtl/ taken out of the figures, each with its reason."""

    def __init__(self, path):
        self.lines = defaultdict(set)
        self.bins = {}
        self.entries = []
        self.problems = []
        self.notes = []
        if path is None:
            return
        for number, row in enumerate(open(path, encoding="utf-8"), 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            self.add(path, number, row)

    def add(self, path, number, row):
        where = f"{path}:{number}"
        if row.startswith("cover:"):
            name, _, reason = row[len("cover:"):].partition(" ")
            if not name or not reason.strip():
                self.problems.append(f"{where}: cover entry without a bin or a reason")
            else:
                self.bins[name] = reason.strip()
            return
        match = re.match(r'(\S+?):(\S+)\s+(?:"([^"]*)"\s+)?(.*)$', row)
        if not match or not match.group(4).strip():
            self.problems.append(f"{where}: entry without a location or a reason")
            return
        source, place, anchor, reason = match.groups()
        if not os.path.isfile(source):
            self.problems.append(f"{where}: {source} does not exist")
            return
        text = open(source, encoding="utf-8").read().split("\n")

        if place == "synthesis-off":
            regions = synthesis_off_regions(text)
            if not regions:
                self.problems.append(f"{where}: no `ifndef SYNTHESIS block in {source}")
                return
            for first, last in regions:
                self.lines[source].update(range(first, last + 1))
            label = ", ".join(f"{first}-{last}" for first, last in regions)
            self.entries.append((source, label, reason))
            return

        first, _, last = place.partition("-")
        if not first.isdigit() or (last and not last.isdigit()) or anchor is None:
            self.problems.append(f"{where}: expected file:line[-line] \"text\" reason")
            return
        first = int(first)
        length = int(last) - first if last else 0

        # An edit above the lines moves them, so we follow the anchor text
        if not (first <= len(text) and anchor in text[first - 1]):
            found = [i for i, line in enumerate(text, 1) if anchor in line]
            if len(found) != 1:
                self.problems.append(f"{where}: \"{anchor}\" not found exactly once in {source}")
                return
            self.notes.append(f"{where}: \"{anchor}\" moved from line {first} to {found[0]}")
            first = found[0]
        self.lines[source].update(range(first, first + length + 1))
        label = f"{first}-{first + length}" if length else str(first)
        self.entries.append((source, label, reason))

    def covers(self, source, line):
        return line in self.lines.get(source, ())


class Figures:
    def __init__(self):
        self.lines = [0, 0]
        self.branches = [0, 0]

    def add(self, other):
        for mine, theirs in ((self.lines, other.lines), (self.branches, other.branches)):
            mine[0] += theirs[0]
            mine[1] += theirs[1]

    @staticmethod
    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    def row(self, name):
        return (f"{name:<34} {self.lines[0]:>6}/{self.lines[1]:<6} {self.percent(self.lines):6.1f}%"
                f"   {self.branches[0]:>6}/{self.branches[1]:<6} {self.percent(self.branches):6.1f}%")


def rtl_coverage(points, exclusions):
    """Returns per-file line hits and branch hits, merged over every instance."""
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    for fields, count in points:
        source = fields.get("f", "")
        kind = fields.get("t")
        if not source.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        line = int(fields["l"])
        if "S" in fields:
            span = parse_ranges(fields["S"])
        else:
            span = set() if kind == "branch" else {line}
        for number in span:
            if not exclusions.covers(source, number):
                line_hits[source][number] = line_hits[source].get(number, 0) + count
        if kind == "branch" and not exclusions.covers(source, line):
            key = (line, int(fields.get("n", 0)), fields.get("o", ""))
            branch_hits[source][key] = branch_hits[source].get(key, 0) + count
    return line_hits, branch_hits


def file_figures(line_hits, branch_hits):
    figures = {}
    for source in sorted(set(line_hits) | set(branch_hits)):
        entry = Figures()
        lines = line_hits.get(source, {})
        branches = branch_hits.get(source, {})
        entry.lines = [sum(1 for n in lines.values() if n), len(lines)]
        entry.branches = [sum(1 for n in branches.values() if n), len(branches)]
        figures[source] = entry
    return figures


def uncovered_runs(line_hits, branch_hits):
    """Groups missed lines of a file into runs, allowing small gaps of lines without points."""
    runs = []
    for source, lines in line_hits.items():
        missed = sorted(n for n, count in lines.items() if not count)
        known = sorted(lines)
        run = []
        for number in missed:
            if run and any(run[-1] < other < number and lines[other] for other in known):
                runs.append((source, run))
                run = []
            run.append(number)
        if run:
            runs.append((source, run))
    for source, branches in branch_hits.items():
        for (line, _, kind), count in branches.items():
            if not count and not line_hits.get(source, {}).get(line) == 0:
                runs.append((source, [line], kind))
    return runs


def covergroups(points):
    bins = defaultdict(dict)
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h", "")
        parts = name.split(".")
        group = ".".join(parts[-3:-1]) if len(parts) >= 3 else name
        bins[group][name] = bins[group].get(name, 0) + count
    return bins


def bin_hits(files):
    """Hits of every cover bin per data file, keyed by group.point.bin."""
    hits = defaultdict(dict)
    for label, path in files:
        for group, names in covergroups(read_points(path)).items():
            for name, count in names.items():
                key = f"{group}.{name.split('.')[-1]}"
                hits[key][label] = hits[key].get(label, 0) + count
    return hits


def cover_points(points, per_test, accepted, exclusions, failures, targets=True):
    """Every bin with its hits and the runs that hit it. An empty bin needs an exclusion."""
    report = []
    groups = covergroups(points)
    if not groups:
        failures.append("no cover points in the data")
    for group in sorted(groups):
        hit = sum(1 for n in groups[group].values() if n)
        report.append(f"  {group:<30} {hit:>4}/{len(groups[group])}")
        for name in sorted(groups[group]):
            key = f"{group}.{name.split('.')[-1]}"
            count = groups[group][name]
            tests = sorted(label for label, n in per_test.get(key, {}).items() if n)
            runs = sorted(label for label, n in accepted.get(key, {}).items() if n)
            line = f"      {name.split('.')[-1]:<28} {count:>10}"
            if tests:
                shown = ", ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
                line += f"  CI: {shown}"
            if runs:
                line += f"  accept: {', '.join(runs[:4])}" + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
            if not count:
                reason = exclusions.bins.get(key)
                if reason:
                    line += f"  excluded: {reason}"
                else:
                    if targets:
                        failures.append(f"cover bin {key} is empty and has no exclusion")
                    line += "  EMPTY"
            report.append(line)
    for key in sorted(exclusions.bins):
        group, _, _ = key.rpartition(".")
        if not any(f"{name_group}.{name.split('.')[-1]}" == key
                   for name_group in groups for name in groups[name_group]):
            failures.append(f"cover exclusion {key} names no bin in the data")
    return report


def merge(files, merged, failures):
    if not files:
        failures.append(f"no coverage data for {os.path.basename(merged)}")
        return []
    status = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            capture_output=True, text=True)
    if status.returncode != 0 or not os.path.isfile(merged):
        failures.append("verilator_coverage merge failed: " + status.stderr.strip()[-400:])
        return []
    return read_points(merged)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--map", action="append", default=[],
                        help="TEST_REGEX=GLOB for tests whose data is not named after the test")
    parser.add_argument("--skipped", nargs="*", default=[],
                        help="tests left out of the run on purpose")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--accept-build", default=None,
                        help="build folder of a make accept run, whose cover data is shown too")
    parser.add_argument("--accept", nargs="*", default=[], help="acceptance tests")
    parser.add_argument("--figures-only", action="store_true",
                        help="report a partial test set: no coverage target and no empty-bin check")
    args = parser.parse_args()

    build = args.build
    known = set()
    if os.path.isfile(args.known):
        known = {line.strip() for line in open(args.known) if line.strip()}
    failures = []
    report = []

    # Collect the data of every test, and count only the tests that pass
    data_files = []
    all_files = []
    left_out = []
    labelled = []
    for test in args.tests:
        result = os.path.join(build, "results", test + ".result")
        verdict = ""
        if os.path.isfile(result):
            with open(result) as handle:
                verdict = (handle.readline().split() or [""])[0]
        files = [path for path in (os.path.join(build, "results", test + ".dat"),
                                   os.path.join(build, "top", "coverage", test + ".dat"))
                 if os.path.isfile(path)]
        for rule in args.map:
            pattern, _, spec = rule.partition("=")
            match = re.fullmatch(pattern, test)
            if match:
                files += sorted(glob.glob(os.path.join(build, match.expand(spec))))
        all_files += files
        if verdict != "PASS":
            left_out.append(f"{test} ({verdict or 'no result'})")
            if test not in known:
                failures.append(f"test {test} did not pass")
            continue
        if not files:
            failures.append(f"test {test} passed but wrote no coverage data")
            continue
        data_files += files
        labelled += [(test, path) for path in files]

    # Merge
    merged = os.path.join(build, "merged.dat")
    points = merge(data_files, merged, failures)
    if points:
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(build, "annotate"),
                        "--annotate-min", "1", merged], capture_output=True, text=True)
        subprocess.run(["verilator_coverage", "--write-info", os.path.join(build, "merged.info"),
                        merged], capture_output=True, text=True)
    # The data of every test is the merge of the passing tests plus the failing ones, so
    # only the failing tests' files are added to it
    failing_files = [path for path in all_files if path not in data_files]
    if not failing_files:
        all_points = points
    elif points:
        all_points = merge([merged] + failing_files, os.path.join(build, "merged_all.dat"), failures)
    else:
        all_points = merge(all_files, os.path.join(build, "merged_all.dat"), failures)

    exclusions = Exclusions(args.exclusions)
    failures += ["exclusion " + problem for problem in exclusions.problems]
    line_hits, branch_hits = rtl_coverage(points, exclusions)
    raw = Figures()
    for entry in file_figures(*rtl_coverage(points, Exclusions(None))).values():
        raw.add(entry)
    figures = file_figures(line_hits, branch_hits)

    # Per unit and per file
    units = defaultdict(Figures)
    total = Figures()
    without_generated = Figures()
    for source, entry in figures.items():
        units[source.split("/")[1]].add(entry)
        total.add(entry)
        if source not in GENERATED:
            without_generated.add(entry)

    header = f"{'':<34} {'lines':^21}   {'branches':^21}"
    report.append(f"Coverage of rtl/ over {len(data_files)} data files "
                  f"from {len(args.tests) - len(left_out)} of {len(args.tests)} tests")
    report.append("")
    report.append(header)
    for unit in sorted(units):
        report.append(units[unit].row(unit))
    report.append(total.row("overall"))
    report.append(without_generated.row("overall without twiddle ROM"))
    report.append(raw.row("overall before exclusions"))
    everything = Figures()
    for entry in file_figures(*rtl_coverage(all_points, exclusions)).values():
        everything.add(entry)
    report.append(everything.row("overall with failing tests"))
    report.append("")
    report.append(header)
    for source, entry in figures.items():
        report.append(entry.row(source[4:]))
    missing = sorted(set(f for f in open(os.path.join("rtl", "erd_top.f")).read().split()
                         if f.startswith("rtl/")) - set(figures))
    if missing:
        report.append("")
        report.append("Listed in rtl/erd_top.f but without coverage points: " + ", ".join(missing))

    # Largest uncovered areas
    runs = uncovered_runs(line_hits, branch_hits)
    runs.sort(key=lambda run: (-len(run[1]), run[0], run[1][0]))
    report.append("")
    report.append("Largest uncovered areas")
    for run in runs[:40]:
        source, lines = run[0], run[1]
        span = f"{lines[0]}-{lines[-1]}" if len(lines) > 1 else str(lines[0])
        text = open(source).read().split("\n")[lines[0] - 1].strip()
        if len(run) == 3:
            what = f"branch {run[2]}"
        else:
            what = f"{len(lines)} line" + ("s" if len(lines) > 1 else "")
        report.append(f"  {source}:{span}  {what}  {text[:70]}")

    # Cover points of the top-level testbench, with the runs that hit each bin. Acceptance
    # runs are shown when their data is there, and never fill a bin of the CI figure.
    accepted = {}
    if args.accept_build:
        accept_files = []
        for test in args.accept:
            result = os.path.join(args.accept_build, "results", test + ".result")
            path = os.path.join(args.accept_build, "top", "coverage", test + ".dat")
            if os.path.isfile(result) and open(result).read().startswith("PASS") and os.path.isfile(path):
                accept_files.append((test, path))
        accepted = bin_hits(accept_files)
        report.append("")
        report.append(f"Acceptance runs with cover data: {len(accept_files)} of {len(args.accept)}")
    report.append("")
    report.append("Cover points of the top-level testbench, passing tests (bins covered/total)")
    report += cover_points(points, bin_hits(labelled), accepted, exclusions, failures,
                           not args.figures_only)
    groups = covergroups(all_points)
    report.append("")
    report.append("Cover points, every test, failing ones too (bins covered/total)")
    for group in sorted(groups):
        hit = sum(1 for n in groups[group].values() if n)
        report.append(f"  {group:<30} {hit:>4}/{len(groups[group])}")

    # Exclusions and tests left out
    report.append("")
    report.append(f"Exclusions applied: {len(exclusions.entries)}")
    for source, label, reason in exclusions.entries:
        report.append(f"  {source}:{label}  {reason[:80]}")
    for note in exclusions.notes:
        report.append(f"  {note}")
    if left_out:
        report.append("Tests left out of the merge: " + ", ".join(left_out))
    if args.skipped:
        report.append("Tests not run for coverage: " + ", ".join(args.skipped))

    # Verdict
    if not total.lines[1]:
        failures.append("no line coverage points in the data (tests built without COVERAGE=1?)")
    for name, pair in (("line", total.lines), ("branch", total.branches)):
        if not args.figures_only and Figures.percent(pair) < args.min:
            failures.append(f"overall {name} coverage {Figures.percent(pair):.1f}% is below {args.min:g}%")
    report.append("")
    if failures:
        report += ["FAIL " + failure for failure in failures]
    else:
        report.append(f"PASS line {Figures.percent(total.lines):.1f}%, "
                      f"branch {Figures.percent(total.branches):.1f}%")

    text = "\n".join(report) + "\n"
    with open(os.path.join(build, "summary.txt"), "w") as summary:
        summary.write(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
