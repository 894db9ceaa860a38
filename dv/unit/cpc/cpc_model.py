#!/usr/bin/env python3
"""Stimulus and reference model for the erd_cpc unit test."""
import argparse
import sys

import numpy as np

CORDIC_GAIN = float(np.prod(np.sqrt(1.0 + 2.0 ** (-2.0 * np.arange(16)))))
CORDIC_GAIN_Q14 = 26981
GAIN_FRAC = 14
RHO_FRAC = 9
# The first low-pass product is centred on the ninth pair
LOWPASS_FIRST = 8
LAG_SHIFT = 6
CARRIERS = {0: 1705, 1: 3409, 2: 6817}
# Third-band low-pass of the frequency path in Q10, centre tap first
LOWPASS = [342, 273, 123, 0, -39, -22, 0, 5, 1]
LOWPASS_FRAC = 10
# Products left out at each end of the frequency window, whose filter taps reach past the guard
EDGE = len(LOWPASS) - 1


def sizes(mode, guard):
    n = 2048 << mode
    return n, n >> (5 - guard)


def ofdm_symbols(rng, mode, guard, count):
    """QPSK symbols with a cyclic prefix, unit power per sample."""
    n, ng = sizes(mode, guard)
    carriers = CARRIERS[mode]
    centre = (carriers - 1) // 2
    bins = (np.arange(carriers) - centre) % n
    chunks = []
    for _ in range(count):
        spectrum = np.zeros(n, complex)
        spectrum[bins] = (rng.choice([-1, 1], carriers) + 1j * rng.choice([-1, 1], carriers)) / np.sqrt(2)
        body = np.fft.ifft(spectrum) * n / np.sqrt(carriers)
        chunks.append(np.concatenate([body[-ng:], body]))
    return chunks


def resample(stream, ratio):
    """Receiver clock fast by ratio: windowed-sinc interpolation at k / (1 + ratio)."""
    half = 16
    times = np.arange(int(len(stream) * (1 + ratio)) - 2 * half) / (1 + ratio)
    base = np.floor(times).astype(np.int64)
    taps = np.arange(-half + 1, half + 1)
    offset = times[:, None] - (base[:, None] + taps[None, :])
    weight = np.sinc(offset) * (0.5 + 0.5 * np.cos(np.pi * offset / half))
    index = np.clip(base[:, None] + taps[None, :], 0, len(stream) - 1)
    return np.sum(stream[index] * weight, axis=1)


def generate(args):
    rng = np.random.default_rng(args.seed)
    n, ng = sizes(args.mode, args.guard)
    period = n + ng

    # The first segment is mode and guard of the arguments, a second one follows on request
    chunks = ofdm_symbols(rng, args.mode, args.guard, args.symbols)
    change = None
    if args.symbols2:
        change = args.symbols * period - args.offset
        chunks += ofdm_symbols(rng, args.mode2, args.guard2, args.symbols2)
    stream = np.concatenate(chunks)[args.offset:]
    if args.sco:
        stream = resample(stream, args.sco * 1e-6)
    # Noise alone for whole periods ahead of the signal, as before a tuner has settled
    stream = np.concatenate([np.zeros(args.lead_noise * period, complex), stream])

    # Fractional carrier offset and noise
    index = np.arange(len(stream))
    stream = stream * np.exp(2j * np.pi * args.cfo * index / n)
    noise = (rng.standard_normal(len(stream)) + 1j * rng.standard_normal(len(stream))) / np.sqrt(2)
    stream = stream + noise * 10 ** (-args.snr / 20)

    # Samples lost in a dropout, after which every boundary comes that much earlier
    drop_start, drop_length = args.drop
    stream = np.delete(stream, np.arange(drop_start, drop_start + drop_length))

    # 1x stream LSBs, complex RMS about 2048 before noise
    scaled = stream * args.rms
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    with open(args.stim, "w") as f:
        for a, b in zip(re, im):
            f.write(f"{a & 0xFFFF:04x} {b & 0xFFFF:04x}\n")
    with open(args.truth, "w") as f:
        f.write(f"theta {(-args.offset - drop_length) % period}\ncfo {args.cfo}\nmode {args.mode}\nguard {args.guard}\n")
        f.write(f"sco {args.sco}\nlead {args.lead_noise * period}\n")
        if change is not None:
            f.write(f"change {change}\nmode2 {args.mode2}\nguard2 {args.guard2}\n")


