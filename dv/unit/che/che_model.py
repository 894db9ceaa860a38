#!/usr/bin/env python3
"""Stimulus and reference model for the channel estimator unit test."""
import argparse
import sys

import numpy as np

CARRIERS = {0: 1705, 1: 3409, 2: 6817}
FIR_SET_OF_BANK = {0: 1, 1: 2}
COEF_ONE = 2**14


FIR_PHASES = 4


def coefficient_sets(shift):
    """Three windowed-sinc polyphase sets and the linear one, eight taps, one phase per carrier
    of a grid step (Q2.14)."""
    sets = []
    for width in (2.0, 3.0, 4.0):
        phases = []
        for ph in range(FIR_PHASES):
            if ph >= shift:
                phases.append([0] * 8)
                continue
            t = np.arange(8) - 3 - ph / shift
            taps = np.sinc(t) * np.exp(-((t / width) ** 2))
            taps = taps / taps.sum()
            phases.append([int(v) for v in np.round(taps * COEF_ONE)])
        sets.append(phases)
    linear = []
    for ph in range(FIR_PHASES):
        taps = [0] * 8
        if ph < shift:
            taps[4] = int(round(ph / shift * COEF_ONE))
            taps[3] = COEF_ONE - taps[4]
        linear.append(taps)
    sets.append(linear)
    return sets


LINEAR_SET = 3


def backoff_turns(guard):
    """Turns per carrier of the phase ramp that a window Ng/8 early puts on the carriers."""
    return 2.0 ** (guard - 8)


def channel(rng, k, n_fft, taps):
    h = np.zeros(len(k), complex)
    for gain, delay in taps:
        h += gain * np.exp(-2j * np.pi * k * delay / n_fft)
    return h


def generate(path, coef_path, seed, mode, scenario, sp_shift):
    rng = np.random.default_rng(seed)
    n_fft = 2048 << mode
    n_car = CARRIERS[mode]
    kc = (n_car - 1) // 2
    lines = []
    taps = [(rng.normal() + 1j * rng.normal(), rng.uniform(0, 40)) for _ in range(4)]
    window = 0
    phase = 0.0

    def pilots(index, shift, exponent):
        nonlocal window
        window += shift
        k = np.arange(sp_shift * (index % 4), n_car, 4 * sp_shift)
        # Slowly moving channel, seen through the window and common phase
        for i in range(len(taps)):
            taps[i] = (taps[i][0] * np.exp(0.05j * rng.normal()), taps[i][1])
        h = channel(rng, k, n_fft, taps) * np.exp(2j * np.pi * (k - kc) * window / n_fft)
        h *= np.exp(1j * phase)
        h = h / np.max(np.abs(h)) * 2.0**rng.uniform(12.5, 14.5)
        h += rng.normal(scale=20, size=h.shape) + 1j * rng.normal(scale=20, size=h.shape)
        lines.append(f"P {index} {shift} {exponent} {mode} {len(k)}")
        for v in h:
            lines.append(f"{int(np.clip(np.round(v.real), -32768, 32767))} "
                         f"{int(np.clip(np.round(v.imag), -32768, 32767))}")

    def cpe(value):
        nonlocal phase
        phase += value / 2**16 * 2 * np.pi
        lines.append(f"E {value}")

    def request(index):
        lines.append(f"R {index} {int(rng.integers(0, 2))} {mode}")

    def request_clear(index, delay):
        lines.append(f"Q {index} {int(rng.integers(0, 2))} {mode} {delay}")

    def run(first, count, drain):
        for n in range(count):
            index = first + n
            shift = int(rng.choice([0, 0, 0, 1, -1, 2, -2, 5]))
            pilots(index, shift, int(rng.integers(2, 6)))
            if n > 0:
                cpe(int(rng.integers(-3000, 3000)))
            if n >= 3:
                request(index - 3)
        for n in range(drain):
            request(first + count - drain + n)

    lines.append("C")
    if scenario == "full":
        # Lone symbol after a clear, then a clear and a normal run
        pilots(40, 0, 3)
        request(40)
        lines.append("C")
        run(100, 12, 3)
        # Gap and clear, then the first symbols again
        lines.append("C")
        window = int(rng.integers(-50, 50))
        run(205, 6, 2)
        # Two early channels: windows later by 40 samples each give negative delays
        lines.append("C")
        window = 0
        pilots(300, 40, 3)
        pilots(301, 40, 3)
        request(301)
    else:
        run(7, 8, 3)
        # Two late windows: a delay beyond the output range saturates
        lines.append("C")
        window = 0
        pilots(20, -120, 3)
        pilots(21, -120, 3)
        request(21)
    # Clears during a request: the estimate still uses the pilots from before
    # the clear, and a lone symbol after it must not see them
    for first, delay in ((600, 1), (620, 2), (640, 700)):
        lines.append("C")
        run(first, 5, 0)
        request_clear(first + 2, delay)
        pilots(first + 7, 0, 3)
        request(first + 7)
    # Static channel with slips and stuffs on the symbols on either side of
    # each requested one, whose estimate must also match the true channel
    lines.append("C")
    truth = slip_section(rng, lines, mode, n_fft, n_car, kc, sp_shift)
    origin = origin_section(rng, lines, mode, sp_shift)
    # The same at GI 1/4 with the linear interpolator, through a window Ng/8 early whose
    # ramp turns the pilots by 0.59 rad per grid step of three carriers
    lines.append("W 200")
    lines.append("C")
    lines.append("G 3")
    lines.append(f"F {LINEAR_SET}")
    truth += slip_section(rng, lines, mode, n_fft, n_car, kc, sp_shift, first=BACKOFF_FIRST, guard=3,
                          bank=0)
    lines.append("F 1")
    lines.append("G 0")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\nX\n")
    with open(origin_path(path), "w") as f:
        for index, delay in origin:
            f.write(f"{index} {delay:.4f}\n")
    with open(truth_path(path), "w") as f:
        for index, values in truth:
            f.write(f"{index} " + " ".join(f"{v.real:.3f} {v.imag:.3f}" for v in values) + "\n")
    with open(coef_path, "w") as f:
        for s in coefficient_sets(sp_shift):
            for ph in s:
                f.write(" ".join(str(c) for c in ph) + "\n")


