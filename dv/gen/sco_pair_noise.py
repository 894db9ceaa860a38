#!/usr/bin/env python3
"""Slope of the four-apart scattered-pilot products of a generated case, in ppm of SCO."""

import argparse

import numpy as np


def read_symbols(path):
    symbols = []
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            if fields[0] == "S":
                symbols.append([])
            else:
                symbols[-1].append([float(value) for value in fields])
    return [np.array(rows) for rows in symbols]


def wrap(angle):
    return (angle + np.pi) % (2 * np.pi) - np.pi


def step_slope(x, product):
    angle = np.angle(product)
    unwrapped = np.concatenate([[angle[0]], wrap(np.diff(angle))]).cumsum()
    return np.polyfit(x, unwrapped, 1)[0]


def line_slope(x, product, spacing, weighted=False):
    angle = np.angle(product)
    slope = np.angle(np.sum(product[1:] * np.conj(product[:-1]))) / spacing
    anchor = np.argmax(np.abs(product))
    line = angle[anchor] + slope * (x - x[anchor])
    weights = np.sqrt(np.abs(product)) if weighted else None
    return np.polyfit(x, line + wrap(angle - line), 1, w=weights)[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case folder written by erd_gen.py")
    parser.add_argument("--snr-db", type=float, default=25.0, help="Es/N0 of the added noise")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    params = dict(line.split() for line in open(args.case + "/params.txt"))
    fft_size = int(params["fft_size"])
    guard = int(params["guard_length"])
    spacing = int(params["sp_spacing"])
    centre = (int(params["carriers"]) - 1) // 2
    to_ppm = fft_size / (2 * np.pi * 4 * (fft_size + guard)) * 1e6

    # The channel of symbols.txt sits at the true timing, so every slope below is an error
    rng = np.random.default_rng(args.seed)
    carriers = []
    pilots = []
    for rows in read_symbols(args.case + "/symbols.txt"):
        kind = rows[:, 0]
        sent = rows[:, 1] + 1j * rows[:, 2]
        received = (rows[:, 3] + 1j * rows[:, 4]) * sent
        power = np.mean(np.abs(received[kind == 0]) ** 2)
        sigma = np.sqrt(power / 10 ** (args.snr_db / 10) / 2)
        received = received + sigma * (rng.standard_normal(len(sent)) + 1j * rng.standard_normal(len(sent)))
        scattered = np.nonzero(kind == 1)[0]
        carriers.append(scattered)
        pilots.append(received[scattered] / sent[scattered])

    # Per-symbol pairs (s, s - 4)
    pairs = {}
    for symbol in range(4, len(pilots)):
        common, new, old = np.intersect1d(carriers[symbol], carriers[symbol - 4], return_indices=True)
        pairs[symbol] = (common - centre, pilots[symbol][new] * np.conj(pilots[symbol - 4][old]))
    order = sorted(pairs)
    stepwise = np.array([step_slope(*pairs[s]) for s in order]) * to_ppm
    line = np.array([line_slope(*pairs[s], spacing) for s in order]) * to_ppm
    weighted = np.array([line_slope(*pairs[s], spacing, True) for s in order]) * to_ppm
    print("per symbol, ppm RMS: step unwrap %.1f, line unwrap %.1f, line unwrap weighted %.1f" % (
        np.sqrt(np.mean(stepwise ** 2)), np.sqrt(np.mean(line ** 2)), np.sqrt(np.mean(weighted ** 2))))
    print("per symbol, beyond 100 ppm: step unwrap %d, line unwrap %d of %d" % (
        np.sum(np.abs(stepwise) > 100), np.sum(np.abs(line) > 100), len(order)))

    # Mean of the slopes over a window, and the slope of the products summed over it
    for window in (8, 16, 32, 64):
        mean_slope = []
        summed_slope = []
        differential = []
        for start in range(order[0], order[-1] - window + 2, 4):
            members = range(start, start + window)
            mean_slope.append(np.mean([line[s - order[0]] for s in members]))
            sums = {}
            for s in members:
                x, product = pairs[s]
                if s % 4 not in sums:
                    sums[s % 4] = [x, np.zeros(len(product), complex)]
                sums[s % 4][1] += product
            summed_slope.append(np.mean([line_slope(x, total, spacing) for x, total in sums.values()]) * to_ppm)
            neighbours = sum(np.sum(total[1:] * np.conj(total[:-1])) for x, total in sums.values())
            differential.append(np.angle(neighbours) / spacing * to_ppm)
        print("window %2d symbols, ppm RMS: mean of slopes %.2f, slope of summed products %.2f, "
              "differential form %.2f" % (window, np.sqrt(np.mean(np.square(mean_slope))),
                                          np.sqrt(np.mean(np.square(summed_slope))),
                                          np.sqrt(np.mean(np.square(differential)))))


if __name__ == "__main__":
    main()
