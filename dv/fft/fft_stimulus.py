#!/usr/bin/env python3
"""Input windows and NumPy reference spectra for the erd_fft testbench."""

import argparse
import os
import zlib

import numpy as np

SIZES = {"2k": 0, "4k": 1, "8k": 2}
CARRIERS = {0: 1705, 1: 3409, 2: 6817}
FULL_RMS = 8192.0
SMALL_RMS = FULL_RMS / 32
TONE_AMPLITUDE = 32000.0
MANT_MAX = 32767


def fft_size(mode):
    return 2048 << mode


def quantize(x):
    re = np.clip(np.round(x.real), -MANT_MAX - 1, MANT_MAX)
    im = np.clip(np.round(x.imag), -MANT_MAX - 1, MANT_MAX)
    return re.astype(np.int64), im.astype(np.int64)


def ofdm(mode, rms, rng):
    n = fft_size(mode)
    k = CARRIERS[mode]
    centre = (k - 1) // 2
    levels = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10.0)
    spectrum = np.zeros(n, dtype=complex)
    bins = (np.arange(k) - centre) % n
    spectrum[bins] = levels[rng.integers(0, 4, k)] + 1j * levels[rng.integers(0, 4, k)]
    x = np.fft.ifft(spectrum)
    x *= rms / np.sqrt(np.mean(x.real**2 + x.imag**2) / 2)
    return quantize(x)


def tone(mode, rng, on_bin):
    n = fft_size(mode)
    frequency = rng.integers(0, n) + (0.0 if on_bin else rng.uniform(0.2, 0.8))
    phase = rng.uniform(0, 2 * np.pi)
    x = TONE_AMPLITUDE * np.exp(1j * (2 * np.pi * frequency * np.arange(n) / n + phase))
    return quantize(x)


def impulse(mode, rng):
    n = fft_size(mode)
    re = np.zeros(n, dtype=np.int64)
    im = np.zeros(n, dtype=np.int64)
    position = rng.integers(0, n)
    re[position] = rng.integers(-MANT_MAX, MANT_MAX + 1)
    im[position] = rng.integers(-MANT_MAX, MANT_MAX + 1)
    return re, im


def make_window(mode, kind, seed):
    rng = np.random.default_rng([mode, seed, zlib.crc32(kind.encode())])
    if kind == "ofdm":
        return ofdm(mode, FULL_RMS, rng)
    if kind == "small":
        return ofdm(mode, SMALL_RMS, rng)
    if kind == "tone":
        return tone(mode, rng, on_bin=True)
    if kind == "offtone":
        return tone(mode, rng, on_bin=False)
    if kind == "impulse":
        return impulse(mode, rng)
    raise ValueError(kind)


def plan(test, rng):
    """Window list of one test as (mode, kind, seed) tuples."""
    name = test.removesuffix("_n2k")
    size = name.rsplit("_", 1)[-1]
    if name.startswith("fft_sqnr_tone_"):
        mode = SIZES[size]
        return [(mode, kind, seed) for seed in range(1, 6) for kind in ("tone", "impulse")]
    if name.startswith("fft_sqnr_offtone_"):
        mode = SIZES[size]
        return [(mode, "offtone", seed) for seed in range(1, 7)]
    if name.startswith("fft_sqnr_"):
        mode = SIZES[size]
        return [(mode, kind, seed) for seed in range(1, 11) for kind in ("ofdm", "small")]
    if name.startswith("fft_stream_"):
        mode = SIZES[size]
        count = {0: 10, 1: 6, 2: 4}[mode]
        return [(mode, "ofdm", 100 + i) for i in range(count)]
    if name == "fft_mixed":
        return [(int(rng.integers(0, 3)), "ofdm", 200 + i) for i in range(16)]
    if name == "fft_mode_change_hold":
        return [(2, "ofdm", 500)] + [(0, "ofdm", 501 + i) for i in range(6)]
    if name == "fft_overrun":
        return [(1, "ofdm", 300 + i) for i in range(8)]
    if name == "fft_flush_release":
        return [(0, "ofdm", 600 + i) for i in range(5)]
    if name in ("fft_flush", "fft_reset"):
        modes = [2, 2, 2, 0, 1, 1, 0, 2, 0]
        return [(mode, "ofdm", 400 + i) for i, mode in enumerate(modes)]
    raise ValueError(test)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("out")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(zlib.crc32(args.test.encode()))
    windows = plan(args.test, rng)

    with open(os.path.join(args.out, "manifest.txt"), "w") as manifest:
        for index, (mode, kind, seed) in enumerate(windows):
            re, im = make_window(mode, kind, seed)
            reference = np.fft.fft(re + 1j * im)
            base = os.path.join(args.out, f"w{index:03d}")
            with open(base + ".in", "w") as f:
                f.writelines(f"{r & 0xFFFF:04x} {i & 0xFFFF:04x}\n" for r, i in zip(re, im))
            with open(base + ".ref", "w") as f:
                f.writelines(f"{x.real:.12e} {x.imag:.12e}\n" for x in reference)
            manifest.write(f"{index} {mode} {kind}_{seed} {base}\n")


if __name__ == "__main__":
    main()
