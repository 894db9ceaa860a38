#!/usr/bin/env python3
"""Expected CSI of drained symbols, from the receiver-view pilots up to a given symbol."""

import argparse
import pathlib
import sys

import numpy as np

import genie

CSI_SCALE = 2.0 ** 36


def read_receiver_view(case_dir):
    """Carriers as the receiver takes them, per transmitted symbol, from genie.txt."""
    view = {}
    index = None
    rows = []
    with open(case_dir / "genie.txt") as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "S":
                if index is not None:
                    view[index] = np.array(rows)
                index = int(fields[1])
                rows = []
            else:
                rows.append(float(fields[6]) + 1j * float(fields[7]))
    if index is not None:
        view[index] = np.array(rows)
    return view


def read_dump(path):
    """Design CSI per transmitted symbol from a +CSI_DUMP file."""
    design = {}
    current = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "S":
                current = int(fields[2])
                design[current] = []
            else:
                design[current].append(float(fields[1]))
    return {index: np.array(values) for index, values in design.items()}


def extrapolated_estimate(grids, index, first, count, coefficients, shift):
    """As genie.estimate_channel, but a symbol past its latest pilot extends the line in time,
    with a negative weight on the older pilot."""
    positions = (count - 1) // shift + 1
    grid = np.zeros(positions, dtype=complex)
    for m in range(positions):
        latest = genie.latest_pilots(grids, index, first, shift * m)
        if not latest:
            continue
        older = (latest[0] - index) / 4.0
        if len(latest) == 1 or latest[0] - latest[1] != 4:
            grid[m] = grids[latest[0]][shift * m]
        else:
            grid[m] = older * grids[latest[1]][shift * m] + (1.0 - older) * grids[latest[0]][shift * m]
    carrier = np.arange(count)
    estimate = np.zeros(count, dtype=complex)
    for tap in range(genie.FIR_TAPS):
        source = np.clip(carrier // shift - 3 + tap, 0, positions - 1)
        estimate += coefficients[carrier % shift, tap] * grid[source]
    return estimate


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_dir", help="folder written by erd_gen.py")
    parser.add_argument("dump", help="file written by the testbench with +CSI_DUMP")
    parser.add_argument("last", type=int, help="last transmitted symbol whose pilots are held")
    parser.add_argument("symbols", type=int, nargs="+", help="transmitted symbols to check")
    parser.add_argument("--first", type=int, required=True, help="first symbol of the pilot history")
    parser.add_argument("--gain", type=int, default=0x40, help="CSI_GAIN (default 0x40)")
    args = parser.parse_args()

    case_dir = pathlib.Path(args.case_dir)
    params = genie.read_params(case_dir)
    symbols = genie.read_symbols(case_dir)
    genie.read_segments(case_dir, symbols, params)
    fir_set, programmed = genie.read_fir(case_dir)
    view = read_receiver_view(case_dir)
    design = read_dump(args.dump)
    by_index = {symbol["index"]: symbol for symbol in symbols}

    for index in args.symbols:
        symbol = by_index[index]
        count = len(symbol["values"])
        shift = int(symbol["sp_shift"])
        size = genie.FFT_SIZE[symbol["mode"]]
        coefficients = np.array(genie.linear_set(shift)) / genie.FIR_ONE if fir_set == 0 else programmed
        scale = (8.0 * size * params["amplitude"]) ** 2 * args.gain / CSI_SCALE
        print(f"sent {index}:")
        for name, last in ((f"pilots to {args.last}", args.last), ("pilots to s + 3", index + 3)):
            grids = {l: genie.pilot_grid(view[l], params, by_index[l], symbol["boost"])
                     for l in range(args.first, last + 1) if l in view}
            stated, _ = genie.estimate_channel(grids, index, args.first, count, coefficients, shift)
            extended = extrapolated_estimate(grids, index, args.first, count, coefficients, shift)
            for rule, estimate in (("stated", stated), ("extrap", extended)):
                expected = np.minimum(255.0, scale * np.abs(estimate) ** 2)
                line = f"  {name:16} {rule:6} mean {expected.mean():6.2f} spread {expected.std():5.2f}"
                if index in design:
                    measured = design[index]
                    line += (f", design mean {measured.mean():6.2f}, correlation "
                             f"{np.corrcoef(measured, expected)[0, 1]:.3f}")
                print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
