#!/usr/bin/env python3
"""Stimulus and reference model for the equalizer unit test."""
import argparse
import sys

import numpy as np

OUT_FRAC = 9
OUT_MAX = 2047
CSI_MAX = 255
# Bound on the relative error of the CSI datapath before its final rounding.
# The mantissas of |H|^2 and boost^2 and the CSI ratio are truncated (2^-15,
# 2^-15 and 2^-16), and the Newton-Raphson reciprocal of boost^2 is low by at
# most about 3 * 2^-15, which sums to under 6 * 2^-15. We allow 2^-12.
CSI_REL_ERROR = 2.0**-12
BANKS = [
    # boost (Q2.14), CSI gain
    (21845, 40),
    (16384, 200),
]


def generate(path, seed, symbols):
    rng = np.random.default_rng(seed)
    rows = []
    for index in range(symbols):
        bank = int(rng.integers(0, 2))
        # Mostly short symbols so that several sit in the pipeline at once
        length = int(rng.choice([1, 2, 3, 5, 17, 40, 120]))
        boost = BANKS[bank][0] / 2**14
        for carrier in range(length):
            kind = rng.random()
            h_mag = 2 ** rng.uniform(0, 15)
            h = h_mag * np.exp(2j * np.pi * rng.random())
            h_re = int(np.clip(np.round(h.real), -32768, 32767))
            h_im = int(np.clip(np.round(h.imag), -32768, 32767))
            h_exp = int(rng.integers(-6, 12))
            if kind < 0.02:
                h_re, h_im = 0, 0
            h_val = complex(h_re, h_im) * 2.0**h_exp
            if kind < 0.1 or h_val == 0:
                # Arbitrary data, mostly saturating
                y_exp = int(rng.integers(-20, 20))
                y_re, y_im = (int(v) for v in rng.integers(-32768, 32768, 2))
            else:
                # Data around the output range (|X| up to 4.5 saturates)
                x = rng.uniform(0, 4.5) * np.exp(2j * np.pi * rng.random())
                y_true = x * h_val / boost
                y_norm = 2 ** rng.uniform(4, 14.9)
                y_exp = int(np.ceil(np.log2(max(abs(y_true), 1e-30) / y_norm)))
                y_exp = int(np.clip(y_exp, -32, 31))
                y = y_true / 2.0**y_exp
                y_re = int(np.clip(np.round(y.real), -32768, 32767))
                y_im = int(np.clip(np.round(y.imag), -32768, 32767))
            if kind > 0.98:
                y_re, y_im = 0, 0
            rows.append((y_re, y_im, y_exp, h_re, h_im, h_exp, carrier,
                         int(carrier == 0), int(carrier == length - 1),
                         bank, index))
    with open(path, "w") as f:
        f.write(f"{len(rows)}\n")
        for row in rows:
            f.write(" ".join(str(v) for v in row) + "\n")


def reference(row):
    y_re, y_im, y_exp, h_re, h_im, h_exp, _, _, _, bank, _ = row
    boost = BANKS[bank][0] / 2**14
    gain = BANKS[bank][1]
    h = complex(h_re, h_im) * 2.0**h_exp
    y = complex(y_re, y_im) * 2.0**y_exp
    if h == 0:
        return 0, 0, (0, 0), 0.0
    x = y * boost / h * 2**OUT_FRAC
    out_re = int(np.clip(np.floor(x.real + 0.5), -OUT_MAX - 1, OUT_MAX))
    out_im = int(np.clip(np.floor(x.imag + 0.5), -OUT_MAX - 1, OUT_MAX))
    return out_re, out_im, csi_range(gain * abs(h / boost) ** 2 / 2.0**36), abs(x)


def csi_round(value):
    return int(min(CSI_MAX, np.floor(value + 0.5)))


def csi_range(value):
    """CSI = min(255, round(value)), as the lowest and highest result the
    datapath may give. They differ only when a rounding step lies within the
    datapath error of the value, and the check is exact everywhere else."""
    margin = value * CSI_REL_ERROR
    return csi_round(value - margin), csi_round(value + margin)


