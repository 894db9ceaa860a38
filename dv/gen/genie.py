#!/usr/bin/env python3
"""Floating-point OFDM receiver with genie timing, frequency and sampling clock."""

import argparse
import json
import pathlib
import sys

import numpy as np
from scipy.special import i0

FFT_SIZE = {0: 2048, 1: 4096, 2: 8192}
FIR_PHASES = 4
FIR_TAPS = 8
FIR_ONE = 1 << 14


def linear_set(shift=3):
    """Reset set 0 for a pilot shift: linear interpolation between the two nearest positions."""
    rows = [[0] * FIR_TAPS for _ in range(FIR_PHASES)]
    for phase in range(shift):
        rows[phase][3] = int(round((shift - phase) * FIR_ONE / shift))
        if phase:
            rows[phase][4] = int(round(phase * FIR_ONE / shift))
    return rows


LINEAR_SET = linear_set(3)


def sinc_set(bandwidth=1.0, beta=4.0, shift=3):
    """Windowed-sinc frequency interpolator in Q1.14, one row per phase.

    Phase p estimates carrier Sj + p from grid positions S(j - 3 + tap), which sit
    d = tap - 3 - p/S grid steps away for shift S. Each tap is bandwidth * sinc(bandwidth * d)
    times a Kaiser window of half-width 4 steps, the row is scaled to unit DC gain, rounded,
    and the rounding residue goes to the largest tap so that every row sums to exactly 1.0.
    Phases from S on are not used and stay zero.
    """
    rows = []
    for phase in range(FIR_PHASES):
        if phase >= shift:
            rows.append([0] * FIR_TAPS)
            continue
        distance = np.arange(FIR_TAPS) - 3 - phase / shift
        window = i0(beta * np.sqrt(np.clip(1.0 - (distance / 4.0) ** 2, 0.0, None))) / i0(beta)
        taps = bandwidth * np.sinc(bandwidth * distance) * window
        taps = np.round(taps / taps.sum() * FIR_ONE).astype(int)
        taps[np.argmax(np.abs(taps))] += FIR_ONE - taps.sum()
        rows.append([int(tap) for tap in taps])
    return rows


def read_fir(case_dir):
    """Coefficient set that firmware programs, or the reset set 0 for older case folders."""
    path = case_dir / "fir.txt"
    if not path.exists():
        return 0, np.array(LINEAR_SET) / FIR_ONE
    coefficients = np.zeros((FIR_PHASES, FIR_TAPS))
    fir_set = 0
    with open(path) as handle:
        for line in handle:
            fir_set, phase, tap, value = (int(field) for field in line.split())
            coefficients[phase, tap] = value / FIR_ONE
    return fir_set, coefficients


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


def read_segments(case_dir, symbols, params):
    """Per-symbol bandwidth stretch and pilot settings; older case folders have one segment."""
    rows = []
    path = case_dir / "segments.txt"
    if path.exists():
        with open(path) as handle:
            rows = [line.split() for line in handle if line.strip()]
    for symbol in symbols:
        symbol.update({"segment": 0, "stretch": 1.0, "sp_spacing": int(params["sp_spacing"]),
                       "sp_shift": int(params["sp_shift"]), "boost": params["boost_q14"] / 16384.0})
        for row in rows:
            if symbol["index"] >= int(row[1]):
                symbol.update({"segment": int(row[0]), "stretch": float(row[4]), "sp_spacing": int(row[5]),
                               "sp_shift": int(row[6]), "boost": int(row[7]) / 16384.0})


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
    window = i0(beta * np.sqrt(np.clip(1.0 - (distance / half) ** 2, 0.0, None))) / i0(beta)
    kernel = 2 * cutoff * np.sinc(2 * cutoff * distance) * window
    index = np.clip(base[:, None] + taps[None, :], 0, len(stream) - 1)
    return (stream[index] * kernel).sum(axis=1)


