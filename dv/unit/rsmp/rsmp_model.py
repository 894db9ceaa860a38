#!/usr/bin/env python3
"""Stimulus generator and double-precision reference model for erd_rsmp."""
import sys

import numpy as np

Q30 = 1 << 30
TURN = 1 << 32
SCALE = 8.0

# Half-band taps at +-1, +-3, .. +-21 from the centre, Q0.16; the centre is 1/2
HB_TAPS = [20734, -6653, 3688, -2334, 1538, -1016, 656, -407, 237, -125, 66]

# Error budget against the model, in output LSBs and dB
MAX_ERROR = 8.0
MIN_SNR_DB = 60.0


def halfband():
    h = np.zeros(43)
    h[21] = 0.5
    for k, tap in enumerate(HB_TAPS, start=1):
        h[21 + 2 * k - 1] = tap / 65536.0
        h[21 - 2 * k + 1] = tap / 65536.0
    return h


def q30(value):
    return int(round(value * Q30))


class Stimulus:
    def __init__(self):
        self.lines = []

    def config(self, ratio, recip, freq_acq=0, freq_trk=0, dc_shift=10):
        self.lines.append(f"C {ratio} {recip} {freq_acq} {freq_trk} {dc_shift}")

    def samples(self, data, gaps):
        for value, gap in zip(data, gaps):
            self.lines.append(f"S {gap} {int(value.real)} {int(value.imag)}")

    def add(self, line):
        self.lines.append(line)

    def write(self, name):
        with open(name, "w") as f:
            f.write("\n".join(self.lines + ["Q"]) + "\n")


def signal(rng, n, kind, amplitude=900.0, offset=0.0):
    t = np.arange(n)
    if kind == "tone":
        x = amplitude * np.exp(2j * np.pi * 0.0731 * t + 0.3j)
        x += 0.3 * amplitude * np.exp(-2j * np.pi * 0.1873 * t)
    else:
        x = amplitude * 0.5 * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    x = x + offset
    x = np.round(x.real) + 1j * np.round(x.imag)
    return np.clip(x.real, -2048, 2047) + 1j * np.clip(x.imag, -2048, 2047)


def gaps_for(rng, n, spacing):
    if spacing == "exact":
        return np.full(n, 8)
    return rng.integers(8, 13, n)


# ---------------------------------------------------------------------------
# Model
# ---------------------------------------------------------------------------


def parse_stimulus(name):
    """Splits the stimulus into runs that start from a cleared state."""
    runs = []
    cfg = dict(ratio=Q30, recip=Q30, freq_acq=0, freq_trk=0, freq=0, dc_shift=10)
    current = None
    enabled = False
    slips = []
    for line in open(name):
        f = line.split()
        if not f:
            continue
        op = f[0]
        if op == "C":
            cfg = dict(ratio=int(f[1]), recip=int(f[2]), freq_acq=int(f[3]), freq_trk=int(f[4]),
                       freq=(int(f[3]) + int(f[4])) % TURN, dc_shift=int(f[5]))
        elif op == "F":
            cfg = dict(cfg, freq_trk=int(f[1]), freq=(cfg["freq_acq"] + int(f[1])) % TURN)
        elif op in ("R", "E"):
            enabled = op == "E" and f[1] != "0"
            current = None
        elif op == "S":
            if enabled:
                if current is None:
                    current = dict(cfg=dict(cfg), samples=[])
                    runs.append(current)
                current["samples"].append(complex(int(f[2]), int(f[3])))
        elif op == "L":
            slips.append(int(f[1]))
    return runs, slips


