#!/usr/bin/env python3
"""Worst-case SQNR per FFT size over every SQNR test run so far."""

import glob
import os
import sys


def main():
    root = sys.argv[1]
    rows = []
    for report in sorted(glob.glob(os.path.join(root, "fft_sqnr_*", "report.txt"))):
        test = os.path.basename(os.path.dirname(report))
        build = "NMAX=2048" if test.endswith("_n2k") else "NMAX=8192"
        by_size = {}
        with open(report) as f:
            for line in f:
                index, n, label, exponent, sqnr, error, clocks = line.split()
                by_size.setdefault(int(n), []).append((float(sqnr), label, int(clocks)))
        for n, values in sorted(by_size.items()):
            worst = min(values)
            mean = sum(v[0] for v in values) / len(values)
            clocks = max(v[2] for v in values)
            rows.append((test, build, n, len(values), worst[0], worst[1], mean, clocks))

    lines = ["test build size windows worst_db worst_window mean_db max_clocks"]
    for test, build, n, count, worst, label, mean, clocks in rows:
        lines.append(f"{test} {build} {n // 1024}K {count} {worst:.2f} {label} {mean:.2f} {clocks}")
    text = "\n".join(lines) + "\n"

    path = os.path.join(root, "sqnr_summary.txt")
    temporary = f"{path}.{os.getpid()}"
    with open(temporary, "w") as f:
        f.write(text)
    os.replace(temporary, path)
    print(text, end="")


if __name__ == "__main__":
    main()
