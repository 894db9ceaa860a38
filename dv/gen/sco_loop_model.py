#!/usr/bin/env python3
"""Floating-point model of the SCO loop on the scattered pilots of the project's channel."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
import erd_gen  # noqa: E402
from sco_pair_noise import line_slope, read_symbols, wrap  # noqa: E402

CASE_DIR = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases"
WORD_LIMIT = 300.0
STEP_LIMIT = 800.0


class Draw:
    """Scattered pilots of one channel draw, as the generator makes them, in the carrier domain.

    The channel of every symbol is the generator's truth (erd_gen.py evaluates the same taps at
    the middle of the useful part), so the pilots here carry no inter-carrier interference from
    Doppler or SCO. The noise is added per pilot at Es/N0 over the pilot boost.
    """

    def __init__(self, mode, guard, profile, symbols, seed, snr_db=25.0, fm_tu=0.015, case=None):
        self.fft_size = erd_gen.CARRIERS[mode]
        self.guard = erd_gen.guard_length(mode, guard)
        self.period = self.fft_size + self.guard
        self.spacing = 12
        active = erd_gen.ACTIVE[mode]
        self.positions = np.arange(0, active, 3)
        self.offsets = self.positions - (active - 1) // 2
        rng = np.random.default_rng(erd_gen.seed_value(seed))
        setting = dict(erd_gen.DEFAULTS)
        setting.update({"mode": mode, "guard": guard, "symbols": symbols, "seed": seed,
                        "channel": {"profile": profile, "rms_delay_us": 5.2,
                                    "fm_tu": fm_tu if profile == "jakes" else 0.0}})
        if profile == "jakes":
            setting["channel"]["profile"] = "exponential"
        if case is not None:
            setting.update(case)
        lead = self.draw_transmitter(setting, rng)
        period_us = erd_gen.PERIOD_US[setting["bw"]]
        power, gains = erd_gen.delay_profile(setting, period_us, rng)
        fm = setting["channel"].get("fm_tu", 0.0)
        basis = np.exp(-2j * np.pi * np.outer(self.offsets, np.arange(len(power))) / (2 * self.fft_size))
        if fm > 0:
            doppler = erd_gen.Doppler(power, fm / (2 * self.fft_size), rng)
            times = (lead + np.arange(symbols)) * 2 * self.period + 2 * self.guard + self.fft_size
            taps = np.concatenate([doppler.gains_at(times[first:first + 64])
                                   for first in range(0, symbols, 64)], axis=1)
            self.channel = (basis @ taps).T
        else:
            self.channel = np.tile(basis @ gains, (symbols, 1))
        boost = setting["boost_q14"] / 16384.0
        sigma = np.sqrt(np.sum(power) / 10 ** (snr_db / 10) / 2) / boost
        noise_rng = np.random.default_rng(erd_gen.seed_value(seed + "-noise"))
        self.pilots = self.channel + sigma * (noise_rng.standard_normal(self.channel.shape)
                                              + 1j * noise_rng.standard_normal(self.channel.shape))
        self.count = symbols

    def draw_transmitter(self, setting, rng):
        # Draw the carriers as erd_gen.generate does, so that the channel draw that follows is
        # the generator's own for the same case and seed
        carrier_map = erd_gen.load_carrier_map(CASE_DIR / setting["carrier_map"])
        transmitter = erd_gen.Transmitter(setting, carrier_map, rng)
        lead = setting["timing_offset"] // self.period + 1
        index = setting["first_index"] - lead
        for _ in range(lead + setting["symbols"] + 1):
            transmitter.carriers(setting["mode"], index)
            index += 1
        return lead

    def phase_members(self, symbol):
        return np.nonzero(self.positions % self.spacing == 3 * (symbol % 4))[0]

    def received(self, symbol, timing):
        members = self.phase_members(symbol)
        turn = np.exp(-2j * np.pi * self.offsets[members] * timing / self.fft_size)
        return members, self.pilots[symbol, members] * turn

    def ppm(self, slope, span):
        return -slope * self.fft_size / (2 * np.pi) / (span * self.period) * 1e6


# Batch statistics
def sum_slope(x, value, lag, weighted=False):
    """Phase slope of summed products, unwrapped against a line from neighbours lag apart."""
    angle = np.angle(value)
    slope = np.angle(np.sum(value[lag:] * np.conj(value[:-lag]))) / (x[lag] - x[0])
    weights = np.abs(value) if weighted else np.ones(len(value))
    centre = np.sum(weights * x) / np.sum(weights)
    intercept = np.angle(np.sum(value * np.exp(-1j * slope * (x - centre))))
    residual = wrap(angle - intercept - slope * (x - centre))
    return slope + np.sum(weights * (x - centre) * residual) / np.sum(weights * (x - centre) ** 2)


def fit_ppm(draw, new, old, span):
    members, value = new
    _, reference = old
    return draw.ppm(line_slope(draw.offsets[members], value * np.conj(reference), draw.spacing), span)


def paper_batch(draw, received, first, count, bin_ppm):
    """Section IV of the SCO estimation paper: F slopes over M pairs, histogram mode."""
    frames, pairs = count
    slopes = []
    for i in range(frames):
        base = first + i
        delays = [fit_ppm(draw, received[base + 4 * j], received[base], 1) * draw.period * 1e-6
                  for j in range(1, pairs + 1)]
        j = np.arange(1, pairs + 1)
        if pairs == 1:
            slope = delays[0]
        else:
            slope = np.polyfit(j, delays, 1)[0]
        slopes.append(slope / (4 * draw.period) * 1e6)
    slopes = np.array(slopes)
    if frames == 1:
        return slopes[0], slopes
    bins = np.floor(slopes / bin_ppm).astype(int)
    values, counts = np.unique(bins, return_counts=True)
    winner = values[np.argmax(counts)]
    return np.mean(slopes[bins == winner]), slopes


def position_sums(draw, received, first, length):
    """Products of every pilot with its value four symbols earlier, summed per pilot position."""
    sums = np.zeros(len(draw.positions), complex)
    fits = []
    for symbol in range(first + 4, first + length):
        members, value = received[symbol]
        _, reference = received[symbol - 4]
        product = value * np.conj(reference)
        sums[members] += product
        fits.append(draw.ppm(line_slope(draw.offsets[members], product, draw.spacing), 4))
    return sums, np.array(fits)


def summed_batch(draw, received, first, length, lag=None, weighted=False):
    """The batch statistic of the loop, and the batch's own fits."""
    sums, fits = position_sums(draw, received, first, length)
    # The coarse line comes from positions 16 apart in 2K, 32 in 4K and 64 in 8K (48 to 192
    # carriers), which keeps the band-edge unwrap within half a turn at a 500 ppm residual
    lag = lag or 16 * draw.fft_size // 2048
    return draw.ppm(sum_slope(draw.offsets, sums, lag, weighted), 4), fits


