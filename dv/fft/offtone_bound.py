#!/usr/bin/env python3
"""Best SQNR that any 16-bit block floating point output can reach on the off-bin tone windows."""

import argparse

import numpy as np

import fft_stimulus

SEEDS = range(1, 7)


def rounding_bound(reference):
    """SQNR of the reference spectrum rounded to 16-bit mantissas with the best common exponent.

    Rounding each bin to the nearest mantissa in range is the closest any output can come for
    one exponent, so the best exponent gives an upper bound for every 16-bit output of that
    window."""
    energy = np.sum(np.abs(reference) ** 2)
    low = -fft_stimulus.MANT_MAX - 1
    best = -np.inf
    for exponent in range(0, 32):
        scale = 2.0**exponent
        re = np.clip(np.round(reference.real / scale), low, fft_stimulus.MANT_MAX)
        im = np.clip(np.round(reference.imag / scale), low, fft_stimulus.MANT_MAX)
        error = np.sum(np.abs((re + 1j * im) * scale - reference) ** 2)
        best = max(best, 10 * np.log10(energy / error))
    return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sizes", nargs="*", default=list(fft_stimulus.SIZES))
    args = parser.parse_args()
    for size in args.sizes:
        mode = fft_stimulus.SIZES[size]
        bounds = []
        for seed in SEEDS:
            re, im = fft_stimulus.make_window(mode, "offtone", seed)
            bounds.append(rounding_bound(np.fft.fft(re + 1j * im)))
        listed = " ".join(f"{b:.2f}" for b in bounds)
        print(f"fft_sqnr_offtone_{size}: bound {min(bounds):.2f} dB (worst window), per window {listed}")


if __name__ == "__main__":
    main()
