#!/usr/bin/env python3
"""Records finished acceptance and layout runs in their result tables, and checks every row."""

import argparse
import collections
import fnmatch
import os
import re
import socket
import subprocess
import sys
import tempfile
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [HERE, os.path.join(HERE, "..", "syn")]
import cpu_report  # noqa: E402
import pnr_summary  # noqa: E402

COLUMNS = {
    "accept": ["test", "verdict", "figure", "cpu_s", "commit", "part", "finished"],
    "pnr": ["unit", "verdict", "cells", "macros", "util_pct", "wns_setup_wc_ps", "wns_hold_bc_ps",
            "drc", "unrouted", "copies", "cpu_s", "commit", "part", "finished"],
}
TITLE = {
    "accept": "# Written by make accept-record (dv/result_table.py), one row per acceptance test",
    "pnr": "# Written by make pnr-record (dv/result_table.py), one row per layout unit",
}
COMMIT = re.compile(r"^[0-9a-f]{40}$")
NUMBER = re.compile(r"^-?\d+(\.\d+)?$")


class Refused(Exception):
    pass


def git(tree, *args, check=True):
    # No optional locks, so that reading a tree never rewrites its index
    result = subprocess.run(["git", "--no-optional-locks", "-C", tree, *args],
                            capture_output=True, text=True)
    if check and result.returncode != 0:
        raise Refused(f"git {' '.join(args)} in {tree}: {result.stderr.strip()}")
    return result


# Table file

