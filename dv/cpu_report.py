#!/usr/bin/env python3
"""Sums the CPU seconds of a make run by stage, from the log of dv/cpu_shell.sh."""
import argparse
import collections
import os
import re
import sys

STAGES = [
    ("lint and elaboration", r"/(lint|elab)/"),
    ("mutants", r"/mutants/"),
    ("formal", r"/formal/"),
    ("case generation", r"/gen/"),
    ("simulator builds", r"(/sim[^/]*/stamp|/build\.stamp|/fft/[^/]*\.build)$"),
    ("tests", r"/(results|top/acq)/"),
    ("coverage report", r"^cov-report$"),
]


def tests_of(target):
    """Tests a target belongs to."""
    match = re.search(r"/top/acq/(acq|full)/g(\d+)_(\d+)\.txt$", target)
    if match:
        if match.group(1) == "full":
            return ["acc_acq_4k_guard" + match.group(2)]
        return ["top_acq_4k_guard" + match.group(2)]
    match = re.search(r"/results/([^/]+)\.result$", target)
    return [match.group(1)] if match else []


def read_log(paths):
    cpu = collections.defaultdict(float)
    wall = collections.defaultdict(float)
    for path in paths:
        if not os.path.exists(path):
            print(f"missing {path}")
            return {}, {}
        with open(path) as log:
            for line in log:
                fields = line.rstrip("\n").split("\t")
                if len(fields) != 5 or fields[0] != "cpu":
                    continue
                cpu[fields[1]] += float(fields[3]) + float(fields[4])
                wall[fields[1]] += float(fields[2])
    return cpu, wall


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+")
    parser.add_argument("--top", type=int, default=25, help="largest targets to list")
    parser.add_argument("--tests", action="store_true", help="CPU seconds per test instead")
    parser.add_argument("--budget", type=float, help="CPU minutes the run should stay within")
    parser.add_argument("--limit", type=float, help="CPU minutes past which the run fails")
    args = parser.parse_args()
    cpu, wall = read_log(args.logs)
    if not cpu:
        print("no CPU records in " + " ".join(args.logs))
        return 1

    if args.tests:
        per_test = collections.defaultdict(float)
        for target, seconds in cpu.items():
            for name in tests_of(target):
                per_test[name] += seconds
        for name, seconds in sorted(per_test.items(), key=lambda item: -item[1]):
            print(f"{name}\t{seconds:.1f}")
        return 0

    totals = collections.OrderedDict((name, 0.0) for name, _ in STAGES)
    totals["other"] = 0.0
    for target, seconds in cpu.items():
        stage = next((name for name, pattern in STAGES if re.search(pattern, target)), "other")
        totals[stage] += seconds
    print(f"{'stage':24} {'CPU min':>8}")
    for stage, seconds in totals.items():
        print(f"{stage:24} {seconds / 60:8.1f}")
    print(f"{'total':24} {sum(totals.values()) / 60:8.1f}")
    print()
    print(f"{'largest targets':60} {'CPU s':>8} {'wall s':>8}")
    for target, seconds in sorted(cpu.items(), key=lambda item: -item[1])[:args.top]:
        print(f"{target:60} {seconds:8.1f} {wall[target]:8.1f}")

    total = sum(totals.values()) / 60
    if args.budget:
        print()
        print(f"CPU total {total:.1f} minutes against a budget of {args.budget:g} minutes")
    if args.limit and total > args.limit:
        print(f"FAIL the run took {total:.1f} CPU minutes, more than the limit of {args.limit:g}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