def read_stim(path):
    data = np.loadtxt(path, dtype=str)
    re = np.array([int(v, 16) for v in data[:, 0]], np.int64)
    im = np.array([int(v, 16) for v in data[:, 1]], np.int64)
    re = np.where(re >= 32768, re - 65536, re)
    im = np.where(im >= 32768, im - 65536, im)
    return re, im


def cut(values):
    return np.clip((values + (1 << (LAG_SHIFT - 1))) >> LAG_SHIFT, -127, 127)


def lowpass(values):
    """Frequency-path filter on one real lane of 8-bit samples, centred, rounded to 8 bits."""
    taps = np.array(LOWPASS[:0:-1] + LOWPASS, np.int64)
    delay = len(LOWPASS) - 1
    acc = np.convolve(values, taps)[delay:delay + len(values)]
    return np.clip((acc + (1 << (LOWPASS_FRAC - 1))) >> LOWPASS_FRAC, -127, 127)


def window_sums(values, ng):
    total = np.concatenate([[0], np.cumsum(values)])
    return total[ng:] - total[:-ng]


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
        # Rho term of the full-band metric as the RTL forms it, at the CORDIC scale
        phi_sum = np.rint(2 * self.phi).astype(np.int64)
        self.term = (rho * phi_sum * CORDIC_GAIN_Q14) >> (RHO_FRAC + GAIN_FRAC)
        qf_re, qf_im = lowpass(cut(re)), lowpass(cut(im))
        qf = qf_re + 1j * qf_im
        self.t_lowpass = qf[:-n] * np.conj(qf[n:])
        # Low-pass metric in exact integers: sums of the filtered products, the
        # shift-and-add magnitude and the rho term
        a_re, a_im, b_re, b_im = qf_re[:-n], qf_im[:-n], qf_re[n:], qf_im[n:]
        g_re = window_sums(a_re * b_re + a_im * b_im, ng)
        g_im = window_sums(a_im * b_re - a_re * b_im, ng)
        phi_lp = window_sums(a_re**2 + a_im**2 + b_re**2 + b_im**2, ng)
        large = np.maximum(np.abs(g_re), np.abs(g_im))
        small = np.minimum(np.abs(g_re), np.abs(g_im))
        mag = np.maximum(large, large - (large >> 3) + (small >> 1))
        self.lp_term = (rho * phi_lp) >> RHO_FRAC
        self.lp_metric = mag - self.lp_term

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
        total = sum(np.sum(self.t_lowpass[first + k * self.period + EDGE:first + k * self.period + self.ng - EDGE])
                    for k in range(passes))
        return np.angle(total), first


PEAK_COARSE, PEAK_LOWPASS, PEAK_WAIT, PEAK_FINE, PEAK_CHECK, PEAK_DONE = range(6)


