#!/usr/bin/env python3
"""Stimulus and reference model for the erd_cpc unit test."""
import argparse
import sys

import numpy as np

CORDIC_GAIN = float(np.prod(np.sqrt(1.0 + 2.0 ** (-2.0 * np.arange(16)))))
LAG_SHIFT = 6
CARRIERS = {0: 1705, 1: 3409, 2: 6817}


def sizes(mode, guard):
    n = 2048 << mode
    return n, n >> (5 - guard)


def generate(args):
    rng = np.random.default_rng(args.seed)
    n, ng = sizes(args.mode, args.guard)
    period = n + ng
    carriers = CARRIERS[args.mode]
    centre = (carriers - 1) // 2
    bins = (np.arange(carriers) - centre) % n

    # QPSK symbols with a cyclic prefix, unit power per sample
    chunks = []
    for _ in range(args.symbols):
        spectrum = np.zeros(n, complex)
        spectrum[bins] = (rng.choice([-1, 1], carriers) + 1j * rng.choice([-1, 1], carriers)) / np.sqrt(2)
        body = np.fft.ifft(spectrum) * n / np.sqrt(carriers)
        chunks.append(np.concatenate([body[-ng:], body]))
    stream = np.concatenate(chunks)[args.offset:]

    # Fractional carrier offset and noise
    index = np.arange(len(stream))
    stream = stream * np.exp(2j * np.pi * args.cfo * index / n)
    noise = (rng.standard_normal(len(stream)) + 1j * rng.standard_normal(len(stream))) / np.sqrt(2)
    stream = stream + noise * 10 ** (-args.snr / 20)

    # 1x stream LSBs, complex RMS about 2048 before noise
    scaled = stream * args.rms
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    with open(args.stim, "w") as f:
        for a, b in zip(re, im):
            f.write(f"{a & 0xFFFF:04x} {b & 0xFFFF:04x}\n")
    with open(args.truth, "w") as f:
        f.write(f"theta {(-args.offset) % period}\ncfo {args.cfo}\n")


def read_stim(path):
    data = np.loadtxt(path, dtype=str)
    re = np.array([int(v, 16) for v in data[:, 0]], np.int64)
    im = np.array([int(v, 16) for v in data[:, 1]], np.int64)
    re = np.where(re >= 32768, re - 65536, re)
    im = np.where(im >= 32768, im - 65536, im)
    return re, im


def cut(values):
    return np.clip((values + (1 << (LAG_SHIFT - 1))) >> LAG_SHIFT, -127, 127)