def read_table(path, kind):
    """Rows by name, and the lines that do not parse."""
    rows, bad = {}, []
    if not os.path.exists(path):
        return rows, bad
    for number, line in enumerate(open(path).read().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.split("\t") == COLUMNS[kind]:
            continue
        fields = line.split("\t")
        row = dict(zip(COLUMNS[kind], fields))
        problem = None
        if len(fields) != len(COLUMNS[kind]):
            problem = f"{len(fields)} fields, {len(COLUMNS[kind])} expected"
        elif not COMMIT.match(row["commit"]):
            problem = f"commit '{row['commit']}'"
        elif row["verdict"] not in ("PASS", "FAIL"):
            problem = f"verdict '{row['verdict']}'"
        elif row["cpu_s"] != "-" and not NUMBER.match(row["cpu_s"]):
            problem = f"CPU seconds '{row['cpu_s']}'"
        elif kind == "pnr" and not all(NUMBER.match(value) for value in fields[2:10]):
            problem = "a figure is not a number"
        elif fields[0] in rows:
            problem = "second row of this name"
        if problem:
            bad.append((fields[0], f"line {number} does not parse ({problem})"))
        else:
            rows[fields[0]] = row
    return rows, bad


def write_table(path, kind, rows):
    lines = [TITLE[kind], "\t".join(COLUMNS[kind])]
    lines += ["\t".join(rows[name][column] for column in COLUMNS[kind]) for name in sorted(rows)]
    os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
    with open(path + ".tmp", "w") as table:
        table.write("\n".join(lines) + "\n")
    os.replace(path + ".tmp", path)


# Source sets

def accept_sources(patterns, test):
    for pattern in patterns:
        glob, paths = pattern.split("=", 1)
        if fnmatch.fnmatchcase(test, glob):
            return tuple(paths.split())
    raise Refused(f"no source set matches {test}")


def read_pieces(tree):
    """Module and parameters of every unit of a tree's piece table, and its NMAX."""
    values = {}
    for line in open(os.path.join(tree, "syn/pnr_pieces.mk")).read().splitlines():
        match = re.match(r"^(\S+)\s*:=\s*(.*)$", line)
        if match:
            values[match.group(1)] = match.group(2).split()
    units = {}
    for unit in values.get("PNR_TABLE_UNITS", []):
        params = values.get(f"{unit}.params", [])
        units[unit] = {
            "module": values[f"{unit}.module"][0],
            "params": [f"{key}={value}" for key, value in zip(params[::2], params[1::2])],
            "copies": len(values[f"{unit}.pieces"]),
        }
    return units, values["PNR_TABLE_NMAX"][0]


def piece_entry(tree, commit, unit):
    """Lines of one unit's entry in the piece table of a commit, with the table's NMAX."""
    text = git(tree, "show", f"{commit}:syn/pnr_pieces.mk", check=False).stdout
    return [line for line in text.splitlines()
            if line.startswith(f"{unit}.") or line.startswith("PNR_TABLE_NMAX")]


def pnr_sources(tree, slang, flow, unit, piece):
    """Flow settings, the unit's die settings and every RTL file that its module tree reads."""
    with tempfile.TemporaryDirectory() as folder:
        deps = os.path.join(folder, "deps.txt")
        command = [slang, "-q", "--compat=vcs", "--ignore-unknown-modules",
                   "--top", piece["module"], "-DSYNTHESIS", "-DERD_MACROS", "-f", "rtl/erd_top.f",
                   "--depfile-trim", "--Mall", deps]
        for param in piece["params"]:
            command += ["-G", param]
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(deps):
            raise Refused(f"slang failed on {piece['module']} in {tree}:\n{result.stderr}")
        rtl = open(deps).read().split()
    return tuple(flow) + (f"syn/pieces/{unit}.mk",) + tuple(sorted(set(rtl)))


def dirty(tree, paths):
    return git(tree, "status", "--porcelain", "--", *paths).stdout.splitlines()


def newest_source(tree, paths):
    """Time of the last commit or file change in a source set."""
    newest = int(git(tree, "log", "-1", "--format=%ct", "HEAD", "--", *paths).stdout.strip() or 0)
    for name in git(tree, "ls-files", "--", *paths).stdout.splitlines():
        path = os.path.join(tree, name)
        if os.path.exists(path):
            newest = max(newest, os.path.getmtime(path))
    return newest


def stamp(seconds):
    return time.strftime("%Y-%m-%dT%H:%MZ", time.gmtime(seconds))


# Record

class Recorder:
    """Checks each result against its tree before it becomes a row."""

    def __init__(self):
        self.heads, self.dirty, self.newest = {}, {}, {}
        self.refused, self.rejected = [], []

    def commit(self, tree, paths, result, name):
        if tree not in self.heads:
            self.heads[tree] = git(tree, "rev-parse", "HEAD").stdout.strip()
        key = (tree, paths)
        if key not in self.dirty:
            self.dirty[key] = dirty(tree, paths)
            self.newest[key] = newest_source(tree, paths)
        if self.dirty[key]:
            self.refused.append(f"{name}: uncommitted changes in {tree}: "
                                + ", ".join(line[3:] for line in self.dirty[key][:4]))
            return None
        if os.path.getmtime(result) < self.newest[key]:
            self.rejected.append(f"{name}: {result} is older than the last change of its sources "
                              f"({stamp(self.newest[key])})")
            return None
        return self.heads[tree]


def cpu_by_target(log):
    if not os.path.exists(log):
        return {}
    cpu, _ = cpu_report.read_log([log])
    return cpu


def record_accept(args):
    build = os.path.abspath(args.build)
    tree = git(build, "rev-parse", "--show-toplevel").stdout.strip()
    cpu = collections.defaultdict(float)
    for target, seconds in cpu_by_target(os.path.join(build, "cpu.log")).items():
        for name in cpu_report.tests_of(target):
            cpu[name] += seconds
    part = args.part or f"{socket.gethostname()}:{build}"
    recorder, rows, absent = Recorder(), {}, []
    for test in args.names:
        result = os.path.join(build, "results", test + ".result")
        if not os.path.exists(result):
            absent.append(test)
            continue
        commit = recorder.commit(tree, accept_sources(args.sources, test), result, test)
        if not commit:
            continue
        lines = (open(result).read().splitlines() + ["", ""])[:2]
        verdict = (lines[0].split() or [""])[0]
        if verdict not in ("PASS", "FAIL"):
            recorder.rejected.append(f"{test}: {result} does not begin with PASS or FAIL")
            continue
        rows[test] = {
            "test": test,
            "verdict": verdict,
            "figure": " ".join(lines[1].split()) or "-",
            "cpu_s": f"{cpu[test]:.1f}" if test in cpu else "-",
            "commit": commit,
            "part": part,
            "finished": stamp(os.path.getmtime(result)),
        }
    return finish_record(args, recorder, rows, absent, "no result")


def record_pnr(args):
    work = os.path.abspath(args.work)
    recorder, rows, absent = Recorder(), {}, []
    for unit in args.names:
        sta = os.path.join(work, unit + ".sta")
        if not os.path.exists(sta):
            absent.append(f"{unit} ({pnr_summary.flow_stage(work, unit, args.nmax)})")
            continue

        # The tree that ran is the one whose canonicalize script the flow read
        log = f"{pnr_summary.unit_dirs(work, unit, args.nmax)[1]}/1_1_yosys_canonicalize.log"
        text = open(log).read() if os.path.exists(log) else ""
        named = re.search(r"(/\S+)/syn/canonicalize\.tcl", text)
        if not named:
            recorder.rejected.append(f"{unit}: {log} names no source tree")
            continue
        tree = named.group(1)
        if not os.path.isfile(os.path.join(tree, "syn/pnr_pieces.mk")):
            recorder.rejected.append(f"{unit}: the flow ran on {tree}, which is not here")
            continue
        pieces, nmax = read_pieces(tree)
        if unit not in pieces or nmax != args.nmax:
            recorder.rejected.append(f"{unit}: no unit of the NMAX = {args.nmax} table in {tree}")
            continue
        try:
            module = pieces[unit]["module"]
            figures, problems = pnr_summary.unit_figures(work, unit, module, args.nmax)
        except pnr_summary.Missing as error:
            recorder.rejected.append(f"{unit}: unparsed result, {error}")
            continue
        paths = pnr_sources(tree, args.slang, args.flow.split(), unit, pieces[unit])
        commit = recorder.commit(tree, paths, sta, unit)
        if not commit:
            continue
        cpu_log = args.cpu_log or os.path.join(tree, "build/cpu.log")
        seconds = [value for target, value in cpu_by_target(cpu_log).items()
                   if os.path.normpath(os.path.join(tree, target)) == sta]
        for problem in problems:
            print(f"{unit}: {problem}")
        rows[unit] = {
            "unit": unit,
            "verdict": "FAIL" if problems else "PASS",
            "cells": str(figures["cells"]),
            "macros": str(figures["macros"]),
            "util_pct": f"{figures['util']:.1f}",
            "wns_setup_wc_ps": f"{figures['setup_wc']:.1f}",
            "wns_hold_bc_ps": f"{figures['hold_bc']:.1f}",
            "drc": str(figures["drc"]),
            "unrouted": str(figures["unrouted"]),
            "copies": str(pieces[unit]["copies"]),
            "cpu_s": f"{sum(seconds):.1f}" if seconds else "-",
            "commit": commit,
            "part": args.part or f"{socket.gethostname()}:{work}",
            "finished": stamp(os.path.getmtime(sta)),
        }
    return finish_record(args, recorder, rows, absent, "not finished")


def finish_record(args, recorder, rows, absent, label):
    if recorder.refused:
        print("Refused, nothing recorded. The run must be on a committed tree with clean sources:")
        print("\n".join("  " + line for line in recorder.refused))
        return 1
    table, bad = read_table(args.table, args.kind)
    bad = [(name, problem) for name, problem in bad if name not in rows]
    if bad:
        print(f"{args.table} has rows that do not parse, nothing recorded:")
        print("\n".join(f"  {name}: {problem}" for name, problem in bad))
        return 1
    replaced = sorted(set(rows) & set(table))
    table.update(rows)
    if rows:
        write_table(args.table, args.kind, table)
    print(f"{len(rows)} rows recorded in {args.table} ({len(replaced)} replaced)")
    for name in sorted(rows):
        row = rows[name]
        print(f"  {row['verdict']:4s} {name} {row['commit'][:10]} {row['cpu_s']} s CPU")
    if absent:
        listed = " ".join(absent[:8]) + (f" and {len(absent) - 8} more" if len(absent) > 8 else "")
        print(f"{label}, not recorded: {listed}")
    if recorder.rejected:
        print("Not recorded:")
        print("\n".join("  " + line for line in recorder.rejected))
        return 1
    return 0


# Summary

def failure(row):
    if "figure" in row:
        return row["figure"]
    return (f"WNS setup WC {row['wns_setup_wc_ps']} ps, hold BC {row['wns_hold_bc_ps']} ps, "
            f"DRC {row['drc']}, unrouted {row['unrouted']}, {row['macros']} macros")


def summarize(args):
    tree = git(".", "rev-parse", "--show-toplevel").stdout.strip()
    head = git(tree, "rev-parse", "HEAD").stdout.strip()
    rows, bad = read_table(args.table, args.kind)
    known = set()
    if args.known and os.path.exists(args.known):
        known = {line.strip() for line in open(args.known) if line.strip()}
    if args.kind == "pnr":
        pieces, _ = read_pieces(tree)

    currency = {}

    def stale_reason(row, paths):
        key = (row["commit"], paths)
        if key not in currency:
            if git(tree, "cat-file", "-e", row["commit"] + "^{commit}", check=False).returncode:
                currency[key] = f"commit {row['commit'][:10]} is not in this repository"
            else:
                # A layout reads only its own entry of the piece table, so a change to
                # another unit's entry leaves its row current
                table = "syn/pnr_pieces.mk"
                files = [path for path in paths if path != table]
                changed = git(tree, "diff", "--name-only", row["commit"], head, "--",
                              *files).stdout.split()
                if table in paths and piece_entry(tree, row["commit"], row["unit"]) != \
                        piece_entry(tree, head, row["unit"]):
                    changed.append(f"{table} ({row['unit']})")
                local = [line[3:] for line in dirty(tree, paths)]
                if changed:
                    more = f" and {len(changed) - 3} more" if len(changed) > 3 else ""
                    currency[key] = (f"sources differ from {row['commit'][:10]}: "
                                     + ", ".join(changed[:3]) + more)
                elif local:
                    currency[key] = "uncommitted changes: " + ", ".join(local[:3])
                else:
                    currency[key] = ""
        return currency[key]

    counts = collections.Counter()
    problems = [f"UNPARSED {name}: {problem}" for name, problem in bad]
    counts["unparsed"] = len(bad)
    parts = collections.defaultdict(lambda: {"rows": 0, "cpu": 0.0, "commits": set(), "dates": []})
    cells = macros = 0
    unparsed = {name for name, _ in bad}
    for name in args.names:
        row = rows.get(name)
        if not row:
            if name not in unparsed:
                counts["missing"] += 1
                problems.append(f"MISSING {name}")
            continue
        if row["verdict"] == "PASS":
            counts["passed"] += 1
            if name in known:
                print(f"PASS {name}, listed as a known failure")
        elif name in known:
            counts["known"] += 1
            print(f"KNOWN-FAIL {name} ({row['figure']})")
        else:
            counts["failed"] += 1
            problems.append(f"FAIL {name} ({failure(row)})")
        if args.kind == "accept":
            paths = accept_sources(args.sources, name)
        else:
            paths = pnr_sources(tree, args.slang, args.flow.split(), name, pieces[name])
            cells += int(row["cells"]) * int(row["copies"])
            macros += int(row["macros"]) * int(row["copies"])
        reason = stale_reason(row, paths)
        if reason:
            counts["not current"] += 1
            problems.append(f"NOT CURRENT {name}: {reason}")
        part = parts[row["part"]]
        part["rows"] += 1
        part["cpu"] += float(row["cpu_s"]) if row["cpu_s"] != "-" else 0.0
        part["commits"].add(row["commit"][:10])
        part["dates"].append(row["finished"])
    extra = sorted(set(rows) - set(args.names))
    if extra:
        print(f"{len(extra)} rows of names not in the list, ignored: " + " ".join(extra))

    # Failures first, the long list of missing rows last
    order = ("FAIL", "UNPARSED", "NOT CURRENT", "MISSING")
    problems.sort(key=lambda line: next(index for index, word in enumerate(order)
                                        if line.startswith(word)))
    print("\n".join(problems))
    print()
    known_text = f"{counts['known']} known failures, " if args.kind == "accept" else ""
    print(f"{len(args.names)} {'tests' if args.kind == 'accept' else 'units'}: "
          f"{counts['passed']} passed, {known_text}{counts['failed']} failed, "
          f"{counts['missing']} missing, {counts['unparsed']} unparsed, "
          f"{counts['not current']} not current on {head[:10]}")
    if args.kind == "pnr":
        print(f"The rows hold {cells} cells and {macros} macros, counting every copy.")
    print()
    print(f"{'part':48s} {'rows':>5s} {'CPU h':>7s}  commits, finished")
    for name, part in sorted(parts.items(), key=lambda item: min(item[1]["dates"])):
        dates = sorted(part["dates"])
        print(f"{name:48s} {part['rows']:5d} {part['cpu'] / 3600:7.2f}  "
              f"{' '.join(sorted(part['commits']))}, {dates[0]} to {dates[-1]}")
    total = sum(part["cpu"] for part in parts.values())
    print(f"{'total':48s} {sum(part['rows'] for part in parts.values()):5d} {total / 3600:7.2f}")
    failing = counts["failed"] + counts["missing"] + counts["unparsed"] + counts["not current"]
    print("\nFAIL" if failing else "\nPASS")
    return 1 if failing else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("record", "summary"))
    parser.add_argument("kind", choices=("accept", "pnr"))
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", help="build folder of an acceptance run")
    parser.add_argument("--sources", action="append", default=[],
                        help="PATTERN=PATHS, the sources of the tests that match, first match wins")
    parser.add_argument("--known", help="known failures, one test a line")
    parser.add_argument("--work", help="work folder of a layout run")
    parser.add_argument("--nmax", default="2048")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--flow", default="", help="flow settings of every layout unit")
    parser.add_argument("--cpu-log", help="CPU log of a layout run, build/cpu.log of its tree")
    parser.add_argument("--part", help="name of the run in the table, host and folder by default")
    parser.add_argument("names", nargs="*")
    args = parser.parse_intermixed_args()
    if any("=" not in pattern for pattern in args.sources):
        parser.error("--sources takes PATTERN=PATHS")
    try:
        if args.action == "summary":
            return summarize(args)
        return record_accept(args) if args.kind == "accept" else record_pnr(args)
    except Refused as error:
        print(f"result_table: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