def replay(events, n, period, passes):
    """Coarse and fine timing of erd_cpc_peak, clock by clock, on the two logged
    metric streams. Events are (clock, band, position, metric, term), band 0 for
    the full band and 1 for the low pass. Returns the accepted coarse positions and
    the fine positions, each with its clock."""
    by_clock = {}
    for clock, band, pos, metric, term in events:
        by_clock.setdefault(clock, {})[band] = (pos, metric, term)
    clocks = sorted({c + d for c in by_clock for d in range(8)})
    last_index = period - 1
    st = PEAK_COARSE
    count, end = [0, 0], [False, False]
    cmax, cterm, cpos = [0, 0], [0, 0], [0, 0]
    band = start = 0
    f1 = None
    f2 = None
    f3 = None
    pass_r = 0
    acc, acc_end = {}, 0
    fmax = fterm = findex = 0
    fine_end = False
    fine_out = None
    coarse, fine = [], []
    for clock in clocks:
        inputs = by_clock.get(clock, {})
        if fine_out is not None:
            fine.append((fine_out, clock))
        searching = st in (PEAK_COARSE, PEAK_LOWPASS)
        counting = [b in inputs and searching and not end[b] for b in range(2)]
        takes = [counting[b] and (count[b] == 0 or inputs[b][1] > cmax[b]) for b in range(2)]
        take_full = st == PEAK_COARSE and end[0] and 4 * cmax[0] + cterm[0] >= 0
        take_low = st == PEAK_LOWPASS and end[1] and 2 * cmax[1] + cterm[1] > 0
        drop_low = st == PEAK_LOWPASS and end[1] and 2 * cmax[1] + cterm[1] <= 0
        chosen = cpos[1] if st == PEAK_LOWPASS else cpos[0]
        if take_full or take_low:
            coarse.append((chosen, clock))
        cur_pass = 1 if st == PEAK_WAIT else pass_r
        f1_take = f1 is not None and (st == PEAK_FINE or f1[0] == 0)
        fine_ok = 2 * fmax + fterm > 0
        restart = drop_low or (fine_end and not fine_ok)

        # Next state of every register
        n_f1 = None
        if band in inputs and st in (PEAK_WAIT, PEAK_FINE):
            n_f1 = ((inputs[band][0] - start) % period, inputs[band][1], inputs[band][2])
        n_f2 = None
        if f1_take:
            n_f2 = (f1[0], f1[1], f1[2], cur_pass == 1, cur_pass == passes)
        n_f3 = None
        if f2 is not None:
            index, metric, term, first, last = f2
            prev = 0 if first else (acc.get(index, 0) if index < last_index else acc_end)
            total = prev + metric
            if index < last_index:
                acc[index] = total
            else:
                acc_end = total
            if last:
                n_f3 = (index, total, term * passes)
        n_fine_end = f3 is not None and f3[0] == last_index
        if f3 is not None and (f3[0] == 0 or f3[1] > fmax):
            n_fmax, n_fterm, n_findex = f3[1], f3[2], f3[0]
        else:
            n_fmax, n_fterm, n_findex = fmax, fterm, findex
        fine_out = (start + findex) % period if fine_end and fine_ok else None

        end_now = list(end)
        if restart:
            count, end = [0, 0], [False, False]
        else:
            for b in range(2):
                if counting[b]:
                    end[b] = count[b] == period - 1
                    count[b] += 1
        for b in range(2):
            if takes[b]:
                cpos[b], cmax[b], cterm[b] = inputs[b]
        if take_full or take_low:
            band = int(take_low)
            start = (chosen - n // 2) % period
        if restart:
            st, pass_r = PEAK_COARSE, 0
        else:
            nxt = st
            if st == PEAK_COARSE and end_now[0]:
                nxt = PEAK_WAIT if take_full else PEAK_LOWPASS
            if take_low:
                nxt = PEAK_WAIT
            if f1_take:
                nxt = PEAK_FINE
                pass_r = cur_pass
                if f1[0] == last_index:
                    pass_r = cur_pass + 1
                    if cur_pass == passes:
                        nxt = PEAK_CHECK
            if fine_end:
                nxt = PEAK_DONE
            st = nxt
        f1, f2, f3 = n_f1, n_f2, n_f3
        fmax, fterm, findex = n_fmax, n_fterm, n_findex
        fine_end = n_fine_end
    return coarse, fine


def wrap(value, modulus):
    return (value + modulus // 2) % modulus - modulus // 2


def check(args):
    re, im = read_stim(args.stim)
    truth = dict(line.split() for line in open(args.truth))
    model = Model(re, im, args.mode, args.guard, args.rho)
    passes = max(args.lfine, 1)
    metrics, lowpass_metrics, coarse, fine, angle, armed = [], [], [], [], [], None
    events = []
    requests, aborts, loaded = [], [], []
    done = False
    for line in open(args.result):
        f = line.split()
        if not f:
            continue
        if f[0] == "M":
            metrics.append((int(f[1]), int(f[2]), int(f[3])))
            events.append((int(f[4]), 0, int(f[1]), int(f[2]), int(f[3])))
        elif f[0] == "P":
            lowpass_metrics.append((int(f[1]), int(f[2]), int(f[3])))
            events.append((int(f[4]), 1, int(f[1]), int(f[2]), int(f[3])))
        elif f[0] == "C":
            coarse.append((int(f[1]), int(f[2])))
        elif f[0] == "F":
            fine.append((int(f[1]), int(f[2])))
        elif f[0] == "S":
            armed = int(f[1])
            requests.append(armed)
        elif f[0] == "X":
            aborts.append(int(f[1]))
        elif f[0] == "T":
            loaded.append(int(f[1]))
        elif f[0] == "A":
            angle.append(int(f[1]))
        elif f[0] == "DONE":
            done = True
    errors = []
    # An aborted estimate answers nothing, and the request after it is the one checked
    if len(aborts) != args.aborts:
        errors.append(f"{len(aborts)} aborts, {args.aborts} requested")
    elif aborts and not (len(requests) == 2 and requests[0] < aborts[0] < requests[1]):
        errors.append(f"abort at {aborts[0]} not between the requests {requests}")
    if args.log:
        for line in open(args.log):
            if "%Error" in line or "Assertion failed" in line or "%Fatal" in line:
                errors.append("simulation: " + line.strip())
                break
    if not done:
        errors.append("testbench did not finish")
    if not coarse or len(fine) != 1 or len(angle) != 1 or armed is None:
        errors.append(f"expected coarse timing and one estimate each, got coarse {len(coarse)} fine {len(fine)} "
                      f"angle {len(angle)}")
        return errors, {}

    # Full-band metric stream: positions in order, values against the model at
    # CORDIC scale, rho terms exactly
    worst = 0.0
    for i, (pos, value, term) in enumerate(metrics):
        if pos != i % model.period:
            errors.append(f"metric {i} at position {pos}")
            break
        expected = CORDIC_GAIN * model.metric[i]
        tolerance = 48 + 3e-5 * CORDIC_GAIN * model.rho / 256 * model.phi[i]
        worst = max(worst, abs(value - expected) / tolerance)
        if abs(value - expected) > tolerance:
            errors.append(f"metric {i}: {value} against {expected:.1f}")
            break
        if term != model.term[i]:
            errors.append(f"rho term {i}: {term} against {model.term[i]}")
            break

    # Low-pass metric stream, exactly
    for k, (pos, value, term) in enumerate(lowpass_metrics):
        i = LOWPASS_FIRST + k
        if pos != i % model.period:
            errors.append(f"low-pass metric {k} at position {pos}, expected {i % model.period}")
            break
        if value != model.lp_metric[i] or term != model.lp_term[i]:
            errors.append(f"low-pass metric {k}: {value} {term} against {model.lp_metric[i]} {model.lp_term[i]}")
            break

    # Coarse and fine timing replayed on the logged streams
    expected_coarse, expected_fine = replay(sorted(events), model.n, model.period, passes)
    if [c for c, _ in coarse] != [c for c, _ in expected_coarse]:
        errors.append(f"coarse {coarse} against {expected_coarse}")
    if not expected_fine or fine[0] != expected_fine[0]:
        errors.append(f"fine {fine[0]} against {expected_fine[:1]}")
    expected_fine_pos = expected_fine[0][0] if expected_fine else fine[0][0]

    # With a sampling clock offset the boundary moves during the fine passes, so
    # the truth is taken at their middle and the tolerance grows by half their drift
    ratio = float(truth.get("sco", 0.0)) * 1e-6
    lead = int(truth.get("lead", 0))
    last_pass_end = sum(1 for e in events if e[1] == 0 and e[0] <= fine[0][1])
    middle = last_pass_end - model.period * passes / 2
    theta_true = int(truth["theta"]) + int(np.round(ratio * max(middle - lead, 0)))
    if abs(wrap(expected_fine_pos - theta_true, model.period)) > 2 + abs(ratio) * model.period * passes / 2:
        errors.append(f"model fine timing {expected_fine_pos} far from the true boundary {theta_true}")

    # Fractional offset at the reported position, or at the one loaded before the request
    theta = loaded[-1] if loaded else fine[0][0]
    if loaded and loaded[-1] != (fine[0][0] + args.theta_shift) % model.period:
        errors.append(f"loaded position {loaded[-1]} is not fine {fine[0][0]} moved by {args.theta_shift}")
    turns, first = model.angle(theta, armed, passes)
    expected_angle = int(np.round(turns / (2 * np.pi) * 65536))
    angle_error = wrap(angle[0] - expected_angle, 65536)
    if abs(angle_error) > 4:
        errors.append(f"angle {angle[0]} against {expected_angle}")
    cfo = -angle[0] / 65536
    if abs(cfo - float(truth["cfo"])) > args.cfo_tol:
        errors.append(f"offset {cfo:.4f} carriers against the true {truth['cfo']}")

    figures = {
        "coarse": ",".join(str(c) for c, _ in coarse),
        "fine": f"{fine[0][0]}/{expected_fine_pos}/true {theta_true}",
        "angle": f"{angle[0]}/{expected_angle}",
        "cfo": f"{cfo:.4f}/{truth['cfo']}",
        "metric_err": f"{worst:.2f} of tolerance",
        "theta": theta,
        "requests": ",".join(str(r) for r in requests),
        "aborts": ",".join(str(a) for a in aborts) or "none",
        "metrics": len(metrics),
        "lowpass": len(lowpass_metrics),
    }
    return errors, figures


SCORE_W = 16


class Blind:
    """Blind detection of one round as the RTL does it, in exact integers."""

    def __init__(self, re, im, nmax, rho, periods):
        self.q_re = cut(re)
        self.q_im = cut(im)
        self.rho = rho
        self.periods = max(periods, 1)
        self.modes = [m for m in range(3) if (2048 << m) <= nmax]

    def metric(self, mode, guard, count):
        """Shift-and-add magnitude minus the rho term for the first count windows."""
        n, ng = sizes(mode, guard)
        length = count + ng - 1
        a_re, a_im = self.q_re[:length], self.q_im[:length]
        b_re, b_im = self.q_re[n:n + length], self.q_im[n:n + length]
        t_re = a_re * b_re + a_im * b_im
        t_im = a_im * b_re - a_re * b_im
        energy = a_re**2 + a_im**2 + b_re**2 + b_im**2

        def window(values):
            total = np.concatenate([[0], np.cumsum(values)])
            return total[ng:ng + count] - total[:count]

        g_re, g_im, phi = window(t_re), window(t_im), window(energy)
        large = np.maximum(np.abs(g_re), np.abs(g_im))
        small = np.minimum(np.abs(g_re), np.abs(g_im))
        mag = np.maximum(large, large - (large >> 3) + (small >> 1))
        return mag - ((self.rho * phi) >> 9), phi

    def score(self, mode, guard):
        n, ng = sizes(mode, guard)
        period = n + ng
        count = self.periods * period
        if len(self.q_re) < n + count + ng - 1:
            raise ValueError("stimulus too short for the detection round")
        metric, phi = self.metric(mode, guard, count)
        sum_metric = sum_phi = sum_diff = low = high = 0
        first = None
        for k in range(self.periods):
            seg = metric[k * period:(k + 1) * period]
            peak = int(np.argmax(seg))
            sum_metric += int(seg[peak])
            sum_phi += int(phi[k * period + peak])
            if first is None:
                first = peak
            diff = peak - first
            if diff >= period >> 1:
                diff -= period
            elif diff < -(period >> 1):
                diff += period
            sum_diff += diff
            low, high = min(low, diff), max(high, diff)
        bound = self.periods * (n >> (8 - guard))
        stable = self.periods * high - sum_diff <= bound and sum_diff - self.periods * low <= bound
        shift = max(0, sum_phi.bit_length() - SCORE_W)
        metric_score, phi_score = sum_metric >> shift, sum_phi >> shift
        return {
            "ok": stable and (metric_score << 10) + self.rho * phi_score > 0,
            "stable": stable,
            "metric": metric_score,
            "phi": phi_score,
            "mag": metric_score + ((self.rho * phi_score) >> 9),
            "ratio": metric_score / max(phi_score, 1),
        }

    def decide(self):
        """Largest normalized metric, except that a longer guard of the same size
        takes over while its |gamma| over Phi reaches 3/4 of the best one's: a
        shorter window inside the true guard correlates as well as the guard."""
        scores = {}
        best = None
        for mode in self.modes:
            for guard in range(4):
                sc = self.score(mode, guard)
                scores[(mode, guard)] = sc
                if not sc["ok"]:
                    continue
                if best is None:
                    best = (mode, guard)
                    continue
                held = scores[best]
                better = sc["metric"] * held["phi"] > held["metric"] * sc["phi"]
                longer = best[0] == mode and 4 * sc["mag"] * held["phi"] >= 3 * held["mag"] * sc["phi"]
                if better or longer:
                    best = (mode, guard)
        return best, scores


def check_blind(args):
    re, im = read_stim(args.stim)
    truth = dict(line.split() for line in open(args.truth))
    true_pair = (int(truth["mode"]), int(truth["guard"]))
    detects, monitors, switch, fine, angle = [], [], None, [], []
    done = False
    for line in open(args.result):
        f = line.split()
        if not f:
            continue
        if f[0] == "D":
            detects.append((int(f[1]), int(f[2]), int(f[3])))
        elif f[0] == "N":
            monitors.append((int(f[1]), int(f[2]), int(f[3])))
        elif f[0] == "W":
            switch = int(f[1])
            fine, angle = [], []
        elif f[0] == "F":
            fine.append(int(f[1]))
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

    # Detection against the model's first round and the transmitted pair
    blind = Blind(re, im, args.nmax, args.rho, args.ldet)
    best, scores = blind.decide()
    figures = {"model": f"{best}", "true": f"{true_pair}"}
    figures["scores"] = ",".join(
        f"{m}/{g}:{sc['ratio']:.3f}{'s' if sc['stable'] else 'u'}" for (m, g), sc in scores.items())
    if best != true_pair:
        errors.append(f"model detects {best}, transmitted {true_pair}")
    if len(detects) != 1:
        errors.append(f"expected one detection, got {len(detects)}")
    else:
        index, mode, guard = detects[0]
        figures["detect"] = f"({mode}, {guard})@{index}"
        if (mode, guard) != best:
            errors.append(f"detected ({mode}, {guard}) against the model's {best}")
        n, ng = sizes(*true_pair)
        longest = blind.modes[-1]
        nl, ngl = sizes(longest, 3)
        expected = nl + ngl - 1 + blind.periods * (nl + ngl)
        if not 0 <= index - expected <= 8:
            errors.append(f"detection after {index} samples, expected {expected} to {expected + 8}")

    # Timing and frequency of the fixed path after switching to the detected pair
    if args.switch:
        if switch is None or len(fine) != 1 or len(angle) != 1:
            errors.append(f"after the switch: fine {len(fine)} angle {len(angle)}")
        else:
            n, ng = sizes(*true_pair)
            period = n + ng
            theta = (int(truth["theta"]) - switch) % period
            distance = wrap(fine[0] - theta, period)
            if abs(distance) > 2:
                errors.append(f"fine {fine[0]} against the true boundary {theta}")
            cfo = -angle[0] / 65536
            if abs(cfo - float(truth["cfo"])) > 0.02:
                errors.append(f"offset {cfo:.4f} carriers against the true {truth['cfo']}")
            figures["fine"] = f"{fine[0]}/true {theta}"
            figures["cfo"] = f"{cfo:.4f}/{truth['cfo']}"

    # Monitor: every round reports the pair on air. A round that spans the change
    # mixes both signals, and a third pair can look stable there, so any result
    # is accepted for it (the controller needs several rounds in a row anyway).
    if args.monitor:
        longest = blind.modes[-1]
        nl, ngl = sizes(longest, 3)
        round_length = blind.periods * (nl + ngl)
        change = int(truth.get("change", 1 << 40))
        new_pair = (int(truth.get("mode2", -1)), int(truth.get("guard2", -1)))
        after = 0
        straddle = []
        for i, (index, mode, guard) in enumerate(monitors):
            previous = detects[0][0] if i == 0 and detects else monitors[i - 1][0] if i else None
            if previous is not None and abs(index - previous - round_length) > 4:
                errors.append(f"monitor round {i} ended {index - previous} samples after the previous, "
                              f"expected {round_length}")
                break
            if index < change:
                expected = [true_pair]
            elif index - round_length < change:
                straddle.append(f"({mode},{guard})")
                continue
            else:
                expected = [new_pair]
                after += 1
            if (mode, guard) not in expected:
                errors.append(f"monitor round {i} at {index}: ({mode}, {guard}) against {expected}")
                break
        if "change" in truth and after < 2:
            errors.append(f"only {after} monitor rounds after the change")
        figures["monitor"] = ",".join(f"({m},{g})@{i}" for i, m, g in monitors)
        figures["round"] = round_length
        figures["straddle"] = ",".join(straddle) or "none"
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
    parser.add_argument("--sco", type=float, default=0.0)
    parser.add_argument("--lead-noise", type=int, default=0)
    parser.add_argument("--drop", type=int, nargs=2, default=[0, 0])
    parser.add_argument("--rms", type=float, default=2048.0)
    parser.add_argument("--symbols", type=int, default=16)
    parser.add_argument("--mode2", type=int, default=0)
    parser.add_argument("--guard2", type=int, default=0)
    parser.add_argument("--symbols2", type=int, default=0)
    parser.add_argument("--nmax", type=int, default=8192)
    parser.add_argument("--ldet", type=int, default=0)
    parser.add_argument("--switch", type=int, default=0)
    parser.add_argument("--monitor", type=int, default=0)
    parser.add_argument("--aborts", type=int, default=0)
    parser.add_argument("--theta_shift", type=int, default=0)
    parser.add_argument("--cfo_tol", type=float, default=0.02)
    args = parser.parse_args()
    if args.command == "gen":
        generate(args)
        return 0
    try:
        errors, figures = check_blind(args) if args.ldet else check(args)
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
