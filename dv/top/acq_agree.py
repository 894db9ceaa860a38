#!/usr/bin/env python3
"""Compares timing trials of the acquisition assembly with the same trials on the full top."""
import argparse
import pathlib
import sys


def read_block(path):
    trials = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 6 and fields[1] == "TRIAL" and fields[3] == "estimate":
            trials[fields[0]] = (fields[2], float(fields[4]))
        else:
            trials[fields[0] if fields else "?"] = ("error", None)
    return trials


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", type=pathlib.Path)
    parser.add_argument("guards", nargs="+")
    parser.add_argument("--blocks", nargs="+", required=True)
    args = parser.parse_args()

    missing = False
    rows = []
    for guard in args.guards:
        for block in args.blocks:
            sides = []
            for sim in ("acq", "full"):
                path = args.root / sim / f"g{guard}_{block}.txt"
                if not path.exists():
                    print(f"missing {path}")
                    missing = True
                    sides.append({})
                else:
                    sides.append(read_block(path))
            for name in sorted(set(sides[0]) | set(sides[1])):
                rows.append((guard, name, sides[0].get(name, ("missing", None)),
                             sides[1].get(name, ("missing", None))))

    print(f"{'trial':16} {'assembly':>18} {'full top':>18}  same")
    same = 0
    per_guard = {}
    for guard, name, small, full in rows:
        agree = small[0] in ("success", "fail") and small == full
        same += agree
        count = per_guard.setdefault(guard, [0, 0])
        count[0] += agree
        count[1] += 1
        def show(side):
            return side[0] if side[1] is None else f"{side[0]} {side[1]:.1f}"
        print(f"{name:16} {show(small):>18} {show(full):>18}  {'yes' if agree else 'NO'}")
    for guard, (agree, total) in per_guard.items():
        print(f"guard {guard}: {agree} of {total} trials give the same verdict and estimate")
    print(f"AGREE {same} of {len(rows)}")
    return 1 if missing or same != len(rows) or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