def model_run(run):
    cfg = run["cfg"]
    x = np.array(run["samples"], dtype=complex)
    # DC removal
    y = np.zeros(len(x), dtype=complex)
    dc = 0.0
    for n, value in enumerate(x):
        if cfg["dc_shift"] == 0:
            y[n] = value
        else:
            y[n] = value - dc
            dc += y[n] * 2.0 ** -cfg["dc_shift"]
    # NCO and cubic Lagrange interpolation on taps y[n-3..n]
    w_word = cfg["ratio"]
    w = w_word / Q30
    xi0 = cfg["recip"] / Q30
    xi = xi0 * (2.0 - xi0 * w)
    padded = np.concatenate([np.zeros(3, dtype=complex), y])
    eta = 0
    twice = []
    for n in range(len(y)):
        xm1, x0, x1, x2 = padded[n:n + 4]
        step = eta - w_word
        mus = []
        if step < 0:
            mus.append(eta / Q30 * xi)
            if step < -Q30:
                mus.append((eta + Q30) / Q30 * xi)
        eta = step % Q30
        for mu in mus:
            c_m1 = -mu * (mu - 1) * (mu - 2) / 6
            c_0 = (mu + 1) * (mu - 1) * (mu - 2) / 2
            c_1 = -(mu + 1) * mu * (mu - 2) / 2
            c_2 = (mu + 1) * mu * (mu - 1) / 6
            twice.append(c_m1 * xm1 + c_0 * x0 + c_1 * x1 + c_2 * x2)
    twice = np.array(twice, dtype=complex)
    # Half-band, an output at every odd 2x sample
    h = halfband()
    full = np.convolve(twice, h)[:len(twice)]
    once = full[1::2]
    # Derotation, the phase including the sample's own step
    phase = (np.arange(1, len(once) + 1, dtype=object) * cfg["freq"]) % TURN
    angle = np.array([float(p) for p in phase]) / TURN
    out = once * np.exp(-2j * np.pi * angle) * SCALE
    return np.clip(out.real, -32768, 32767) + 1j * np.clip(out.imag, -32768, 32767), len(twice)


def parse_log(name):
    outputs = []
    events = []
    end = None
    for line in open(name):
        f = line.split()
        if f[0] == "O":
            outputs.append((int(f[1]), complex(int(f[2]), int(f[3]))))
        elif f[0] == "END":
            end = int(f[2])
        else:
            events.append(f)
    return outputs, events, end


def compare(rtl, model, what):
    n = min(len(rtl), len(model))
    if n == 0:
        return False, f"{what}: no samples"
    err = np.asarray(rtl[:n]) - np.asarray(model[:n])
    power = np.mean(np.abs(model[:n]) ** 2)
    noise = np.mean(np.abs(err) ** 2)
    snr = 10 * np.log10(power / max(noise, 1e-12))
    worst = np.max(np.abs(err))
    ok = worst <= MAX_ERROR and snr >= MIN_SNR_DB
    return ok, f"{what}: {n} samples, max error {worst:.2f} LSB, SNR {snr:.1f} dB"


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------

RATIO_CASES = {
    "w1": (1.0, "tone", "exact"),
    "w1_noise": (1.0, "noise", "random"),
    "ppm_plus": (1.0 + 200e-6, "tone", "random"),
    "ppm_plus_noise": (1.0 + 200e-6, "noise", "exact"),
    "ppm_minus": (1.0 - 200e-6, "noise", "random"),
    "w075": (0.75, "tone", "exact"),
    "w075_noise": (0.75, "noise", "random"),
    "w13": (1.3, "tone", "random"),
}