def neighbour_batch(draw, received, first, length):
    """The same products, neighbours within a symbol multiplied and summed over the batch (no RAM)."""
    total = 0j
    for symbol in range(first + 4, first + length):
        _, value = received[symbol]
        _, reference = received[symbol - 4]
        product = value * np.conj(reference)
        total += np.sum(product[1:] * np.conj(product[:-1]))
    return draw.ppm(np.angle(total) / draw.spacing, 4)


# Open loop
def open_loop(draw, sco, frames, pairs, bin_ppm):
    """Every batch at the genie window, so the timing drifts with the whole SCO."""
    received = [draw.received(s, s * draw.period * sco * 1e-6) for s in range(draw.count)]
    length = frames + 4 * pairs
    errors = {"paper": [], "summed": [], "fit_mean": [], "neighbour": []}
    for first in range(0, draw.count - length + 1, length):
        errors["paper"].append(paper_batch(draw, received, first, (frames, pairs), bin_ppm)[0] - sco)
        estimate, fits = summed_batch(draw, received, first, length)
        errors["summed"].append(estimate - sco)
        errors["fit_mean"].append(np.mean(fits) - sco)
        errors["neighbour"].append(neighbour_batch(draw, received, first, length) - sco)
    return {name: np.array(value) for name, value in errors.items()}


# Closed loop
class Schedule:
    """Gears of the SCO loop: pull-in batches of eight symbols, then full batches."""

    def __init__(self, frames, pairs, seed_ppm=None):
        self.length = frames + 4 * pairs
        self.seed_ppm = seed_ppm

    @staticmethod
    def gear(number):
        if number < PULL_BATCHES:
            return 0
        return 1 if number < PULL_BATCHES + GEAR1_BATCHES else 2


