#!/usr/bin/env python3
"""Floating-point OFDM receiver with genie timing, frequency, sampling clock and channel."""

import argparse
import json
import pathlib
import sys

import numpy as np

FFT_SIZE = {0: 2048, 1: 4096, 2: 8192}


def read_params(case_dir):
    params = {}
    with open(case_dir / "params.txt") as handle:
        for line in handle:
            key, value = line.split()
            params[key] = float(value)
    return params


def read_symbols(case_dir):
    symbols = []
    with open(case_dir / "symbols.txt") as handle:
        lines = handle.read().splitlines()
    row = 0
    while row < len(lines):
        fields = lines[row].split()
        mode = int(fields[2])
        count = {0: 1705, 1: 3409, 2: 6817}[mode]
        block = np.loadtxt(lines[row + 1:row + 1 + count], ndmin=2)
        symbols.append({"index": int(fields[1]), "mode": mode, "guard": int(fields[3]),
                        "boundary": float(fields[4]), "useful": float(fields[5]),
                        "kinds": block[:, 0].astype(int), "values": block[:, 1] + 1j * block[:, 2],
                        "channel": block[:, 3] + 1j * block[:, 4]})
        row += 1 + count
    return symbols


def read_stream(case_dir):
    rails = np.loadtxt(case_dir / "input.txt", dtype=np.int64, ndmin=2)
    stream = rails[:, 0] + 1j * rails[:, 1]
    with open(case_dir / "dropouts.txt") as handle:
        gaps = [[int(field) for field in line.split()] for line in handle if line.strip()]
    for position, length in sorted(gaps, reverse=True):
        stream = np.concatenate([stream[:position], np.zeros(length), stream[position:]])
    return stream


def sample_at(stream, positions, half=32, cutoff=0.4, beta=9.0):
    """Windowed-sinc interpolation; integer positions are read directly."""
    if np.allclose(positions, np.round(positions), atol=1e-9, rtol=0):
        return stream[np.round(positions).astype(np.int64)]
    taps = np.arange(-half + 1, half + 1)
    base = np.floor(positions).astype(np.int64)
    distance = (positions - base)[:, None] - taps[None, :]
    window = np.i0(beta * np.sqrt(np.clip(1.0 - (distance / half) ** 2, 0.0, None))) / np.i0(beta)
    kernel = 2 * cutoff * np.sinc(2 * cutoff * distance) * window
    index = np.clip(base[:, None] + taps[None, :], 0, len(stream) - 1)
    return (stream[index] * kernel).sum(axis=1)


def prbs_reference(count, poly, seed, boost):
    """Pilot values from the recurrence w(k+11) = xor of the taps that POLY selects."""
    bits = [(seed >> i) & 1 for i in range(11)]
    taps = [i for i in range(11) if (poly >> i) & 1]
    while len(bits) < count:
        k = len(bits) - 11
        bits.append(sum(bits[k + i] for i in taps) & 1)
    return boost * (1.0 - 2.0 * np.array(bits[:count]))