def gen(case, name, rng):
    st = Stimulus()
    st.add("W 4")
    if case in RATIO_CASES:
        ratio, kind, spacing = RATIO_CASES[case]
        st.config(q30(ratio), q30(1.0 / ratio), freq_acq=0x01234567, freq_trk=-0x00012345 % TURN,
                  dc_shift=8)
        st.add("E 1")
        n = 3000
        st.samples(signal(rng, n, kind, offset=37 - 21j), gaps_for(rng, n, spacing))
    elif case in ("count_plus", "count_minus"):
        ratio = 1.0 + 200e-6 if case == "count_plus" else 1.0 - 200e-6
        st.config(q30(ratio), q30(1.0 / ratio), dc_shift=10)
        st.add("E 1")
        n = int(round(2 * (8192 + 2048) / ratio))
        st.samples(signal(rng, n, "noise"), gaps_for(rng, n, "exact"))
    elif case == "derot":
        # DC input with DC removal off, so the output is the rotating phasor
        freq = 0x0AD70000 + 0x1234
        st.config(Q30, Q30, freq_acq=freq, freq_trk=0, dc_shift=0)
        st.add("E 1")
        n = 2 * 4096 + 1000
        st.samples(np.full(n, 1500 + 0j), gaps_for(rng, n, "exact"))
        st.add("F 1000000")
        st.samples(np.full(600, 1500 + 0j), gaps_for(rng, 600, "random"))
    elif case == "slip":
        st.config(Q30, Q30, freq_acq=0x00800000, dc_shift=10)
        st.add("E 1")
        data = signal(rng, 4000, "tone")
        gaps = gaps_for(rng, 4000, "exact")
        cuts = [(500, 3), (1200, -2), (2000, 4), (2800, -4), (3400, 1)]
        start = 0
        for at, count in cuts:
            st.samples(data[start:at], gaps[start:at])
            st.add(f"L {count}")
            start = at
        st.samples(data[start:], gaps[start:])
    elif case == "reset":
        st.config(q30(1.0 + 200e-6), q30(1.0 / (1.0 + 200e-6)), freq_acq=0x00400000, dc_shift=6)
        st.add("E 1")
        data = signal(rng, 3000, "noise", offset=100)
        gaps = gaps_for(rng, 3000, "random")
        st.samples(data[:1000], gaps[:1000])
        st.add("R 3")
        st.add("W 12")
        st.add("E 1")
        st.samples(data[1000:2000], gaps[1000:2000])
        st.add("E 0")
        st.add("W 3")
        st.add("E 1")
        st.samples(data[2000:], gaps[2000:])
    else:
        raise SystemExit(f"unknown case {case}")
    st.write(name)


def split_outputs(outputs, events):
    """Groups RTL outputs by run, cutting at every reset or enable change."""
    cuts = [int(e[1]) for e in events if e[0] in ("R", "E")]
    groups = [[] for _ in range(len(cuts) + 1)]
    for cyc, value in outputs:
        index = sum(1 for c in cuts if cyc > c)
        groups[index].append(value)
    return [g for g in groups if g]