def check(stim_path, out_path, result_path):
    rows = []
    with open(stim_path) as f:
        count = int(f.readline())
        for _ in range(count):
            rows.append(tuple(int(v) for v in f.readline().split()))
    outputs = []
    with open(out_path) as f:
        for line in f:
            outputs.append(tuple(int(v) for v in line.split()))
    errors = []
    if len(outputs) != len(rows):
        errors.append(f"{len(outputs)} beats out, {len(rows)} expected")
    worst_iq = 0
    worst_csi = 0
    saturated = 0
    csi_exact = 0
    csi_ties = 0
    csi_spread = set()
    for n, (row, out) in enumerate(zip(rows, outputs)):
        re, im, csi, carrier, first, last, tag_index, tag_bank = out
        ref_re, ref_im, (csi_low, csi_high), magnitude = reference(row)
        # One LSB, plus the relative precision of the 16-bit datapath, which
        # only shows on the unsaturated rail of a far out-of-range carrier
        tolerance = 1 + magnitude / 2**14
        if abs(ref_re) > OUT_MAX - 1 or abs(ref_im) > OUT_MAX - 1:
            saturated += 1
        csi_spread.add(csi_low // 32)
        worst_iq = max(worst_iq, abs(re - ref_re), abs(im - ref_im))
        worst_csi = max(worst_csi, csi_low - csi, csi - csi_high)
        if csi_low == csi_high:
            csi_exact += 1
        else:
            csi_ties += 1
        if (carrier, first, last) != row[6:9]:
            errors.append(f"beat {n}: carrier/first/last {carrier} {first} {last}, expected {row[6:9]}")
        if first and (tag_index, tag_bank) != (row[10], row[9]):
            errors.append(f"beat {n}: tag {tag_index}/{tag_bank}, expected {row[10]}/{row[9]}")
        if abs(re - ref_re) > tolerance or abs(im - ref_im) > tolerance:
            errors.append(f"beat {n}: X=({re},{im}), reference ({ref_re},{ref_im})")
        if not csi_low <= csi <= csi_high:
            expected = f"{csi_low}" if csi_low == csi_high else f"{csi_low} or {csi_high}"
            errors.append(f"beat {n}: CSI {csi}, reference {expected}")
    # The stimulus must reach saturation and most of the CSI range
    if saturated < len(rows) // 20:
        errors.append(f"only {saturated} saturated beats")
    if len(csi_spread) < 6:
        errors.append(f"CSI covers only {len(csi_spread)} of 8 octants")
    # A rounding step lies within the error band for at most 2 * 2^-12 * 255
    # of the unit interval, about 1/8, at the top of the range
    if csi_ties > len(rows) // 8:
        errors.append(f"only {csi_exact} of {len(rows)} CSI values checked exactly")
    summary = (f"{len(outputs)} beats, worst I/Q error {worst_iq} LSB, "
               f"worst CSI error {max(worst_csi, 0)} LSB outside the rounding band, "
               f"CSI exact on {csi_exact} beats and within the band on {csi_ties}, "
               f"{saturated} saturated")
    print(summary)
    for e in errors[:20]:
        print(e)
    with open(result_path, "w") as f:
        if errors:
            f.write(f"FAIL\n{errors[0]}\n")
        else:
            f.write(f"PASS\n{summary}\n")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    g = sub.add_parser("gen")
    g.add_argument("stim")
    g.add_argument("--seed", type=int, default=1)
    g.add_argument("--symbols", type=int, default=400)
    c = sub.add_parser("check")
    c.add_argument("stim")
    c.add_argument("out")
    c.add_argument("result")
    args = parser.parse_args()
    if args.cmd == "gen":
        generate(args.stim, args.seed, args.symbols)
    else:
        check(args.stim, args.out, args.result)
    return 0


if __name__ == "__main__":
    sys.exit(main())