SLIP_FIRST = 500
BACKOFF_FIRST = 900
SLIP_SHIFTS = [0, 0, 0, 2, -1, 1, 0, -1, 3, -2, 0, 0, 0]
SLIP_REQUESTS = range(3, 9)
SLIP_EXPONENT = 1
SLIP_EDGE = 12
SLIP_NMSE_DB = -30.0
# An estimate error 15 dB under the 25 dB AWGN of the MER target costs under 0.15 dB of MER
BACKOFF_NMSE_DB = -40.0


ORIGIN_FIRST = 800
ORIGIN_TOLERANCE = 8


def truth_path(stim_path):
    return stim_path.rsplit(".", 1)[0] + "_truth.txt"


def origin_path(stim_path):
    return stim_path.rsplit(".", 1)[0] + "_origin.txt"


def delay_spacing(sp_shift):
    """Carrier spacing of the pilots the delay unit takes: every third with shift 1, all otherwise."""
    return 12 if sp_shift == 1 else 4 * sp_shift


def origin_section(rng, lines, build_mode, sp_shift):
    """Single paths at known delays from the end of the guard interval, seen
    through a window that starts Ng/8 samples early, in every guard and in
    each mode the build runs."""
    origin = []
    index = ORIGIN_FIRST
    for mode in ((0,) if build_mode == 0 else (1, 2)):
        n_fft = 2048 << mode
        n_car = CARRIERS[mode]
        # Pilot steps stay inside +-pi up to N/(2 D) samples, and the output saturates at 128
        limit = min(120.0, n_fft / (2 * delay_spacing(sp_shift)) - 12)
        for guard in range(4):
            # Let the delay of the last symbol out before the clear
            lines.append("W 200")
            lines.append("C")
            lines.append(f"G {guard}")
            backoff = n_fft / 2 ** (5 - guard) / 8
            for delay in (0.0, 5.3, -9.6, 0.6 * limit, -0.9 * limit, limit):
                delay += rng.uniform(-0.5, 0.5)
                k = np.arange(sp_shift * (index % 4), n_car, 4 * sp_shift)
                gain = 2.0**rng.uniform(12.5, 14.0) * np.exp(2j * np.pi * rng.uniform())
                h = gain * np.exp(-2j * np.pi * k * (delay + backoff) / n_fft)
                h += rng.normal(scale=20, size=h.shape) + 1j * rng.normal(scale=20, size=h.shape)
                lines.append(f"P {index} 0 3 {mode} {len(k)}")
                for v in h:
                    lines.append(f"{int(np.round(v.real))} {int(np.round(v.imag))}")
                origin.append((index, delay))
                index += 1
    lines.append("G 0")
    return origin