def check(case, stim, log):
    runs, slips = parse_stimulus(stim)
    outputs, events, end = parse_log(log)
    if end is None:
        return False, "log incomplete"
    rtl = [v for _, v in outputs]
    notes = []
    ok = True

    if case in RATIO_CASES:
        model, _ = model_run(runs[0])
        if len(rtl) != len(model):
            ok = False
            notes.append(f"count {len(rtl)}, model {len(model)}")
        good, text = compare(rtl, model, case)
        ok &= good
        notes.append(text)

    elif case in ("count_plus", "count_minus"):
        model, twice = model_run(runs[0])
        ratio = runs[0]["cfg"]["ratio"] / Q30
        inputs = len(runs[0]["samples"])
        ideal = inputs * ratio / 2
        ok = len(rtl) == len(model) and abs(len(rtl) - ideal) <= 1.0
        notes.append(f"{inputs} inputs, {len(rtl)} outputs, model {len(model)}, ideal {ideal:.2f}")
        good, text = compare(rtl, model, case)
        ok &= good
        notes.append(text)

    elif case == "derot":
        # The model runs at the first frequency word, which holds for 4596 outputs
        model, _ = model_run(runs[0])
        freq = runs[0]["cfg"]["freq"]
        good, text = compare(rtl[:4500], model[:4500], "derot")
        ok &= good
        notes.append(text)
        # Frequency from a line fit of the unwrapped phase; the phase noise of a
        # 12000 LSB phasor puts the fit's spread near one word LSB
        z = np.asarray(rtl[100:4400])
        phase = -np.unwrap(np.angle(z)) / (2 * np.pi)
        slope = np.polyfit(np.arange(len(z)), phase, 1)[0]
        want = freq / TURN
        freq_err = abs(slope - want) * TURN
        ok &= freq_err < 16.0
        notes.append(f"frequency error {freq_err:.2f} word LSB")
        # Spur-free range of the rotated phasor
        seg = np.asarray(rtl[200:4296])
        win = np.blackman(len(seg)) ** 2
        spec = np.abs(np.fft.fft(seg * win)) ** 2
        peak = int(np.argmax(spec))
        mask = np.ones(len(spec), bool)
        mask[[(peak + k) % len(spec) for k in range(-12, 13)]] = False
        sfdr = 10 * np.log10(spec[peak] / np.max(spec[mask]))
        ok &= sfdr >= 70.0
        notes.append(f"SFDR {sfdr:.1f} dB")
        # A new word changes the step once and never jumps the phase. Steps are
        # told apart at half their difference, far above the phase noise.
        z = np.asarray(rtl[4400:])
        step = (-np.angle(z[1:] * np.conj(z[:-1])) / (2 * np.pi)) % 1.0 * TURN
        new = runs[0]["cfg"]["freq_acq"] + 1000000
        tolerance = 400000
        labels = [0 if abs(s - freq) < tolerance else 1 if abs(s - new) < tolerance else -1
                  for s in step]
        changes = sum(1 for a, b in zip(labels, labels[1:]) if a != b)
        steady = -1 not in labels and changes == 1 and labels[0] == 0
        ok &= steady
        notes.append(f"frequency change {'clean' if steady else 'broken'}")

    elif case == "slip":
        model, _ = model_run(runs[0])
        marks = [(int(e[2]), int(e[3])) for e in events if e[0] == "L"]
        expect = len(model) - sum(c for c, _ in marks)
        if len(rtl) != expect:
            ok = False
        notes.append(f"outputs {len(rtl)}, model {len(model)}, expected after slips {expect}")
        # Walk both sequences, allowing the edits exactly where each command acts
        i = j = 0
        for count, before in marks:
            while i < before and i < len(rtl):
                if abs(rtl[i] - model[j]) > MAX_ERROR:
                    ok = False
                    notes.append(f"mismatch at output {i} before slip {count}")
                    break
                i += 1
                j += 1
            if count > 0:
                j += count
            else:
                # Each repeat copies the output just before it, and a real
                # output follows before the next repeat
                for r in range(-count):
                    if rtl[i] != rtl[i - 1]:
                        if abs(rtl[i] - model[j]) > MAX_ERROR or rtl[i + 1] != rtl[i]:
                            ok = False
                            notes.append(f"no repeat at output {i}")
                            break
                        i += 1
                        j += 1
                    i += 1
                    if r < -count - 1:
                        if abs(rtl[i] - model[j]) > MAX_ERROR:
                            ok = False
                            notes.append(f"mismatch at output {i} in stuff")
                        i += 1
                        j += 1
        good, text = compare(rtl[i:], model[j:], "after slips")
        ok &= good
        notes.append(text)

    elif case == "reset":
        groups = split_outputs(outputs, events)
        if len(groups) != 3 or len(runs) != 3:
            return False, f"{len(groups)} output groups, {len(runs)} runs"
        for index, (group, run) in enumerate(zip(groups, runs)):
            model, _ = model_run(run)
            if index < 2:
                # Samples still in the pipeline at the cut are lost
                good = len(model) - 4 <= len(group) <= len(model)
                model = model[:len(group)]
            else:
                good = len(group) == len(model)
            g, text = compare(group, model, f"run {index}")
            ok &= good and g
            notes.append(text)
    return ok, "; ".join(notes)


def main():
    if sys.argv[1] == "gen":
        case, name = sys.argv[2], sys.argv[3]
        rng = np.random.default_rng(sum(map(ord, case)) + 1220)
        gen(case, name, rng)
    elif sys.argv[1] == "check":
        case, stim, log, result = sys.argv[2:6]
        try:
            ok, text = check(case, stim, log)
        except (OSError, ValueError, IndexError) as err:
            ok, text = False, f"checker error: {err}"
        with open(result, "w") as f:
            f.write(("PASS" if ok else "FAIL") + "\n" + text + "\n")
        print(("PASS " if ok else "FAIL ") + text)


if __name__ == "__main__":
    main()
