#!/usr/bin/env python3
"""Closed-loop model of the SCO loop on the pilots of a generated case."""

import argparse

import numpy as np

from sco_pair_noise import line_slope, read_symbols

KP = {0: 0.75, 1: 0.5}
KI = 1 / 16
DELAY_STEP_PPM = 800.0
WORD_LIMIT = 300e-6


class Case:
    def __init__(self, folder, snr_db, seed):
        params = dict(line.split() for line in open(folder + "/params.txt"))
        self.fft_size = int(params["fft_size"])
        self.period = self.fft_size + int(params["guard_length"])
        self.spacing = int(params["sp_spacing"])
        self.sco = float(params["sco_ppm"]) * 1e-6
        centre = (int(params["carriers"]) - 1) // 2
        rng = np.random.default_rng(seed)
        self.carriers = []
        self.pilots = []
        for rows in read_symbols(folder + "/symbols.txt"):
            kind = rows[:, 0]
            channel = rows[:, 3] + 1j * rows[:, 4]
            power = np.mean(np.abs(channel[kind == 0]) ** 2)
            sigma = np.sqrt(power / 10 ** (snr_db / 10) / 2)
            scattered = np.nonzero(kind == 1)[0]
            noise = rng.standard_normal(len(scattered)) + 1j * rng.standard_normal(len(scattered))
            self.carriers.append(scattered - centre)
            self.pilots.append(channel[scattered] + sigma * noise)

    def pair(self, symbol, timing):
        # Pilots at the receiver timing of each symbol, so a timing error turns the band
        common, new, old = np.intersect1d(self.carriers[symbol], self.carriers[symbol - 4], return_indices=True)
        turn = -2j * np.pi * common / self.fft_size
        product = self.pilots[symbol][new] * np.exp(turn * timing[symbol])
        product *= np.conj(self.pilots[symbol - 4][old] * np.exp(turn * timing[symbol - 4]))
        return common, product


def ppm_of_slope(case, slope):
    return -slope * case.fft_size / (2 * np.pi) / (4 * case.period) * 1e6


def fit_loop(case, start, seed_ppm, fit_end):
    """The loop as built: one four-apart fit per update until fit_end, then held."""
    count = len(case.pilots)
    timing = np.zeros(count)
    word = np.full(count + 2, case.sco + seed_ppm * 1e-6)
    last = -100
    previous = 0.0
    for symbol in range(start, count - 1):
        tracked = symbol - start
        if tracked >= 4 and tracked < fit_end and symbol >= last + 5:
            error = ppm_of_slope(case, line_slope(*case.pair(symbol, timing), case.spacing)) * 1e-6
            if abs(error) < DELAY_STEP_PPM * 1e-6:
                word[symbol + 2:] = np.clip(word[symbol + 2] + KP[0] * error + KI * previous,
                                            -WORD_LIMIT, WORD_LIMIT)
                previous = error
                last = symbol
        timing[symbol + 1] = timing[symbol] + case.period * (case.sco - word[symbol])
    return word


