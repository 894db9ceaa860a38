#!/usr/bin/env python3
"""CP-OFDM stream with a timing offset, a carrier offset and noise for the erd_acq test."""
import argparse

import numpy as np


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stim", required=True)
    parser.add_argument("--args", required=True)
    parser.add_argument("--guard", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=int, default=900)
    parser.add_argument("--cfo", type=float, default=3.3)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--symbols", type=int, default=90)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    n, carriers = 2048, 1705
    ng = n >> (5 - args.guard)
    bins = (np.arange(carriers) - (carriers - 1) // 2) % n

    chunks = []
    for _ in range(args.symbols):
        spectrum = np.zeros(n, complex)
        spectrum[bins] = (rng.choice([-1, 1], carriers) + 1j * rng.choice([-1, 1], carriers)) / np.sqrt(2)
        body = np.fft.ifft(spectrum) * n / np.sqrt(carriers)
        chunks.append(np.concatenate([body[-ng:], body]))
    stream = np.concatenate(chunks)[args.offset:]
    index = np.arange(len(stream))
    stream = stream * np.exp(2j * np.pi * args.cfo * index / n)
    noise = (rng.standard_normal(len(stream)) + 1j * rng.standard_normal(len(stream))) / np.sqrt(2)
    stream = (stream + noise * 10 ** (-args.snr / 20)) * 2048

    with open(args.stim, "w") as f:
        for value in stream:
            f.write(f"{int(np.round(value.real))} {int(np.round(value.imag))}\n")
    with open(args.args, "w") as f:
        f.write(f"+guard={args.guard} +offset={args.offset} +cfo_micro={int(round(args.cfo * 1e6))}\n")


if __name__ == "__main__":
    main()