class Model:
    """Thesis estimator on the same 8-bit samples, in exact integers and floats."""

    def __init__(self, re, im, mode, guard, rho):
        self.n, self.ng = sizes(mode, guard)
        self.period = self.n + self.ng
        self.rho = rho
        n, ng = self.n, self.ng
        q = cut(re) + 1j * cut(im)
        t = q[:-n] * np.conj(q[n:])
        energy = np.abs(q[:-n]) ** 2 + np.abs(q[n:]) ** 2
        csum_t = np.concatenate([[0], np.cumsum(t)])
        csum_l = np.concatenate([[0], np.cumsum(energy)])
        count = len(t) - ng + 1
        self.gamma = csum_t[ng:ng + count] - csum_t[:count]
        self.phi = (csum_l[ng:ng + count] - csum_l[:count]) / 2
        self.metric = np.abs(self.gamma) - rho / 256 * self.phi

    def coarse(self):
        return int(np.argmax(self.metric[: self.period]))

    def window_start(self, coarse):
        return (coarse - self.n // 2) % self.period

    def fine_sum(self, coarse, passes):
        start = self.window_start(coarse)
        acc = np.zeros(self.n + 1)
        for k in range(passes):
            first = self.period + start + k * self.period
            acc += self.metric[first: first + self.n + 1]
        return start, acc

    def angle(self, theta, armed_at, passes):
        first = armed_at + (theta - armed_at) % self.period
        total = sum(self.gamma[first + k * self.period] for k in range(passes))
        return np.angle(total), first


def wrap(value, modulus):
    return (value + modulus // 2) % modulus - modulus // 2


def check(args):
    re, im = read_stim(args.stim)
    truth = dict(line.split() for line in open(args.truth))
    model = Model(re, im, args.mode, args.guard, args.rho)
    passes = max(args.lfine, 1)
    metrics, coarse, fine, angle, armed = [], [], [], [], None
    done = False
    for line in open(args.result):
        f = line.split()
        if not f:
            continue
        if f[0] == "M":
            metrics.append((int(f[1]), int(f[2])))
        elif f[0] == "C":
            coarse.append(int(f[1]))
        elif f[0] == "F":
            fine.append(int(f[1]))
        elif f[0] == "S":
            armed = int(f[1])
        elif f[0] == "A":
            angle.append(int(f[1]))
        elif f[0] == "DONE":
            done = True
    errors = []
    if args.log:
        for line in open(args.log):
            if "%Error" in line or "Assertion failed" in line or "%Fatal" in line:
                errors.append("simulation: " + line.strip())
                break
    if not done:
        errors.append("testbench did not finish")
    if len(coarse) != 1 or len(fine) != 1 or len(angle) != 1 or armed is None:
        errors.append(f"expected one estimate each, got coarse {len(coarse)} fine {len(fine)} angle {len(angle)}")
        return errors, {}

    # Metric stream: positions in order, values against the model at CORDIC scale
    worst = 0.0
    for i, (pos, value) in enumerate(metrics):
        if pos != i % model.period:
            errors.append(f"metric {i} at position {pos}")
            break
        expected = CORDIC_GAIN * model.metric[i]
        tolerance = 48 + 3e-5 * CORDIC_GAIN * model.rho / 256 * model.phi[i]
        worst = max(worst, abs(value - expected) / tolerance)
        if abs(value - expected) > tolerance:
            errors.append(f"metric {i}: {value} against {expected:.1f}")
            break
    tie = 2 * (48 + 3e-5 * model.rho / 256 * np.max(model.phi)) / CORDIC_GAIN

    # Coarse timing
    expected_coarse = model.coarse()
    distance = wrap(coarse[0] - expected_coarse, model.period)
    if abs(distance) > 1 or model.metric[coarse[0]] < model.metric[expected_coarse] - tie:
        errors.append(f"coarse {coarse[0]} against {expected_coarse}")

    # Fine timing, tie tolerance scaled with the number of passes
    start, acc = model.fine_sum(coarse[0], passes)
    best = int(np.argmax(acc))
    expected_fine = (start + best) % model.period
    index = (fine[0] - start) % model.period
    distance = wrap(fine[0] - expected_fine, model.period)
    if index > model.n or abs(distance) > 1 or acc[index] < acc[best] - passes * tie:
        errors.append(f"fine {fine[0]} against {expected_fine}")
    theta_true = int(truth["theta"])
    if abs(wrap(expected_fine - theta_true, model.period)) > 2:
        errors.append(f"model fine timing {expected_fine} far from the true boundary {theta_true}")

    # Fractional offset at the reported position
    turns, first = model.angle(fine[0], armed, passes)
    expected_angle = int(np.round(turns / (2 * np.pi) * 65536))
    angle_error = wrap(angle[0] - expected_angle, 65536)
    if abs(angle_error) > 4:
        errors.append(f"angle {angle[0]} against {expected_angle}")
    cfo = -angle[0] / 65536
    if abs(cfo - float(truth["cfo"])) > 0.02:
        errors.append(f"offset {cfo:.4f} carriers against the true {truth['cfo']}")

    figures = {
        "coarse": f"{coarse[0]}/{expected_coarse}",
        "fine": f"{fine[0]}/{expected_fine}/true {theta_true}",
        "angle": f"{angle[0]}/{expected_angle}",
        "cfo": f"{cfo:.4f}/{truth['cfo']}",
        "metric_err": f"{worst:.2f} of tolerance",
        "metrics": len(metrics),
    }
    return errors, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("--stim", required=True)
    parser.add_argument("--truth", required=True)
    parser.add_argument("--result")
    parser.add_argument("--verdict")
    parser.add_argument("--log")
    parser.add_argument("--mode", type=int, default=0)
    parser.add_argument("--guard", type=int, default=0)
    parser.add_argument("--rho", type=int, default=230)
    parser.add_argument("--lfine", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=int, default=700)
    parser.add_argument("--cfo", type=float, default=0.3)
    parser.add_argument("--snr", type=float, default=10.0)
    parser.add_argument("--rms", type=float, default=2048.0)
    parser.add_argument("--symbols", type=int, default=16)
    args = parser.parse_args()
    if args.command == "gen":
        generate(args)
        return 0
    try:
        errors, figures = check(args)
    except (OSError, ValueError) as err:
        errors, figures = [f"checker could not run: {err}"], {}
    summary = " ".join(f"{k}={v}" for k, v in figures.items())
    with open(args.verdict, "w") as f:
        if errors:
            f.write(f"FAIL\n{errors[0]}\n{summary}\n")
        else:
            f.write(f"PASS\n{summary}\n")
    print("\n".join(errors) if errors else "PASS " + summary)
    return 0


if __name__ == "__main__":
    sys.exit(main())