def equalize(stream, params, symbol):
    size = FFT_SIZE[symbol["mode"]]
    rate = 1.0 + params["sco_ppm"] * 1e-6
    useful_tx = symbol["useful"] * 2.0 / rate
    tx_positions = np.round(useful_tx) + np.arange(2 * size)
    window = sample_at(stream, tx_positions * rate)
    cycles = params["cfo_hz"] * params["period_us"] * 1e-6 / 2.0
    window = window * np.exp(-2j * np.pi * cycles * tx_positions)
    spectrum = np.fft.fft(window) / (2 * size)
    count = len(symbol["values"])
    bins = (np.arange(count) - (count - 1) // 2) % (2 * size)
    return spectrum[bins] / symbol["channel"]


def run(case_dir):
    case_dir = pathlib.Path(case_dir)
    params = read_params(case_dir)
    symbols = read_symbols(case_dir)
    stream = read_stream(case_dir)
    boost = params["boost_q14"] / 16384.0

    signal = 0.0
    error = 0.0
    expected_error = 0.0
    noise = 10 ** (-params["snr_db"] / 10)
    data_carriers = 0
    pilot_value_errors = 0
    pilot_sign_errors = 0
    per_symbol = []
    with open(case_dir / "genie.txt", "w") as handle:
        for symbol in symbols:
            equalized = equalize(stream, params, symbol)
            data = symbol["kinds"] == 0
            symbol_error = np.sum(np.abs(equalized[data] - symbol["values"][data]) ** 2)
            symbol_signal = np.sum(np.abs(symbol["values"][data]) ** 2)
            per_symbol.append(10 * np.log10(symbol_signal / symbol_error))
            signal += symbol_signal
            error += symbol_error
            gain = np.abs(symbol["channel"][data] / params["amplitude"]) ** 2
            expected_error += np.sum(noise / gain)
            data_carriers += int(np.sum(data))

            # Pilot positions and values against the PRBS rule
            count = len(symbol["values"])
            k = np.arange(count)
            scattered = (k % int(params["sp_spacing"])) == int(params["sp_shift"]) * (symbol["index"] % 4)
            reference = prbs_reference(count, int(params["prbs_poly"]), int(params["prbs_seed"]), boost)
            pilots = symbol["kinds"] > 0
            pilot_value_errors += int(np.sum(~pilots[scattered]))
            pilot_value_errors += int(np.sum(np.abs(symbol["values"][pilots] - reference[pilots]) > 1e-6))
            pilot_sign_errors += int(np.sum(np.sign(equalized[pilots].real) != np.sign(reference[pilots])))

            handle.write(f"S {symbol['index']}\n")
            np.savetxt(handle, np.column_stack([equalized.real, equalized.imag]), fmt="%.6f")

    # Zero forcing on the true channel: noise enhancement of 1 / |H|^2 per carrier
    result = {"mer_db": float(10 * np.log10(signal / error)),
              "theory_db": float(10 * np.log10(signal / expected_error)), "data_carriers": data_carriers,
              "symbols": len(symbols), "worst_symbol_db": float(min(per_symbol)),
              "pilot_value_errors": pilot_value_errors, "pilot_sign_errors": pilot_sign_errors}
    with open(case_dir / "genie_summary.txt", "w") as handle:
        for key, value in result.items():
            handle.write(f"{key} {value}\n")
    return result


def check(result, params, tolerance, result_path):
    """Genie MER against theory and pilots against the PRBS rule."""
    failures = []
    if abs(result["mer_db"] - result["theory_db"]) > tolerance:
        failures.append(f"MER {result['mer_db']:.2f} dB, theory {result['theory_db']:.2f} dB")
    if result["pilot_value_errors"]:
        failures.append(f"{result['pilot_value_errors']} pilots off the PRBS rule")
    if params["fm_tu"] == 0 and params["delay_spread_us"] == 0 and result["pilot_sign_errors"]:
        failures.append(f"{result['pilot_sign_errors']} received pilots of the wrong sign")
    if result["symbols"] == 0:
        failures.append("no symbols")
    summary = (f"genie MER {result['mer_db']:.2f} dB, theory {result['theory_db']:.2f} dB, "
               f"{result['symbols']} symbols")
    verdict = "FAIL" if failures else "PASS"
    reason = "; ".join(failures) if failures else summary
    with open(result_path, "w") as handle:
        handle.write(f"{verdict} {reason}\n{reason}\n")
    return not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_dir", help="folder written by erd_gen.py")
    parser.add_argument("--check", type=float, metavar="DB", help="MER tolerance against theory")
    parser.add_argument("--result", help="result file for --check")
    args = parser.parse_args()
    result = run(args.case_dir)
    print(json.dumps(result, indent=1))
    if args.check is not None:
        check(result, read_params(pathlib.Path(args.case_dir)), args.check, args.result)
    return 0


if __name__ == "__main__":
    sys.exit(main())