LATENCY = 2
PULL_LENGTH = 8
PULL_BATCHES = 6
GEAR1_BATCHES = 2
KP = (0.75, 0.5, 0.25)
CLAMP_PPM = 100.0
BIN_PPM = 8.0
REJECT_PPM = 32.0
PULL_BOUND_SYMBOL = 60


def fit_median(fits):
    # Median from a histogram of 8 ppm bins over +-256 ppm, as the hardware finds it
    bins = np.clip(np.floor(fits / BIN_PPM), -32, 31).astype(int)
    counts = np.bincount(bins + 32, minlength=64)
    middle = np.searchsorted(np.cumsum(counts), (len(fits) + 1) // 2)
    return (middle - 32 + 0.5) * BIN_PPM


def closed_loop(draw, sco, schedule):
    """Loop word per symbol from the start of tracking, and every batch with its error."""
    latency = LATENCY
    count = draw.count
    word = np.full(count + latency + 1, 0.0 if schedule.seed_ppm is None else sco + schedule.seed_ppm)
    timing = 0.0
    received = []
    first = 0
    number = 0
    batches = []
    for symbol in range(count):
        received.append(draw.received(symbol, timing))
        timing += draw.period * (sco - word[symbol]) * 1e-6
        gear = schedule.gear(number)
        length = PULL_LENGTH if gear == 0 else schedule.length
        if symbol - first + 1 < length:
            continue
        estimate, fits = summed_batch(draw, received, first, length)
        applied = word[first]
        rejected = gear > 0 and abs(estimate - fit_median(fits)) > REJECT_PPM
        batches.append({"symbol": symbol, "gear": gear, "error": applied + estimate - sco,
                        "estimate": estimate, "rejected": rejected})
        if not rejected:
            step = KP[gear] * estimate
            if gear == 0:
                step = np.clip(step, -CLAMP_PPM, CLAMP_PPM)
            word[symbol + latency:] = np.clip(applied + step, -WORD_LIMIT, WORD_LIMIT)
            number += 1
            first = symbol + latency
        else:
            first = symbol + 1
    return word[:count], batches


# The earlier summed model, for the comparison in the verification document
def earlier_loop(draw, sco, start, gear_symbols=16, batch=71, every=5, gate=0.5):
    """Fits for 16 symbols, then per-carrier sums halved every batch, one line per pilot phase."""
    count = draw.count
    timing = np.zeros(count)
    word = np.full(count + 2, sco)
    sums = {}
    reference = word[start]
    last = -100
    previous = 0.0
    scale = 1e-6

    def pair(symbol):
        members = draw.phase_members(symbol)
        turn = -2j * np.pi * draw.offsets[members] / draw.fft_size
        product = draw.pilots[symbol, members] * np.exp(turn * timing[symbol])
        product *= np.conj(draw.pilots[symbol - 4, members] * np.exp(turn * timing[symbol - 4]))
        return draw.offsets[members], product

    for symbol in range(start, count - 1):
        tracked = symbol - start
        if tracked >= 4:
            carriers, product = pair(symbol)
            if tracked % batch == 0:
                turn = 2j * np.pi * 4 * draw.period * (word[symbol] - reference) * scale / draw.fft_size
                for carrier in sums:
                    sums[carrier] *= 0.5 * np.exp(turn * carrier)
                reference = word[symbol]
            drift = np.sum(word[symbol - 4:symbol] - reference) * draw.period * scale
            product = product * np.exp(-2j * np.pi * carriers * drift / draw.fft_size)
            for carrier, value in zip(carriers, product):
                sums[carrier] = sums.get(carrier, 0) + value
            if tracked < gear_symbols:
                if symbol >= last + 5:
                    error = draw.ppm(line_slope(*pair(symbol), draw.spacing), 4)
                    if abs(error) < STEP_LIMIT:
                        word[symbol + 2:] = np.clip(word[symbol + 2] + 0.75 * error + previous / 16,
                                                    -WORD_LIMIT, WORD_LIMIT)
                        previous = error
                        last = symbol
            elif symbol >= last + every:
                keys = np.array(sorted(sums))
                values = np.array([sums[k] for k in keys])
                slopes = []
                coherent = 0.0
                total = 0.0
                for phase in range(4):
                    members = (keys - draw.offsets[0]) % draw.spacing == 3 * phase
                    if np.sum(members) < 8:
                        continue
                    member_values = values[members]
                    neighbours = member_values[1:] * np.conj(member_values[:-1])
                    coherent += abs(np.sum(neighbours))
                    total += np.sum(np.abs(neighbours))
                    slopes.append(line_slope(keys[members], member_values, draw.spacing))
                if slopes and coherent >= gate * total:
                    error = reference + draw.ppm(np.mean(slopes), 4) - word[symbol + 1]
                    word[symbol + 2:] = np.clip(word[symbol + 2] + 0.5 * error + previous / 16,
                                                -WORD_LIMIT, WORD_LIMIT)
                    previous = error
                    last = symbol
        timing[symbol + 1] = timing[symbol] + draw.period * (sco - word[symbol]) * scale
    return word


def explain(draws):
    """The earlier model's spread: the same loop on the sweep's own draws, and one draw at six SCO values."""
    case = json.load(open(CASE_DIR / "sco_2k_jakes.json"))
    case.pop("description")
    print("earlier summed model, 2K Jakes, window tracking symbols 60 to 160, tracking start 6 to 14 (ppm RMS)")
    names = ["p10", "m10", "p50", "m50", "p200", "m200"]
    for name in names:
        ppm = float(name[1:]) * (1 if name[0] == "p" else -1)
        case.update({"sco_ppm": ppm, "seed": "sco_2k_jakes_" + name})
        draw = Draw(0, 3, "jakes", 190, "sco_2k_jakes_" + name, case=case)
        figures = [np.sqrt(np.mean((earlier_loop(draw, ppm, start)[start + 60:start + 160] - ppm) ** 2))
                   for start in (6, 8, 10, 12, 14)]
        print("  draw sco_2k_jakes_%-5s at %+5d ppm: %s" % (name, ppm, " ".join("%6.2f" % f for f in figures)))
    case.update({"seed": "sco_2k_jakes_m50"})
    draw = Draw(0, 3, "jakes", 190, "sco_2k_jakes_m50", case=case)
    print("  the draw of sco_2k_jakes_m50 at every SCO of the sweep, tracking start 6:")
    for name in names:
        ppm = float(name[1:]) * (1 if name[0] == "p" else -1)
        rms = np.sqrt(np.mean((earlier_loop(draw, ppm, 6)[66:166] - ppm) ** 2))
        print("    %+5d ppm: %6.2f" % (ppm, rms))
    print("  largest batch error of 71-symbol sums on the same draws, open loop at 100 ppm, batches 20 "
          "symbols apart: earlier slope (a line per pilot phase from neighbours 12 carriers apart, "
          "anchored at the strongest pilot) and this loop's slope:")
    for name in names:
        case.update({"seed": "sco_2k_jakes_" + name})
        draw = Draw(0, 3, "jakes", 190, "sco_2k_jakes_" + name, case=case)
        received = [draw.received(s, s * draw.period * 100e-6) for s in range(draw.count)]
        earlier_errors = []
        errors = []
        for first in range(0, draw.count - 70, 20):
            sums, _ = position_sums(draw, received, first, 71)
            earlier_errors.append(draw.ppm(np.mean([line_slope(draw.offsets[phase::4], sums[phase::4],
                                                               draw.spacing) for phase in range(4)]), 4) - 100)
            errors.append(draw.ppm(sum_slope(draw.offsets, sums, 16), 4) - 100)
        print("    sco_2k_jakes_%-5s %6.1f %6.1f" % (name, np.max(np.abs(earlier_errors)), np.max(np.abs(errors))))
    print("slope of the summed products, open loop at the genie window, %d draws each:" % draws)
    earlier = ("line per pilot phase from neighbours 12 apart, strongest pilot", None, False, True)
    for mode, length, ppm, choices in (
            (0, 71, 100, (earlier, ("this loop's slope", None, False, False),
                          ("this loop's slope weighted by |S|", None, True, False))),
            (2, 8, 300, (("coarse lag 16 positions", 16, False, False),
                         ("coarse lag 64 positions (this loop)", 64, False, False),
                         ("coarse lag 128 positions", 128, False, False)))):
        received_draws = []
        for number in range(draws):
            draw = Draw(mode, 3, "jakes", 430 if mode == 0 else 160, f"sco-explain-{mode}-{number}")
            received_draws.append((draw, [draw.received(s, s * draw.period * ppm * 1e-6)
                                          for s in range(draw.count)]))
        for label, lag, weighted, anchored in choices:
            errors = []
            for draw, received in received_draws:
                for first in range(0, draw.count - length + 1, length):
                    sums, _ = position_sums(draw, received, first, length)
                    if anchored:
                        slope = np.mean([line_slope(draw.offsets[phase::4], sums[phase::4], draw.spacing)
                                         for phase in range(4)])
                    else:
                        slope = sum_slope(draw.offsets, sums, lag or 16 * draw.fft_size // 2048, weighted)
                    errors.append(draw.ppm(slope, 4) - ppm)
            errors = np.abs(errors)
            print("  %s, %d-symbol batches at %d ppm, %-62s RMS %7.2f, largest %7.1f" % (
                "2K" if mode == 0 else "8K", length, ppm, label, np.sqrt(np.mean(errors ** 2)), errors.max()))


def check_generator(folder, case_path, overrides):
    """Pilot channel of a case folder written by erd_gen.py against this model's draw of the same case."""
    case = erd_gen.load_case(case_path, overrides)
    params = dict(line.split() for line in open(pathlib.Path(folder) / "params.txt"))
    generated = read_symbols(pathlib.Path(folder) / "symbols.txt")
    fields = {key: case[key] for key in ("seed", "qam", "timing_offset", "first_index", "channel", "bw",
                                         "boost_q14", "carrier_map", "sp_spacing", "sp_shift")}
    profile = "static" if case["channel"].get("profile", "awgn") != "awgn" else "awgn"
    draw = Draw(case["mode"], case["guard"], profile, case["symbols"], case["seed"], case=fields)
    phase = []
    size = []
    for symbol, rows in enumerate(generated[:draw.count]):
        channel = rows[draw.positions, 3] + 1j * rows[draw.positions, 4]
        ratio = channel / draw.channel[symbol]
        phase.append(np.max(np.abs(np.angle(ratio))))
        size.append(np.max(np.abs(np.abs(ratio) / float(params["amplitude"]) - 1)))
    print("%s: %d symbols, %d pilot positions each, largest phase difference %.2e rad, "
          "largest relative size difference %.2e" % (folder, len(phase), len(draw.positions), max(phase), max(size)))
    return max(phase)


# Sweep
def window_of(frames, pairs):
    """First tracking symbol and length of the residual window."""
    batch = frames + 4 * pairs + 2
    return PULL_BOUND_SYMBOL + 2 * batch, 10 * batch


RELEASE_BATCHES = 4


def release_limit(draw):
    """An eighth of a sample of drift over four symbols, in ppm (2^30 / (32 (N + Ng)) in SCO_EST)."""
    return 1e6 / (32 * draw.period)


def release_symbol(batches, limit=None):
    """First output symbol: the first pull-in update that reads within the limit, at the latest the fourth.

    Without a limit this is the earlier rule, the fourth accepted pull-in update alone.
    """
    pulls = [b for b in batches if b["gear"] == 0 and not b["rejected"]][:RELEASE_BATCHES]
    chosen = pulls[-1]
    if limit is not None:
        chosen = next(b for b in pulls if abs(b["estimate"]) <= limit or b is pulls[-1])
    return chosen["symbol"] + LATENCY


def case_list(quick):
    cases = []
    for ppm in (10, -10, 50, -50, 200, -200):
        cases.append(("2K Jakes 63/2", 0, 3, "jakes", 63, 2, ppm))
        cases.append(("2K quasi-static 63/2", 0, 3, "static", 63, 2, ppm))
        cases.append(("2K AWGN 1/30", 0, 0, "awgn", 1, 30, ppm))
        if not quick:
            cases.append(("8K Jakes 63/2", 2, 3, "jakes", 63, 2, ppm))
    return cases


def run_case(name, mode, guard, profile, frames, pairs, ppm, draws, seed_ppm, fourth=False):
    start, length = window_of(frames, pairs)
    symbols = start + length
    rows = []
    for number in range(draws):
        draw = Draw(mode, guard, profile, symbols, f"sco-model-{mode}-{profile}-{ppm}-{number}")
        errors = open_loop(draw, ppm, frames, pairs, 4.0)
        seed = None if seed_ppm is None else (seed_ppm if number % 2 else -seed_ppm)
        word, batches = closed_loop(draw, ppm, Schedule(frames, pairs, seed))
        residual = word - ppm
        window = residual[start:start + length]
        updates = [b for b in batches if start <= b["symbol"] < start + length and not b["rejected"]]
        release = release_symbol(batches, None if fourth else release_limit(draw))
        held = release_symbol(batches)
        rows.append({"paper": np.sqrt(np.mean(errors["paper"] ** 2)),
                     "neighbour": np.sqrt(np.mean(errors["neighbour"] ** 2)),
                     "summed": np.sqrt(np.mean(errors["summed"] ** 2)),
                     "fit_mean": np.sqrt(np.mean(errors["fit_mean"] ** 2)),
                     "closed": np.sqrt(np.mean([b["error"] ** 2 for b in batches if b["gear"] > 0])),
                     "rms": np.sqrt(np.mean(window ** 2)) if len(updates) else np.inf,
                     "pull": np.max(np.abs(residual[PULL_BOUND_SYMBOL:])),
                     "release": release, "release_error": np.max(np.abs(residual[release:])),
                     "held": held, "held_error": np.max(np.abs(residual[held:])),
                     "rejected": sum(b["rejected"] for b in batches), "batches": len(batches)})
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draws", type=int, default=8)
    parser.add_argument("--quick", action="store_true", help="2K cases only")
    parser.add_argument("--seed-ppm", type=float, default=None,
                        help="start the loop this far off the truth (alternating sign), else from zero")
    parser.add_argument("--only", help="run the cases whose name contains this")
    parser.add_argument("--check", nargs=2, metavar=("FOLDER", "CASE"),
                        help="compare the pilot channel of a generated case folder with this model's")
    parser.add_argument("--set", action="append", default=[], metavar="KEY=VALUE",
                        help="case field override for --check, as erd_gen.py takes it")
    parser.add_argument("--explain", action="store_true",
                        help="rerun the earlier summed model on the draws of the earlier sweep")
    parser.add_argument("--fourth-update", action="store_true",
                        help="release the output at the fourth pull-in update only (the earlier rule)")
    parser.add_argument("--latency", type=int, default=2,
                        help="data symbols from the last of a batch to the first under its update")
    args = parser.parse_args()
    globals()["LATENCY"] = args.latency
    if args.check:
        return 0 if check_generator(*args.check, args.set) < 1e-4 else 1
    if args.explain:
        explain(args.draws)
        return

    print("per batch: open loop at the genie window, RMS over batches and draws (ppm), for the SCO paper's "
          "estimator, the mean of the fits, neighbour products summed without a RAM and the loop's statistic; "
          "closed: full-batch error in the loop")
    print("window RMS: residual of the loop word over the window, worst and best draw (ppm)")
    print(f"pull-in: largest |word - truth| from tracking symbol {PULL_BOUND_SYMBOL}")
    if args.fourth_update:
        print(f"release: first output symbol after pull-in update {RELEASE_BATCHES}, worst and median draw, "
              "and the largest |word - truth| from it on")
    else:
        print(f"release: first output symbol after the first pull-in update whose estimate is within 1/(32 (N + Ng)), "
              f"at the latest update {RELEASE_BATCHES}, worst and median draw, and the largest |word - truth| from it "
              f"on; fourth: the same after update {RELEASE_BATCHES} alone")
    print("%-22s %5s %8s %8s %8s %8s %8s %13s %8s %17s %12s %9s" % (
        "case", "ppm", "paper", "fit mean", "no RAM", "summed", "closed", "window RMS", "pull-in", "release",
        "" if args.fourth_update else "fourth", "rejected"))
    for case in case_list(args.quick):
        if args.only and args.only not in case[0]:
            continue
        rows = run_case(*case, args.draws, args.seed_ppm, args.fourth_update)

        def rms(key):
            return np.sqrt(np.mean([row[key] ** 2 for row in rows]))
        window = [row["rms"] for row in rows]
        releases = sorted(row["release"] for row in rows)
        fourth = "" if args.fourth_update else "%4d %7.2f" % (
            max(row["held"] for row in rows), max(row["held_error"] for row in rows))
        print("%-22s %5d %8.2f %8.2f %8.2f %8.2f %8.2f %6.2f %6.2f %8.2f %4d %4d %7.2f %12s %4d/%d" % (
            case[0], case[6], rms("paper"), rms("fit_mean"), rms("neighbour"), rms("summed"), rms("closed"), max(window),
            min(window), max(row["pull"] for row in rows), releases[-1], releases[len(releases) // 2],
            max(row["release_error"] for row in rows), fourth, sum(row["rejected"] for row in rows),
            sum(row["batches"] for row in rows)), flush=True)


if __name__ == "__main__":
    sys.exit(main())