def batch_loop(case, start, seed_ppm, gear_symbols, batch, every, gate, lag_error):
    """Products summed per carrier with the loop's own drift taken out, one line fit per pilot phase."""
    count = len(case.pilots)
    timing = np.zeros(count)
    word = np.full(count + 2, case.sco + seed_ppm * 1e-6)
    sums = {}
    reference = word[start]
    last = -100
    previous = 0.0
    for symbol in range(start, count - 1):
        tracked = symbol - start
        if tracked >= 4:
            carriers, product = case.pair(symbol, timing)

            # Forget half at every batch boundary, and move the reference ratio of the sums to the
            # loop word. The sums would otherwise carry the whole drift of the true ratio, up to
            # two turns across the band at 200 ppm, and the line unwrap loses turns at the notches
            # of a static channel.
            if tracked % batch == 0:
                turn = 2j * np.pi * 4 * case.period * (word[symbol] - reference) / case.fft_size
                for carrier in sums:
                    sums[carrier] *= 0.5 * np.exp(turn * carrier)
                reference = word[symbol]

            # Loop drift over the pair against the reference, from the word of each interval
            known = word[symbol - 4:symbol].copy()
            if lag_error:
                known = word[symbol - 5:symbol - 1].copy()
            drift = np.sum(known - reference) * case.period
            product = product * np.exp(-2j * np.pi * carriers * drift / case.fft_size)
            for carrier, value in zip(carriers, product):
                sums[carrier] = sums.get(carrier, 0) + value

            # Gear 0 keeps the fit, gear 1 takes the summed products
            if tracked < gear_symbols:
                if symbol >= last + 5:
                    error = ppm_of_slope(case, line_slope(*case.pair(symbol, timing), case.spacing)) * 1e-6
                    if abs(error) < DELAY_STEP_PPM * 1e-6:
                        word[symbol + 2:] = np.clip(word[symbol + 2] + KP[0] * error + KI * previous,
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
                    members = keys % case.spacing == phase * case.spacing // 4
                    if np.sum(members) < 8:
                        continue
                    member_values = values[members]
                    neighbours = member_values[1:] * np.conj(member_values[:-1])
                    coherent += abs(np.sum(neighbours))
                    total += np.sum(np.abs(neighbours))
                    slopes.append(line_slope(keys[members], member_values, case.spacing))
                if slopes and coherent >= gate * total:
                    estimate = reference + ppm_of_slope(case, np.mean(slopes)) * 1e-6
                    error = estimate - word[symbol + 1]
                    word[symbol + 2:] = np.clip(word[symbol + 2] + KP[1] * error + KI * previous,
                                                -WORD_LIMIT, WORD_LIMIT)
                    previous = error
                    last = symbol
        timing[symbol + 1] = timing[symbol] + case.period * (case.sco - word[symbol])
    return word


def window_rms(case, word, start, first, last):
    residual = (word[start + first:start + last] - case.sco) * 1e6
    return np.sqrt(np.mean(residual ** 2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case folder written by erd_gen.py")
    parser.add_argument("--snr-db", type=float, default=25.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--start", type=int, nargs="+", default=[6, 8, 10, 12, 14],
                        help="stimulus symbols at which tracking starts")
    parser.add_argument("--seed-ppm", type=float, default=0.0, help="seed error of the loop word")
    parser.add_argument("--gear", type=int, default=16, help="TRK.GEAR")
    parser.add_argument("--fit-end", type=int, default=70, help="last fit update, in tracked symbols")
    parser.add_argument("--batch", type=int, default=71, help="symbols between halvings of the sums")
    parser.add_argument("--every", type=int, default=5, help="symbols between updates from the sums")
    parser.add_argument("--gate", type=float, default=0.5,
                        help="coherence of the sums below which an update from them is held")
    parser.add_argument("--window", type=int, nargs=2, default=[60, 160])
    args = parser.parse_args()

    case = Case(args.case, args.snr_db, args.seed)
    first, last = args.window

    # Neighbour coherence of single pairs at the true timing, against their slope error
    timing = np.zeros(len(case.pilots))
    errors = []
    coherences = []
    for symbol in range(4, len(case.pilots)):
        carriers, product = case.pair(symbol, timing)
        neighbours = product[1:] * np.conj(product[:-1])
        errors.append(ppm_of_slope(case, line_slope(carriers, product, case.spacing)))
        coherences.append(abs(np.sum(neighbours)) / np.sum(np.abs(neighbours)))
    errors = np.abs(errors)
    coherences = np.array(coherences)
    far = errors > 50
    if np.any(far) and not np.all(far):
        print("single pairs: %d of %d more than 50 ppm off, coherence %.3f to %.3f, the others %.3f to %.3f" % (
            np.sum(far), len(far), coherences[far].min(), coherences[far].max(),
            coherences[~far].min(), coherences[~far].max()))
    else:
        print("single pairs: %d of %d more than 50 ppm off" % (np.sum(far), len(far)))
    print("tracking start  fit loop  summed products  same, drift one interval late  (ppm RMS, symbols %d to %d)" % (
        first, last))
    for start in args.start:
        fit = window_rms(case, fit_loop(case, start, args.seed_ppm, args.fit_end), start, first, last)
        summed = window_rms(case, batch_loop(case, start, args.seed_ppm, args.gear, args.batch, args.every,
                                             args.gate, False), start, first, last)
        late = window_rms(case, batch_loop(case, start, args.seed_ppm, args.gear, args.batch, args.every,
                                           args.gate, True), start, first, last)
        print("%14d  %8.2f  %15.2f  %29.2f" % (start, fit, summed, late))


if __name__ == "__main__":
    main()