def slip_section(rng, lines, mode, n_fft, n_car, kc, sp_shift, first=SLIP_FIRST, guard=0, bank=None):
    """Pilots of a static channel through shifted windows and common phase
    steps, and the true channel of every requested symbol in its own window,
    which starts Ng/8 early for the given guard."""
    taps = [(rng.normal() + 1j * rng.normal(), rng.uniform(0, 8)) for _ in range(3)]
    k_all = np.arange(n_car)
    scale = 2.0**13.5 / np.max(np.abs(channel(rng, k_all, n_fft, taps)))
    window = 0
    phase = 0.0
    truth = []
    held = {}
    for n, shift in enumerate(SLIP_SHIFTS):
        index = first + n
        window += shift
        value = int(rng.integers(-3000, 3000)) if n > 0 else 0
        phase += value / 2**16 * 2 * np.pi
        turn = np.exp(2j * np.pi * (k_all - kc) * (window / n_fft - backoff_turns(guard)) + 1j * phase)
        h = channel(rng, k_all, n_fft, taps) * scale * turn
        held[index] = h
        k = np.arange(sp_shift * (index % 4), n_car, 4 * sp_shift)
        lines.append(f"P {index} {shift} {SLIP_EXPONENT} {mode} {len(k)}")
        for v in h[k] / 2**SLIP_EXPONENT:
            lines.append(f"{int(np.round(v.real))} {int(np.round(v.imag))}")
        if n > 0:
            lines.append(f"E {value}")
        if n - 3 in SLIP_REQUESTS:
            request_bank = int(rng.integers(0, 2)) if bank is None else bank
            lines.append(f"R {index - 3} {request_bank} {mode}")
            truth.append((index - 3, held[index - 3]))
    return truth


def channel_delay(values, carriers, n_fft, guard=0):
    """Delay in 1/256 of a 1x sample from the end of the guard interval, from
    the LS slope of the unwrapped pilot phase against k. Each step between
    neighbours first gets back the step of the Ng/8 window back-off and is
    then taken into +-pi."""
    values = np.asarray(values, complex)
    spacing = carriers[1] - carriers[0]
    backoff = np.exp(2j * np.pi * spacing * 2.0 ** (guard - 8))
    steps = np.angle(values[1:] * np.conj(values[:-1]) * backoff)
    phase = np.concatenate([[0.0], np.cumsum(steps)])
    slope = np.polyfit(np.asarray(carriers, float), phase, 1)[0]
    delay = -slope * n_fft / (2 * np.pi)
    return int(np.clip(np.round(delay * 256), -32767, 32767)), delay