def cubic_at(stream, positions):
    """Cubic Lagrange interpolation from the four samples around each position."""
    base = np.floor(positions).astype(np.int64)
    mu = positions - base
    before, here, after, next_after = (stream[np.clip(base + offset, 0, len(stream) - 1)]
                                       for offset in (-1, 0, 1, 2))
    return (-mu * (mu - 1) * (mu - 2) / 6 * before + (mu + 1) * (mu - 1) * (mu - 2) / 2 * here
            - (mu + 1) * mu * (mu - 2) / 2 * after + (mu + 1) * mu * (mu - 1) / 6 * next_after)


def prbs_reference(count, poly, seed, boost):
    """Pilot values from the recurrence w(k+11) = xor of the taps that POLY selects."""
    bits = [(seed >> i) & 1 for i in range(11)]
    taps = [i for i in range(11) if (poly >> i) & 1]
    while len(bits) < count:
        k = len(bits) - 11
        bits.append(sum(bits[k + i] for i in taps) & 1)
    return boost * (1.0 - 2.0 * np.array(bits[:count]))


def receive(stream, params, symbol):
    """Genie FFT of one symbol at the active carriers, in front-end LSB per unit carrier."""
    return window_spectrum(stream, params, symbol, 0, sample_at)


def receive_as_receiver(stream, params, symbol):
    """The carriers of one symbol as the receiver takes them, for the CSI model.

    The receiver's window starts Ng/8 samples (at least 8) before the end of the guard, and
    its resampler is a cubic Lagrange interpolator. Both change the estimate that the CSI is
    formed from: the earlier window holds partly other noise samples, and at a large sampling
    clock offset the interpolator's droop towards the band edges reaches 7 % in power. The
    phase ramp of the earlier window is left in the carriers. The receiver takes it out of its
    estimate before the frequency FIR, and the testbench model does the same.
    """
    size = FFT_SIZE[symbol["mode"]]
    advance = max((size >> (5 - symbol["guard"])) // 8, 8)
    return window_spectrum(stream, params, symbol, -2 * advance, cubic_at)


def window_spectrum(stream, params, symbol, start, interpolate):
    """Active carriers of a window of 2N input samples that starts start samples from the useful part."""
    size = FFT_SIZE[symbol["mode"]]
    rate = 1.0 + params["sco_ppm"] * 1e-6
    useful_tx = symbol["useful"] * 2.0 / rate
    stretch = symbol.get("stretch", 1.0)
    offsets = np.arange(start, start + 2 * size)
    if stretch == 1.0:
        tx_positions = np.round(useful_tx) + offsets
    else:
        tx_positions = useful_tx + stretch * offsets
    window = interpolate(stream, tx_positions * rate)
    cycles = params["cfo_hz"] * params["period_us"] * 1e-6 / 2.0
    window = window * np.exp(-2j * np.pi * cycles * tx_positions)
    spectrum = np.fft.fft(window) / (2 * size)
    count = len(symbol["values"])
    bins = (np.arange(count) - (count - 1) // 2) % (2 * size)
    return spectrum[bins]


def pilot_grid(received, params, symbol, boost):
    """LS estimates Y * sign(ref) / boost at the scattered pilots of one symbol."""
    count = len(symbol["values"])
    k = np.arange(count)
    boost = symbol.get("boost", boost)
    scattered = (k % symbol.get("sp_spacing", int(params["sp_spacing"]))) == \
        symbol.get("sp_shift", int(params["sp_shift"])) * (symbol["index"] % 4)
    reference = prbs_reference(count, int(params["prbs_poly"]), int(params["prbs_seed"]), boost)
    return {int(position): received[position] * np.sign(reference[position]) / boost
            for position in k[scattered]}


def latest_pilots(grids, index, first, carrier):
    """The two latest symbols from index + 3 back to first with a pilot on carrier."""
    found = []
    for symbol in range(index + 3, first - 1, -1):
        if symbol in grids and carrier in grids[symbol]:
            found.append(symbol)
            if len(found) == 2:
                break
    return found


def estimate_channel(grids, index, first, count, coefficients, shift=3):
    """Channel estimate of symbol index from the pilot grids of symbols first..index+3.

    Every grid position Sm (S the pilot shift) takes the two latest pilots four symbols
    apart, weighted by distance in time, or the latest alone until two exist and for a symbol
    at or past the latest, so the older pilot's weight is 0, 1/4, 1/2 or 3/4. The polyphase
    FIR then fills carrier Sj + phase from positions S(j - 3 + tap), clamped to the band.
    """
    positions = (count - 1) // shift + 1
    grid = np.zeros(positions, dtype=complex)
    missing = 0
    for m in range(positions):
        latest = latest_pilots(grids, index, first, shift * m)
        if not latest:
            missing += 1
            continue
        if len(latest) == 1 or latest[0] - latest[1] != 4 or latest[0] <= index:
            grid[m] = grids[latest[0]][shift * m]
        else:
            older = (latest[0] - index) / 4.0
            grid[m] = older * grids[latest[1]][shift * m] + (1.0 - older) * grids[latest[0]][shift * m]
    carrier = np.arange(count)
    estimate = np.zeros(count, dtype=complex)
    for tap in range(FIR_TAPS):
        source = np.clip(carrier // shift - 3 + tap, 0, positions - 1)
        estimate += coefficients[carrier % shift, tap] * grid[source]
    return estimate, missing


def estimate_noise_gain(index, first, count, coefficients, grids, shift=3):
    """Variance of the channel estimate per unit pilot-grid noise, carrier by carrier."""
    positions = (count - 1) // shift + 1
    variance = np.ones(positions)
    for m in range(positions):
        latest = latest_pilots(grids, index, first, shift * m)
        if len(latest) == 2 and latest[0] - latest[1] == 4 and latest[0] > index:
            older = (latest[0] - index) / 4.0
            variance[m] = older ** 2 + (1.0 - older) ** 2
    carrier = np.arange(count)
    sources = np.stack([np.clip(carrier // shift - 3 + tap, 0, positions - 1) for tap in range(FIR_TAPS)], 1)
    weights = coefficients[carrier % shift]
    gain = np.zeros(count)
    for tap in range(FIR_TAPS):
        for other in range(FIR_TAPS):
            same = sources[:, tap] == sources[:, other]
            gain += weights[:, tap] * weights[:, other] * same * variance[sources[:, tap]]
    return gain


def run(case_dir):
    case_dir = pathlib.Path(case_dir)
    params = read_params(case_dir)
    symbols = read_symbols(case_dir)
    read_segments(case_dir, symbols, params)
    # The genie knows the front-end DC offset and takes it off
    stream = read_stream(case_dir) - params.get("dc_offset", 0.0) * (1 + 1j)
    boost = params["boost_q14"] / 16384.0
    fir_set, programmed = read_fir(case_dir)
    noise = 10 ** (-params["snr_db"] / 10)

    # Received carriers and scattered-pilot grids; history restarts when the mode or segment changes
    received = []
    as_receiver = []
    grids = {}
    first = []
    for position, symbol in enumerate(symbols):
        received.append(receive(stream, params, symbol) / params["amplitude"])
        as_receiver.append(receive_as_receiver(stream, params, symbol) / params["amplitude"])
        grids[symbol["index"]] = pilot_grid(received[-1], params, symbol, boost)
        if position == 0 or symbol["mode"] != symbols[position - 1]["mode"] or \
                symbol["segment"] != symbols[position - 1]["segment"]:
            first.append(symbol["index"])
        else:
            first.append(first[-1])

    signal = 0.0
    error = 0.0
    perfect_error = 0.0
    expected_error = 0.0
    expected_pilot_error = 0.0
    data_carriers = 0
    pilot_value_errors = 0
    pilot_sign_errors = 0
    missing_pilots = 0
    per_symbol = []
    with open(case_dir / "genie.txt", "w") as handle:
        for position, symbol in enumerate(symbols):
            count = len(symbol["values"])
            channel = symbol["channel"] / params["amplitude"]
            # Set 0 that firmware leaves alone follows the shift of the symbol
            shift = int(symbol["sp_shift"])
            coefficients = np.array(linear_set(shift)) / FIR_ONE if fir_set == 0 else programmed
            estimate, missing = estimate_channel(grids, symbol["index"], first[position], count, coefficients,
                                                 shift)
            missing_pilots += missing
            if missing:
                estimate = np.where(estimate == 0, channel, estimate)
            equalized = received[position] / estimate
            perfect = received[position] / channel
            data = symbol["kinds"] == 0
            symbol_signal = np.sum(np.abs(symbol["values"][data]) ** 2)
            symbol_error = np.sum(np.abs(equalized[data] - symbol["values"][data]) ** 2)
            per_symbol.append(10 * np.log10(symbol_signal / symbol_error))
            signal += symbol_signal
            error += symbol_error
            perfect_error += np.sum(np.abs(perfect[data] - symbol["values"][data]) ** 2)

            # Zero forcing adds 1 / |H|^2 of noise, and the pilot-based estimate its own share
            enhancement = noise / np.abs(channel[data]) ** 2
            expected_error += np.sum(enhancement)
            gain = estimate_noise_gain(symbol["index"], first[position], count, coefficients, grids, shift)
            expected_pilot_error += np.sum(enhancement * (1.0 + gain[data] / boost ** 2))
            data_carriers += int(np.sum(data))

            # Pilot positions and values against the PRBS rule
            k = np.arange(count)
            scattered = (k % symbol["sp_spacing"]) == symbol["sp_shift"] * (symbol["index"] % 4)
            reference = prbs_reference(count, int(params["prbs_poly"]), int(params["prbs_seed"]),
                                       symbol["boost"])
            pilots = symbol["kinds"] > 0
            pilot_value_errors += int(np.sum(~pilots[scattered]))
            pilot_value_errors += int(np.sum(np.abs(symbol["values"][pilots] - reference[pilots]) > 1e-6))
            pilot_sign_errors += int(np.sum(np.sign(perfect[pilots].real) != np.sign(reference[pilots])))

            handle.write(f"S {symbol['index']}\n")
            np.savetxt(handle, np.column_stack([received[position].real, received[position].imag,
                                                equalized.real, equalized.imag,
                                                perfect.real, perfect.imag,
                                                as_receiver[position].real,
                                                as_receiver[position].imag]), fmt="%.7f")

    result = {"mer_db": float(10 * np.log10(signal / error)),
              "theory_db": float(10 * np.log10(signal / expected_pilot_error)),
              "perfect_mer_db": float(10 * np.log10(signal / perfect_error)),
              "perfect_theory_db": float(10 * np.log10(signal / expected_error)),
              "data_carriers": data_carriers, "symbols": len(symbols),
              "worst_symbol_db": float(min(per_symbol)), "missing_pilots": missing_pilots,
              "pilot_value_errors": pilot_value_errors, "pilot_sign_errors": pilot_sign_errors}
    with open(case_dir / "genie_summary.txt", "w") as handle:
        for key, value in result.items():
            handle.write(f"{key} {value}\n")
    return result


def check(result, params, tolerance, result_path):
    """Genie MER against theory and pilots against the PRBS rule.

    The true-channel MER is always held to its zero-forcing prediction. The pilot-based MER
    is held to its own prediction only on a flat channel, because the interpolator bias on
    multipath is not part of that prediction.
    """
    failures = []
    flat = params["fm_tu"] == 0 and params["delay_spread_us"] == 0
    if abs(result["perfect_mer_db"] - result["perfect_theory_db"]) > tolerance:
        failures.append(f"true-channel MER {result['perfect_mer_db']:.2f} dB, "
                        f"theory {result['perfect_theory_db']:.2f} dB")
    if flat and abs(result["mer_db"] - result["theory_db"]) > tolerance:
        failures.append(f"pilot-based MER {result['mer_db']:.2f} dB, theory {result['theory_db']:.2f} dB")
    if result["missing_pilots"]:
        failures.append(f"{result['missing_pilots']} grid positions without a pilot")
    if result["pilot_value_errors"]:
        failures.append(f"{result['pilot_value_errors']} pilots off the PRBS rule")
    if flat and result["pilot_sign_errors"]:
        failures.append(f"{result['pilot_sign_errors']} received pilots of the wrong sign")
    if result["symbols"] == 0:
        failures.append("no symbols")
    summary = (f"genie MER {result['mer_db']:.2f} dB (theory {result['theory_db']:.2f} dB), "
               f"true channel {result['perfect_mer_db']:.2f} dB (theory {result['perfect_theory_db']:.2f} dB), "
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
