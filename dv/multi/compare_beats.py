#!/usr/bin/env python3
"""Compare the output beats of two four-branch runs, branch by branch."""

import argparse
import pathlib
import sys


def read_beats(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def first_difference(left, right):
    for position, (a, b) in enumerate(zip(left, right)):
        if a != b:
            return position
    return None if len(left) == len(right) else min(len(left), len(right))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reference", help="dump prefix of the run without the scan")
    parser.add_argument("scan", help="dump prefix of the run with the scan")
    parser.add_argument("--same", default="0,2,3", help="branches whose beats must be identical")
    parser.add_argument("--differ", default="1", help="branches whose beats must differ")
    parser.add_argument("--min-headers", type=int, default=10, help="headers each branch must carry")
    args = parser.parse_args()

    failures = []
    notes = []
    for role, branches in (("same", args.same), ("differ", args.differ)):
        for branch in [int(item) for item in branches.split(",") if item]:
            paths = [pathlib.Path(f"{prefix}_branch{branch}.txt") for prefix in (args.reference, args.scan)]
            missing = [str(path) for path in paths if not path.is_file()]
            if missing:
                failures.append(f"branch {branch}: no dump {' '.join(missing)}")
                continue
            reference, scan = (read_beats(path) for path in paths)
            headers = sum(1 for beat in reference if beat[2] == "1")
            if headers < args.min_headers:
                failures.append(f"branch {branch}: {headers} headers in the reference run")
            difference = first_difference(reference, scan)

            # Cycle, data, TUSER and TLAST of every accepted beat
            if role == "same" and difference is not None:
                shown = [" ".join(beats[difference]) if difference < len(beats) else "end"
                         for beats in (reference, scan)]
                failures.append(f"branch {branch}: beat {difference} differs ({shown[0]} against {shown[1]})")
            elif role == "differ" and difference is None:
                failures.append(f"branch {branch}: the scan left its output unchanged")
            else:
                notes.append(f"branch {branch} {'identical' if difference is None else 'differs'} "
                             f"({len(reference)} beats, {headers} headers)")

    if failures:
        print("RESULT FAIL " + "; ".join(failures))
        return 1
    print("RESULT PASS " + ", ".join(notes))
    return 0


if __name__ == "__main__":
    sys.exit(main())