class Model:
    """Grid, symbol table and interpolation as the estimator is specified."""

    def __init__(self, shift):
        self.shift = shift
        self.clear()

    def clear(self):
        self.slots = {}
        self.window = 0
        self.phase = 0
        self.last = None
        self.grid = {}

    def pilots(self, index, shift, exponent, values):
        self.window += shift
        self.slots[index % 8] = dict(index=index, exponent=exponent,
                                     window=self.window, phase=self.phase)
        self.last = index % 8
        for i, v in enumerate(values):
            self.grid[(index // 4) % 2, index % 4 + 4 * i] = v

    def cpe(self, value):
        self.phase += value
        self.slots[self.last]["phase"] = self.phase

    def estimate(self, index, mode, coefs, guard):
        n_fft = 2048 << mode
        n_car = CARRIERS[mode]
        kc = (n_car - 1) // 2
        shift = self.shift
        last_pos = (n_car - 1) // shift
        d = self.slots[index % 8]
        exp_out = max(s["exponent"] for s in self.slots.values())
        positions = np.zeros(last_pos + 1, complex)
        for p in range(last_pos + 1):
            held = []
            for bank in range(2):
                slot = self.slots.get(bank * 4 + p % 4)
                if slot is not None and (bank, p) in self.grid:
                    held.append(slot | dict(value=self.grid[bank, p]))
            if len(held) == 2:
                held.sort(key=lambda s: s["index"])
                older = min(max(held[1]["index"] - index, 0), 4) / 4
                weights = [older, 1 - older]
            else:
                weights = [1.0] * len(held)
            for w, s in zip(weights, held):
                delta = d["window"] - s["window"]
                angle = 2 * np.pi * ((shift * p - kc) * (delta / n_fft + backoff_turns(guard))
                                     + (d["phase"] - s["phase"]) / 2**16)
                positions[p] += w * s["value"] * 2.0**s["exponent"] * np.exp(1j * angle)
        estimate = np.zeros(n_car, complex)
        for k in range(n_car):
            j, ph = divmod(k, shift)
            for t in range(8):
                q = min(max(j - 3 + t, 0), last_pos)
                estimate[k] += coefs[ph][t] / COEF_ONE * positions[q]
            estimate[k] *= np.exp(-2j * np.pi * (k - kc) * backoff_turns(guard))
        return estimate, exp_out + 1


def check(stim_path, coef_path, out_path, result_path, delay_path, shift):
    sets = []
    with open(coef_path) as f:
        rows = [[int(v) for v in line.split()] for line in f]
    for s in range(4):
        sets.append(rows[FIR_PHASES * s:FIR_PHASES * (s + 1)])
    delay_stride = delay_spacing(shift) // (4 * shift)
    with open(out_path) as f:
        out_lines = [line.split() for line in f if line.strip()]
    model = Model(shift)
    errors = []
    requests = 0
    worst = 0.0
    sq_err = 0.0
    sq_ref = 0.0
    cursor = 0
    with open(delay_path) as f:
        delay_lines = [[int(v) for v in line.split()] for line in f if line.strip()]
    delays = 0
    delay_worst = 0.0
    delay_range = [np.inf, -np.inf]
    with open(stim_path) as f:
        lines = [line.split() for line in f]
    truth = {}
    with open(truth_path(stim_path)) as f:
        for line in f:
            fields = line.split()
            values = np.array([float(v) for v in fields[1:]])
            truth[int(fields[0])] = values[0::2] + 1j * values[1::2]
    truth_checked = 0
    truth_worst = -np.inf
    with open(origin_path(stim_path)) as f:
        origin = {int(line.split()[0]): float(line.split()[1]) for line in f if line.strip()}
    origin_checked = 0
    origin_worst = 0.0
    guard = 0
    set_of_bank = dict(FIR_SET_OF_BANK)
    n = 0
    while n < len(lines):
        cmd = lines[n]
        n += 1
        if cmd[0] == "C":
            model.clear()
        elif cmd[0] == "G":
            guard = int(cmd[1])
        elif cmd[0] == "F":
            set_of_bank[0] = int(cmd[1])
        elif cmd[0] == "P":
            index, window_shift, exponent, _, count = (int(v) for v in cmd[1:])
            values = [complex(int(lines[n + i][0]), int(lines[n + i][1])) for i in range(count)]
            n += count
            model.pilots(index, window_shift, exponent, values)
            # Delay: each step angle is within about two binary-angle LSBs,
            # which moves the delay by at most 2 N / (256 D) of 1/256 sample,
            # and the output rounding adds half an LSB
            mode = int(cmd[4])
            n_fft = 2048 << mode
            carriers = [shift * (index % 4) + 4 * shift * i for i in range(count)]
            want, physical = channel_delay(values[::delay_stride], carriers[::delay_stride], n_fft,
                                           guard)
            delay_range = [min(delay_range[0], physical), max(delay_range[1], physical)]
            delay_tolerance = 0.5 + 2 * n_fft / (256 * delay_spacing(shift))
            if delays >= len(delay_lines):
                errors.append(f"symbol {index}: no delay")
            else:
                got_index, got, got_kind = delay_lines[delays]
                delay_worst = max(delay_worst, abs(got - want))
                if got_index != index % 2**20 or got_kind != 0:
                    errors.append(f"delay {delays}: symbol {got_index} kind {got_kind}, expected {index}")
                elif abs(got - want) > delay_tolerance:
                    errors.append(f"symbol {index}: delay {got}/256, reference {want}/256")
                # Against the true delay from the end of the guard interval
                if index in origin:
                    true_delay = origin[index] * 256
                    origin_checked += 1
                    origin_worst = max(origin_worst, abs(got - true_delay))
                    if abs(got - true_delay) > ORIGIN_TOLERANCE:
                        errors.append(f"symbol {index} guard {guard} mode {mode}: delay {got}/256, "
                                      f"true delay {true_delay:.1f}/256")
            delays += 1
        elif cmd[0] == "E":
            model.cpe(int(cmd[1]))
        elif cmd[0] in ("R", "Q"):
            index, bank, mode = (int(v) for v in cmd[1:4])
            coefs = sets[set_of_bank[bank]]
            # A position carries at most half an LSB of rounding per rail and
            # a few hundredths of truncation, so below one LSB in complex
            # magnitude. The FIR scales that by its tap sum. Its output is
            # rounded to a quarter LSB (0.18 in magnitude), turned by a phasor
            # whose rails are within 2^-17 (0.71 * 2^-16 of the value), and
            # rounded again (0.71).
            tolerance = [0.89 + sum(abs(c) for c in ph) / COEF_ONE for ph in coefs[:shift]]
            reference, exponent = model.estimate(index, mode, coefs, guard)
            requests += 1
            beats = out_lines[cursor:cursor + len(reference)]
            cursor += len(reference)
            if len(beats) != len(reference):
                errors.append(f"request {index}: {len(beats)} beats, {len(reference)} expected")
                break
            for k, beat in enumerate(beats):
                re, im, exp, carrier, first, last = (int(v) for v in beat)
                if (carrier, first, last) != (k, int(k == 0), int(k == len(reference) - 1)):
                    errors.append(f"request {index} beat {k}: carrier {carrier} first {first} last {last}")
                    break
                if exp != exponent:
                    errors.append(f"request {index}: exponent {exp}, expected {exponent}")
                    break
                error = abs(complex(re, im) * 2.0**exp - reference[k]) / 2.0**exp
                worst = max(worst, error)
                sq_err += error**2
                sq_ref += abs(reference[k] / 2.0**exp) ** 2
                if error > tolerance[k % shift] + abs(reference[k]) / 2.0**exp * 0.71 / 2**16:
                    errors.append(f"request {index} carrier {k}: ({re},{im})*2^{exp}, "
                                  f"reference {reference[k] / 2.0**exp:.2f}*2^{exp}, error {error:.2f} LSB")
            # Against the true channel in the symbol's own window, which no
            # sign or placement error of a window shift would leave intact
            if index in truth and len(beats) == len(reference):
                got = np.array([complex(int(b[0]), int(b[1])) * 2.0 ** int(b[2]) for b in beats])
                inner = slice(SLIP_EDGE, len(reference) - SLIP_EDGE)
                want = truth[index][inner]
                nmse = 10 * np.log10(np.sum(np.abs(got[inner] - want) ** 2) / np.sum(np.abs(want) ** 2))
                truth_checked += 1
                truth_worst = max(truth_worst, nmse)
                if nmse > (BACKOFF_NMSE_DB if index >= BACKOFF_FIRST else SLIP_NMSE_DB):
                    errors.append(f"request {index}: {nmse:.1f} dB from the true channel")
            # The clear during the request takes effect after it
            if cmd[0] == "Q":
                model.clear()
    if cursor != len(out_lines):
        errors.append(f"{len(out_lines) - cursor} unexpected beats")
    if truth_checked != len(truth):
        errors.append(f"{truth_checked} of {len(truth)} estimates checked against the true channel")
    if delays != len(delay_lines):
        errors.append(f"{len(delay_lines)} delays for {delays} symbols")
    if origin_checked != len(origin):
        errors.append(f"{origin_checked} of {len(origin)} delays checked against the true delay")
    sqnr = 10 * np.log10(sq_ref / sq_err) if sq_err > 0 else float("inf")
    delay_text = (f"{delays} delays from {delay_range[0]:.1f} to {delay_range[1]:.1f} samples, "
                  f"worst error {delay_worst:.0f}/256; "
                  f"{origin_checked} delays in every guard at worst {origin_worst:.1f}/256 "
                  f"from the true delay; ")
    summary = (f"shift {shift}: {requests} requests, worst error {worst:.2f} LSB, SQNR {sqnr:.1f} dB; "
               + delay_text +
               f"{truth_checked} estimates across slips at worst {truth_worst:.1f} dB from the true channel")
    print(summary)
    for e in errors[:20]:
        print(e)
    with open(result_path, "w") as f:
        if errors or requests == 0 or delays == 0 or origin_checked == 0:
            f.write(f"FAIL\n{errors[0] if errors else 'no requests or no delays'}\n")
        else:
            f.write(f"PASS\n{summary}\n")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    g = sub.add_parser("gen")
    g.add_argument("stim")
    g.add_argument("coef")
    g.add_argument("--seed", type=int, default=1)
    g.add_argument("--mode", type=int, default=0)
    g.add_argument("--scenario", default="full")
    g.add_argument("--shift", type=int, default=3)
    c = sub.add_parser("check")
    c.add_argument("stim")
    c.add_argument("coef")
    c.add_argument("out")
    c.add_argument("result")
    c.add_argument("delay")
    c.add_argument("--shift", type=int, default=3)
    args = parser.parse_args()
    if args.cmd == "gen":
        generate(args.stim, args.coef, args.seed, args.mode, args.scenario, args.shift)
    else:
        check(args.stim, args.coef, args.out, args.result, args.delay, args.shift)
    return 0


if __name__ == "__main__":
    sys.exit(main())
