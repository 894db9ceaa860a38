#!/usr/bin/env python3
"""FFT-buffer contents and expected pass-1 results for the erd_plt testbench."""

import argparse
import json
import math
import pathlib

import numpy as np

FFT_N = {0: 2048, 1: 4096, 2: 8192}
ACTIVE = {0: 1705, 1: 3409, 2: 6817}
CP_BASE = {0: 0, 1: 64, 2: 192}
CP_TOTAL = {0: 45, 1: 89, 2: 177}
KIND = {"data": 0, "int_a": 1, "int_b": 2, "phase_a": 3, "phase_b": 4}
BOOST = 4.0 / 3.0
SP_SPACING = 12
SP_SHIFT = 3
PRBS_POLY = 0x005
SEEDS = {0: 0x7FF, 1: 0x2A5}
ANGLE_FULL = 65536
INV_RATIO = 16.0 / 9.0
INT_RANGE_MAX = 32
SUBBANDS = {0: 2, 1: 4, 2: 8}


def centre(mode):
    return (ACTIVE[mode] - 1) // 2


def subband(mode, carrier, bands=None):
    """Sub-band of a carrier position: floor(k * SUB / K), with SUB = 2, 4, 8 in 2K, 4K, 8K."""
    bands = SUBBANDS[mode] if bands is None else bands
    return np.asarray(carrier) * bands // ACTIVE[mode]


def band_sums(mode, carriers, terms, bands=None):
    """Sub-band sums of per-pilot terms. A last axis of terms runs over the pilots."""
    bands = SUBBANDS[mode] if bands is None else bands
    index = subband(mode, carriers, bands)
    return np.stack([np.sum(terms[..., index == b], axis=-1) for b in range(bands)], axis=-1)


def deramped_angle(sums):
    """Common phase of the sub-band sums once the linear phase slope across the bands is removed.

    The slope is the angle of the sum of neighbouring products S(b+1) S*(b), and band b is
    turned back by (b - (SUB - 1) / 2) slopes, which is its centre relative to the centre carrier."""
    link = np.sum(sums[1:] * np.conj(sums[:-1]))
    slope = math.atan2(link.imag, link.real) if link != 0 else 0.0
    centred = np.arange(len(sums)) - (len(sums) - 1) / 2
    total = np.sum(sums * np.exp(-1j * centred * slope))
    return math.atan2(total.imag, total.real)


def slope_gain(sums):
    """How many LSB the de-ramped common phase moves per LSB of error in the slope.

    With T the sum of the turned sub-band sums S'(b), the derivative of its angle by the slope is
    -Re(sum of (b - (SUB - 1) / 2) S'(b) over T). It stays under one while the turned sums agree
    and grows large when they nearly cancel, as with noise alone."""
    link = np.sum(sums[1:] * np.conj(sums[:-1]))
    slope = math.atan2(link.imag, link.real) if link != 0 else 0.0
    centred = np.arange(len(sums)) - (len(sums) - 1) / 2
    turned = sums * np.exp(-1j * centred * slope)
    total = np.sum(turned)
    if abs(total) == 0:
        return math.inf
    return abs((np.sum(centred * turned) / total).real)


def seed_factor(mode, carriers, guard_den=32):
    """Q2.30 ratio per radian of phase step between the first and the last sub-band.

    The step spans the distance between the pilot centroids of the two sub-bands, which turns it
    into the drift between the windows. The tag of the testbench carries guard 1/32."""
    index = subband(mode, carriers)
    present = [b for b in range(SUBBANDS[mode]) if np.any(index == b)]
    first = np.asarray(carriers)[index == present[0]]
    last = np.asarray(carriers)[index == present[-1]]
    n = FFT_N[mode]
    return n / (np.mean(last) - np.mean(first)) / (2 * math.pi) / (n + n // guard_den) * 2.0**30


def sco_seed(mode, carriers, terms):
    """SCO seed from the products of the best integer offset, unwrapped link by link."""
    index = subband(mode, carriers)
    sums = band_sums(mode, carriers, terms)
    present = [b for b in range(SUBBANDS[mode]) if np.any(index == b)]
    angles = [math.atan2(sums[b].imag, sums[b].real) for b in present]
    steps = [(b - a + math.pi) % (2 * math.pi) - math.pi for a, b in zip(angles[:-1], angles[1:])]
    return sum(steps) * seed_factor(mode, carriers)


def sco_refine(mode, carriers, terms):
    """Refinement step in radians from a pilot-phase pair: the CPE link angle times SUB - 1."""
    sums = band_sums(mode, carriers, terms)
    link = np.sum(sums[1:] * np.conj(sums[:-1]))
    return math.atan2(link.imag, link.real) * (SUBBANDS[mode] - 1)


def prbs_bits(mode, seed, poly=PRBS_POLY):
    state = seed
    bits = np.zeros(ACTIVE[mode], dtype=np.int64)
    for k in range(ACTIVE[mode]):
        bits[k] = state & 1
        feedback = bin(state & poly).count("1") & 1
        state = (feedback << 10) | (state >> 1)
    return bits


def carrier_map(rng):
    """Test map: 0 and K-1, a run of three neighbours, both sides of three sub-band edges, the rest at random."""
    lists = {}
    for mode in (0, 1, 2):
        last = ACTIVE[mode] - 1
        bands = SUBBANDS[mode]
        edges = [int(np.argmax(subband(mode, np.arange(ACTIVE[mode])) == b)) for b in (1, bands // 2, bands - 1)]
        fixed = {0, last, 200, 201, 202} | {e - 1 for e in edges} | set(edges)
        pool = np.setdiff1d(np.arange(1, last), np.array(sorted(fixed)))
        extra = rng.choice(pool, CP_TOTAL[mode] - len(fixed), replace=False)
        lists[mode] = sorted(fixed | set(int(v) for v in extra))
    return lists


def sp_carriers(mode, phase):
    k = np.arange(ACTIVE[mode])
    return k[k % SP_SPACING == (SP_SHIFT * phase) % SP_SPACING]


class Writer:
    def __init__(self, out, rng, cp_lists, seed_on=True):
        self.out = out
        self.rng = rng
        self.cp = cp_lists
        self.count = 0
        self.script = []
        self.sp = []
        self.cpe = []
        self.ints = []
        self.seeds = []
        self.seed = None
        self.phases = []
        self.pass1 = []
        self.next_buf = 0
        self.prev = None
        self.trk_seed = {0: seed_on, 1: seed_on}
        self.hold = False
        self.release = None
        self.sco_batch = False
        self.skipped = False

    def buffer(self):
        buf = self.next_buf
        self.next_buf = (self.next_buf + 1) % 3
        return buf

    def channel(self, mode, taps=4):
        n = FFT_N[mode]
        k = np.arange(ACTIVE[mode])
        delays = self.rng.uniform(0, n / 40, taps)
        gains = (self.rng.normal(size=taps) + 1j * self.rng.normal(size=taps)) * np.exp(-np.arange(taps) / 2)
        gains /= np.sqrt(np.sum(np.abs(gains) ** 2))
        return np.exp(-2j * np.pi * np.outer(k, delays) / n) @ gains

    def transmit(self, mode, pilots, bank):
        """Carrier values: QPSK data, pilots at +-boost by the reference bit."""
        k = ACTIVE[mode]
        x = (self.rng.choice([-1, 1], k) + 1j * self.rng.choice([-1, 1], k)) / math.sqrt(2)
        w = prbs_bits(mode, SEEDS[bank])
        x[pilots] = BOOST * (1 - 2 * w[pilots])
        return x

    def spectrum(self, mode, carriers_value, offset=0, noise=0.02):
        """FFT-buffer contents with carrier k in bin (k + offset - kc) mod N."""
        n = FFT_N[mode]
        spec = noise * (self.rng.normal(size=n) + 1j * self.rng.normal(size=n))
        bins = (np.arange(ACTIVE[mode]) + offset - centre(mode)) % n
        spec[bins] += carriers_value
        return spec

    def quantize(self, spec, level, exponent):
        mant = spec * level / 2.0 ** exponent
        re = np.clip(np.round(mant.real), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(mant.imag), -32768, 32767).astype(np.int64)
        return re + 1j * im

    def emit(self, kind, mode, index, shift, exponent, mant, bank=0, map_bank=0, wait=1, buf=None):
        if buf is None:
            buf = self.buffer()
        name = f"sym_{self.count:03d}.hex"
        self.count += 1
        re = mant.real.astype(np.int64) & 0xFFFF
        im = mant.imag.astype(np.int64) & 0xFFFF
        words = (im << 16) | re
        with open(self.out / name, "w") as f:
            f.write("\n".join(f"{int(v):08x}" for v in words) + "\n")
        self.script.append(f"sym {KIND[kind]} {buf} {mode} {index} {shift} {exponent} {bank} {map_bank} {wait} {name}")
        return buf

    def clear(self):
        self.script.append("clear")
        self.prev = None

    def loop_reset(self):
        self.script.append("loop_reset")
        self.seed = None

    def set_trk_seed(self, bank, on):
        self.script.append(f"trk_seed {bank} {int(on)}")
        self.trk_seed[bank] = on

    def release_from(self, index):
        """The SCO loop's release of a cold start: data symbols from index on leave."""
        self.script.append(f"release {index}")
        self.release = index

    def ctx_load(self, sco_batch, held):
        """A restore: the slot's word, batch flag and output hold are loaded.

        A held channel waits for a release of its own, and the scanned channel's release is forgotten."""
        assert not (held and sco_batch), "a held slot always has a word in the pull-in"
        self.script.append(f"ctx_load {int(sco_batch)} {int(held)}")
        self.sco_batch = sco_batch
        self.hold = held
        self.release = None

    def park_held(self):
        """The hold a park saves: the output still held and no release taken."""
        held = self.hold and self.release is None
        self.script.append(f"park_held {int(held)}")
        return held

    def set_sco_batch(self, on):
        """Whether the SCO word is batch-driven, so that a cold start holds nothing."""
        self.script.append(f"sco_batch {int(on)}")
        self.sco_batch = on

    def flush(self, delay, clear=False):
        """Flush delay clocks after the last symbol was handed over, optionally with a clear.

        The testbench drops what is still expected of the symbols in flight, and the
        flush clears the history, so the next symbol has no CPE."""
        self.script.append(f"flush {delay} {int(clear)}")
        self.prev = None
        self.seed = None

    # Data symbols: scattered-pilot stream, CPE and lock metric
    def data_block(self, mode, first_index, shifts, exponents, phases, bank=0, map_bank=0, level=4000.0 * 16,
                   drift=0.0, noise=0.02, signal=True, waits=None, flush_at=None):
        """Symbols with tagged window shifts and an untagged timing drift of drift samples per symbol.

        Without signal the symbols hold noise alone, and their lock metric must stay under half the energy.
        waits gives per symbol whether the testbench waits for the unit to go idle first, and flush_at
        maps a step to the (delay, clear) of a flush after that symbol."""
        waits = [1] * len(shifts) if waits is None else waits
        flush_at = {} if flush_at is None else flush_at
        h = self.channel(mode)
        cps = np.array(self.cp[mode])
        n = FFT_N[mode]
        kc = centre(mode)
        k = np.arange(ACTIVE[mode])
        w = prbs_bits(mode, SEEDS[bank])
        sign = 1 - 2 * w
        window = 0
        for step, (shift, exponent, phase) in enumerate(zip(shifts, exponents, phases)):
            index = first_index + step
            window += shift + drift
            sp = sp_carriers(mode, index % 4)
            pilots = np.union1d(sp, cps)
            x = self.transmit(mode, pilots, bank)
            ramp = np.exp(2j * np.pi * (k - kc) * window / n)
            y = h * x * ramp * np.exp(2j * np.pi * phase) if signal else np.zeros(len(k))
            mant = self.quantize(self.spectrum(mode, y, noise=noise), level, exponent)
            buf = self.emit("data", mode, index, shift, exponent, mant, bank, map_bank, wait=waits[step])
            carrier_vals = mant[(k - kc) % n]

            # Scattered pilots, de-modulated by the reference sign
            for pos, kk in enumerate(sp):
                value = carrier_vals[kk] * sign[kk]
                re = min(int(value.real), 32767)
                im = min(int(value.imag), 32767)
                self.sp.append(f"{kk} {re} {im} {int(pos == 0)} {int(pos == len(sp) - 1)} {exponent} {index}")

            # Continual pilots against the previous symbol
            cur = carrier_vals[cps] * sign[cps]
            if self.prev is not None and self.prev["index"] + 1 == index:
                self.cpe.append(self.expect_cpe(mode, cps, cur, exponent, shift, phase, signal) + f" {index}")
            self.prev = {"index": index, "pilots": cur, "exp": exponent, "phase": phase, "signal": signal}
            held = self.hold and not (self.release is not None and (index - self.release) % (1 << 20) < (1 << 19))
            if self.hold and not held:
                self.hold = False
            self.pass1.append(f"{int(held)} {int(self.skipped)} {buf} {index}")
            self.skipped = held
            if step in flush_at:
                self.flush(*flush_at[step])

    def expect_cpe(self, mode, cps, cur, exponent, shift, phase, signal):
        prev = self.prev
        diff = prev["exp"] - exponent
        y = cur.copy()
        p = prev["pilots"].copy()

        def floor_shift(v, s):
            s = min(s, 16)
            return np.floor(v.real / 2 ** s) + 1j * np.floor(v.imag / 2 ** s)

        if diff > 0:
            y = floor_shift(y, diff)
        elif diff < 0:
            p = floor_shift(p, -diff)
        theta = 2 * np.pi * (cps - centre(mode)) * shift / FFT_N[mode]
        sums = band_sums(mode, cps, y * np.conj(p * np.exp(1j * theta)))
        corr = np.sum(np.abs(sums))
        energy = int(np.sum(y.real ** 2 + y.imag ** 2 + p.real ** 2 + p.imag ** 2)) >> 1
        lock_shift = max(0, energy.bit_length() - 32)
        angle = deramped_angle(sums) / (2 * math.pi) * ANGLE_FULL
        truth = ((phase - prev["phase"] + 0.5) % 1.0 - 0.5) * ANGLE_FULL
        both = int(signal and prev["signal"])
        gain = slope_gain(sums)
        return (f"{angle:.3f} {corr / 2 ** lock_shift:.1f} {energy >> lock_shift} {truth:.3f} {both} "
                f"{gain:.3f}")

    # Integer search pairs
    def int_pair(self, mode, offsets, amplitudes, noise=0.02, index=0, drift=0.0, must=False, flush=None):
        """Window A and B with the pattern at each offset, one common phase step apart.

        Window B is also drift samples later than A, which turns its bins by a ramp
        across the band. With a drift, or with must set, the first offset is the true
        one and must be found with the reliability test passed. A flush ("a" or "b", delay)
        after either window leaves the pair without a result."""
        cps = np.array(self.cp[mode])
        n = FFT_N[mode]
        total_a = noise * (self.rng.normal(size=n) + 1j * self.rng.normal(size=n))
        total_b = noise * (self.rng.normal(size=n) + 1j * self.rng.normal(size=n))
        h = self.channel(mode)
        step = np.exp(2j * np.pi * self.rng.uniform())
        ramp = np.exp(2j * np.pi * ((np.arange(n) + n // 2) % n - n // 2) * drift / n)
        for offset, amp in zip(offsets, amplitudes):
            xa = self.transmit(mode, cps, 0)
            xb = self.transmit(mode, cps, 0)
            xb[cps] = xa[cps]
            total_a += amp * self.spectrum(mode, h * xa, offset, 0.0)
            total_b += amp * self.spectrum(mode, h * xb * step, offset, 0.0) * ramp
        mant_a = self.quantize(total_a, 6000.0, 0)
        mant_b = self.quantize(total_b, 6000.0 * 2, 1)
        self.emit("int_a", mode, index, 0, 0, mant_a, wait=1)
        if flush is not None and flush[0] == "a":
            self.flush(flush[1])
            return
        self.emit("int_b", mode, index + 1, 0, 1, mant_b, wait=0)
        if flush is not None:
            self.flush(flush[1])
            return

        cand = np.arange(-32, 33)
        w = np.zeros(len(cand))
        for pos, i in enumerate(cand):
            bins = (cps + i - centre(mode)) % n
            w[pos] = np.sum(np.abs(band_sums(mode, cps, mant_b[bins] * np.conj(mant_a[bins]))))
        order = np.argsort(-w, kind="stable")
        best, second = w[order[0]], w[order[1]]
        ok = 9 * best > 16 * second
        ratio = best / second if second > 0 else float("inf")
        # Only a clear decision is checked: near ties or a ratio at 16/9 are left out
        decided = ratio > 1.001 and abs(ratio - INV_RATIO) / INV_RATIO > 0.01
        assert decided, f"ambiguous integer case, ratio {ratio:.4f}"
        truth = f"{offsets[0]} 1" if drift != 0.0 or must else "0 0"
        self.ints.append(f"{cand[order[0]]} {int(ok)} {ratio:.4f} {truth}")
        if ok:
            self.hold = not self.sco_batch
            self.release = None
        if ok and self.trk_seed[0]:
            bins = (cps + cand[order[0]] - centre(mode)) % n
            expected = sco_seed(mode, cps, mant_b[bins] * np.conj(mant_a[bins]))
            self.seeds.append(f"S {expected:.1f} {drift / (n + n // 32) * 2.0**30:.1f}")
            self.seed = (expected, seed_factor(mode, cps))

    # Pilot-phase pairs
    def phase_pair(self, mode, phase, exp_a, exp_b, flush=None, drift=0.0, bank=0):
        """Two windows for the pilot-phase test. Window B is drift samples later than A, and the
        continual-pilot slope of the pair refines the last SCO seed since a flush."""
        cps = np.array(self.cp[mode])
        n = FFT_N[mode]
        kc = centre(mode)
        h = self.channel(mode)
        ramp = np.exp(2j * np.pi * ((np.arange(n) + n // 2) % n - n // 2) * drift / n)
        mants = []
        for step, exponent in enumerate((exp_a, exp_b)):
            sp = sp_carriers(mode, (phase + step) % 4)
            x = self.transmit(mode, np.union1d(sp, cps), 0)
            mants.append(self.quantize(self.spectrum(mode, h * x) * ramp ** step, 4000.0 * 16, exponent))
        self.emit("phase_a", mode, 0, 0, exp_a, mants[0], bank, wait=1)
        if flush is not None and flush[0] == "a":
            self.flush(flush[1])
            return
        self.emit("phase_b", mode, 1, 0, exp_b, mants[1], bank, wait=0)
        if flush is not None:
            self.flush(flush[1])
            return
        if self.seed is not None and self.trk_seed[bank]:
            seed, factor = self.seed
            bins = (cps - kc) % n
            a = mants[0][bins] * 2.0 ** exp_a
            b = mants[1][bins] * 2.0 ** exp_b
            step = sco_refine(mode, cps, b * np.conj(a))
            self.seeds.append(f"R {seed + step * factor:.1f} {seed + drift / (n + n // 32) * 2.0**30:.1f}")
            self.seed = None

        k = np.arange(ACTIVE[mode])
        energy = []
        for mant, exponent in zip(mants, (exp_a, exp_b)):
            power = np.abs(mant[(k - kc) % n]) ** 2 * 4.0 ** exponent
            energy.append([np.sum(power[sp_carriers(mode, p)]) for p in range(4)])
        total = [energy[0][p] + energy[1][(p + 1) % 4] for p in range(4)]
        order = np.argsort(total)[::-1]
        assert total[order[0]] > 1.05 * total[order[1]], "ambiguous phase case"
        self.phases.append(f"{order[0]}")

    def write(self, cp_lists):
        image = np.zeros(512, dtype=np.int64)
        for mode, base in CP_BASE.items():
            image[base:base + len(cp_lists[mode])] = cp_lists[mode]
        (self.out / "map.hex").write_text("\n".join(f"{int(v):04x}" for v in image) + "\n")
        files = {"script.txt": self.script, "expect_sp.txt": self.sp, "expect_cpe.txt": self.cpe,
                 "expect_int.txt": self.ints, "expect_seed.txt": self.seeds, "expect_phase.txt": self.phases,
                 "expect_pass1.txt": self.pass1}
        for name, lines in files.items():
            (self.out / name).write_text("".join(line + "\n" for line in lines))


# Margins of the sub-band rule, in floating point on the team's carrier map
MARGIN_SEED = 20261221
NOISE_PAIRS = 20000
NOISE_CHUNK = 2000
LOCK_THRESHOLD = 0x80 / 256
FALSE_LOCK_LIMIT = 1e-3
INT_TRIALS = 100
DRIFT_TRIALS = 40
DRIFT_CPE_LIMIT = 6.0
GUARD_1_4_PPM = 200.0


def lock_ratio(mode, cps, new, old, bands=None):
    """Lock metric over energy for pilot rows new and old: sum of |S(b)| against half the energy."""
    corr = np.sum(np.abs(band_sums(mode, cps, new * np.conj(old), bands)), axis=-1)
    energy = 0.5 * np.sum(np.abs(new) ** 2 + np.abs(old) ** 2, axis=-1)
    return corr / energy


def noise_floor(mode, cps, rng, bands=None):
    """Share of noise-only pairs that pass the default lock test, and the 99th percentile of
    their lock metric over energy."""
    ratios = []
    for _ in range(NOISE_PAIRS // NOISE_CHUNK):
        shape = (NOISE_CHUNK, len(cps))
        new = rng.normal(size=shape) + 1j * rng.normal(size=shape)
        old = rng.normal(size=shape) + 1j * rng.normal(size=shape)
        ratios.append(lock_ratio(mode, cps, new, old, bands))
    ratios = np.concatenate(ratios)
    return float(np.mean(ratios >= LOCK_THRESHOLD)), float(np.percentile(ratios, 99))


def random_channel(mode, rng, carriers, taps=4):
    n = FFT_N[mode]
    delays = rng.uniform(0, n / 40, taps)
    gains = (rng.normal(size=taps) + 1j * rng.normal(size=taps)) * np.exp(-np.arange(taps) / 2)
    gains /= np.sqrt(np.sum(np.abs(gains) ** 2))
    return np.sum(gains * np.exp(-2j * np.pi * np.outer(carriers, delays) / n), axis=1)


def pilot_pair(mode, cps, rng, snr_db, drift, offset=0):
    """Two received symbols on carrier positions -32..K+31, the second drift samples later.

    Data carriers are QPSK of unit power and continual pilots sit at +boost (already de-modulated),
    with the pattern moved by offset carriers. Returns the positions and both symbols."""
    n = FFT_N[mode]
    kc = centre(mode)
    pos = np.arange(-INT_RANGE_MAX, ACTIVE[mode] + INT_RANGE_MAX)
    sigma = math.sqrt(0.5 * 10 ** (-snr_db / 10))
    step = np.exp(2j * np.pi * rng.uniform())
    h = random_channel(mode, rng, pos)
    k = np.arange(ACTIVE[mode])
    symbols = []
    for window, phase in ((0.0, 1.0), (drift, step)):
        x = (rng.choice([-1, 1], len(k)) + 1j * rng.choice([-1, 1], len(k))) / math.sqrt(2)
        x[cps] = BOOST
        value = np.zeros(len(pos), dtype=complex)
        value[k + offset + INT_RANGE_MAX] = x
        noise = sigma * (rng.normal(size=len(pos)) + 1j * rng.normal(size=len(pos)))
        symbols.append(h * value * np.exp(2j * np.pi * (pos - kc) * window / n) * phase + noise)
    return pos, symbols[0], symbols[1], step


def integer_search(mode, cps, old, new, bands=None):
    """Best offset and best over second best of W(i) = sum over sub-bands of |S(b, i)|."""
    cand = np.arange(-INT_RANGE_MAX, INT_RANGE_MAX + 1)
    rows = cps[None, :] + cand[:, None] + INT_RANGE_MAX
    w = np.sum(np.abs(band_sums(mode, cps, new[rows] * np.conj(old[rows]), bands)), axis=-1)
    order = np.argsort(-w, kind="stable")
    return int(cand[order[0]]), float(w[order[0]] / w[order[1]])


def integer_margin(mode, cps, rng, snr_db, bands=None):
    """Smallest best over second best and the number of wrong offsets over INT_TRIALS searches."""
    ratios = []
    wrong = 0
    for _ in range(INT_TRIALS):
        offset = int(rng.integers(-INT_RANGE_MAX, INT_RANGE_MAX + 1))
        _, old, new, _ = pilot_pair(mode, cps, rng, snr_db, 0.0, offset)
        found, ratio = integer_search(mode, cps, old, new, bands)
        wrong += found != offset
        ratios.append(ratio)
    return min(ratios), wrong


def drift_holds(mode, cps, rng, drift, snr_db=10.0):
    """Whether lock, CPE and the integer search all hold at a drift of drift samples per symbol.

    Over DRIFT_TRIALS pairs the lock metric must stay at half the energy or more, the rms CPE
    error within DRIFT_CPE_LIMIT degrees, and the integer search must be right and reliable."""
    errors = []
    for _ in range(DRIFT_TRIALS):
        _, old, new, step = pilot_pair(mode, cps, rng, snr_db, drift)
        rows = cps + INT_RANGE_MAX
        if lock_ratio(mode, cps, new[rows], old[rows]) < 0.5:
            return False
        sums = band_sums(mode, cps, new[rows] * np.conj(old[rows]))
        error = deramped_angle(sums) - np.angle(step)
        errors.append((error + math.pi) % (2 * math.pi) - math.pi)
        found, ratio = integer_search(mode, cps, old, new)
        if found != 0 or ratio <= INV_RATIO:
            return False
    return math.degrees(math.sqrt(np.mean(np.square(errors)))) <= DRIFT_CPE_LIMIT


def drift_bias(mode, cps, rng, ppm=GUARD_1_4_PPM, snr_db=40.0):
    """Rms and largest CPE error in degrees at a drift of ppm at guard 1/4, nearly without noise."""
    drift = ppm * 1e-6 * 1.25 * FFT_N[mode]
    rows = cps + INT_RANGE_MAX
    errors = []
    for _ in range(DRIFT_TRIALS):
        _, old, new, step = pilot_pair(mode, cps, rng, snr_db, drift)
        error = deramped_angle(band_sums(mode, cps, new[rows] * np.conj(old[rows]))) - np.angle(step)
        errors.append(abs((error + math.pi) % (2 * math.pi) - math.pi))
    return math.degrees(math.sqrt(np.mean(np.square(errors)))), math.degrees(max(errors))


def tolerated_drift(mode, cps, rng):
    """Largest drift, in steps of 25 ppm at guard 1/4, up to which every step holds."""
    symbol = 1.25 * FFT_N[mode]
    ppm = 0.0
    while ppm < 2000.0 and drift_holds(mode, cps, rng, (ppm + 25.0) * 1e-6 * symbol):
        ppm += 25.0
    return ppm, ppm * 1e-6 * symbol


def margins(map_path, result_path):
    rng = np.random.default_rng(MARGIN_SEED)
    with open(map_path) as handle:
        data = json.load(handle)
    lists = {0: np.array(data["2k"]), 1: np.array(data["4k"]), 2: np.array(data["8k"])}
    lines = []
    failures = []
    for mode in (0, 1, 2):
        cps = lists[mode]
        rate, p99 = noise_floor(mode, cps, rng)
        _, p99_eight = noise_floor(mode, cps, rng, bands=8)
        ppm, samples = tolerated_drift(mode, cps, rng)
        bias_rms, bias_max = drift_bias(mode, cps, rng)
        name = f"{FFT_N[mode] // 1024}K"
        lines.append(f"{name}: {SUBBANDS[mode]} sub-bands, {len(cps)} pilots, false lock "
                     f"{rate * NOISE_PAIRS:.0f} of {NOISE_PAIRS} noise-only pairs, noise p99 {p99:.3f} "
                     f"(eight sub-bands {p99_eight:.3f}), drift held to {samples:.2f} samples per symbol "
                     f"({ppm:.0f} ppm at guard 1/4), CPE error at 200 ppm {bias_rms:.1f} degrees rms, "
                     f"{bias_max:.1f} largest")
        if rate > FALSE_LOCK_LIMIT:
            failures.append(f"{name} false lock rate {rate:.5f}")
        if ppm < GUARD_1_4_PPM:
            failures.append(f"{name} drift held only to {ppm:.0f} ppm")
    ratio, wrong = integer_margin(0, lists[0], rng, 10.0)
    ratio_eight, wrong_eight = integer_margin(0, lists[0], rng, 10.0, bands=8)
    lines.append(f"2K integer search at 10 dB: smallest best/second {ratio:.2f}, {wrong} wrong "
                 f"(eight sub-bands {ratio_eight:.2f}, {wrong_eight} wrong)")
    if wrong != 0 or ratio <= INV_RATIO:
        failures.append(f"2K integer search margin {ratio:.2f}, {wrong} wrong")
    verdict = "FAIL" if failures else "PASS"
    reason = "; ".join(failures) if failures else "false lock rate, 2K integer margin and 200 ppm drift hold"
    with open(result_path, "w") as handle:
        handle.write(f"{verdict}\n{reason}\n" + "".join(line + "\n" for line in lines))
    print("\n".join(lines))


def modes_cases(gen):
    """Cases of the per-mode sub-band count: drift, integer search at 10 dB and noise alone."""
    # 200 ppm at guard 1/4 in 2K and 4K: 0.51 and 1.02 samples per symbol over two and four sub-bands
    gen.clear()
    gen.data_block(0, 60, [0, 0, 0, -1], [4, 4, 4, 4], [0.1, 0.3, 0.5, 0.7], drift=0.512)
    gen.clear()
    gen.data_block(1, 70, [0, 0, 1, 0], [5, 5, 5, 5], [0.4, 0.35, 0.3, 0.25], drift=1.024)
    gen.clear()
    gen.int_pair(0, [-19], [1.0], drift=0.512)
    gen.int_pair(1, [27], [1.0], drift=1.024)

    # Integer search in 2K at 10 dB per carrier, which must find the offset reliably
    for offset in (-29, 6, 31):
        gen.int_pair(0, [offset], [1.0], noise=math.sqrt(0.05), must=True)

    # Noise alone in every mode: no lock metric may reach half the energy
    gen.release_from(0)
    for mode, count in ((0, 4), (1, 3), (2, 3)):
        gen.clear()
        gen.data_block(mode, 90, [0] * count, [4] * count, [0.0] * count, noise=0.5, signal=False)

    # A 2K seed at 200 ppm, then the pilot-phase pair that refines it by 0.05 samples more
    gen.clear()
    gen.int_pair(0, [-19], [1.0], drift=0.512)
    gen.phase_pair(0, 1, 4, 4, drift=0.05)


def flush_cases(gen):
    """Flushes at several points of each kind of job, each followed by symbols checked as usual."""
    # 2K data: early, mid and late in the walk, and in the CPE finish
    for first, delay in ((200, 4), (210, 40), (220, 900), (230, 1712), (240, 1735), (250, 1790)):
        gen.clear()
        gen.data_block(0, first, [0, 0], [4, 4], [0.1, 0.2], flush_at={1: (delay, False)})
        gen.data_block(0, first + 2, [0, 1, 0], [4, 5, 4], [0.25, 0.3, 0.35])

    # Two data symbols in flight, the second still pending, flushed together with a clear
    gen.clear()
    gen.data_block(0, 300, [0, 0], [4, 4], [0.0, 0.1], waits=[1, 0], flush_at={1: (40, True)})
    gen.data_block(0, 302, [0, 0], [4, 4], [0.2, 0.3])

    # 8K data in the walk
    gen.clear()
    gen.data_block(2, 400, [0, 0], [5, 5], [0.1, 0.2], flush_at={1: (3000, False)})
    gen.data_block(2, 402, [0, 2], [5, 5], [0.3, 0.4])

    # Integer search: window A held, mid-search, and with the last CORDIC answers in flight
    gen.clear()
    gen.int_pair(0, [7], [1.0], flush=("a", 20))
    gen.int_pair(0, [-5], [1.0])
    gen.int_pair(0, [12], [1.0], flush=("b", 1500))
    gen.int_pair(0, [-21], [1.0])
    gen.int_pair(0, [3], [1.0], flush=("b", 2950))
    gen.int_pair(0, [30], [1.0])
    gen.int_pair(2, [-9], [1.0], flush=("b", 8000))
    gen.int_pair(2, [14], [1.0])

    # Pilot-phase test: in the walk of window A, with window A kept, and in the walk of window B
    gen.phase_pair(0, 1, 4, 4, flush=("a", 20))
    gen.phase_pair(0, 2, 4, 5)
    gen.phase_pair(0, 0, 5, 5, flush=("a", 1800))
    gen.phase_pair(0, 3, 4, 4, flush=("b", 2500))
    gen.phase_pair(0, 0, 5, 4)

    # Data after the searches, with a history again
    gen.release_from(0)
    gen.clear()
    gen.data_block(0, 500, [0, 0, 0], [4, 4, 4], [0.4, 0.45, 0.5])


def stale_cases(gen):
    """The seed flag across launches, TRK.SEED per bank, and the hold of an unseeded or restored start."""
    # A seeded start that reached tracking without a refinement, then the next launch
    gen.clear()
    gen.int_pair(0, [-19], [1.0], drift=0.512)
    gen.loop_reset()
    gen.phase_pair(0, 1, 4, 4, drift=0.05)

    # A seed in bank 0, and the pilot-phase pair in bank 1 with TRK.SEED at 0
    gen.int_pair(0, [11], [1.0], drift=0.512)
    gen.set_trk_seed(1, False)
    gen.phase_pair(0, 2, 4, 4, drift=0.05, bank=1)

    # Cold start without a batch-driven SCO word, seeded or not: held up to the release
    gen.set_trk_seed(0, False)
    gen.int_pair(0, [5], [1.0], must=True)
    gen.clear()
    # Each block has its own channel, so the blocks are not consecutive and have no CPE between them
    gen.data_block(0, 600, [0, 0], [4, 4], [0.1, 0.2])
    gen.release_from(611)
    gen.data_block(0, 610, [0], [4], [0.3])
    gen.data_block(0, 620, [0, 0], [4, 4], [0.4, 0.5])
    gen.set_trk_seed(0, True)
    gen.int_pair(0, [-8], [1.0], must=True)
    gen.clear()
    gen.data_block(0, 700, [0], [4], [0.1])
    gen.release_from(711)
    gen.data_block(0, 710, [0, 0, 0], [4, 4, 4], [0.2, 0.3, 0.4])

    # A cold start with a batch-driven word holds nothing
    gen.set_sco_batch(True)
    gen.int_pair(0, [9], [1.0], must=True)
    gen.clear()
    gen.data_block(0, 730, [0, 0], [4, 4], [0.2, 0.3])
    gen.set_sco_batch(False)

    # A restore of a channel that was not held at its park, while the scanned channel is
    # still held, with a batch-driven word and with one still in the pull-in gear: the
    # restored channel is output from its first data symbol, and the scanned channel's
    # release, which comes later, changes nothing
    for first, restored_batch in ((750, True), (780, False)):
        gen.int_pair(0, [3], [1.0], must=True)
        gen.clear()
        gen.data_block(0, first, [0, 0], [4, 4], [0.1, 0.2])
        gen.ctx_load(restored_batch, False)
        gen.clear()
        gen.data_block(0, first + 10, [0, 0, 0], [4, 4, 4], [0.2, 0.3, 0.4])
        gen.release_from(first + 12)
        gen.data_block(0, first + 20, [0, 0], [4, 4], [0.3, 0.4])
        gen.set_sco_batch(False)

    # Channel A parked while its output is still held. Channel B is acquired, held and
    # released, and A comes back held until the release of its own pull-in. Parked again
    # before that release it is still held. Blocks with consecutive indices are cleared
    # between, because each has its own channel.
    gen.int_pair(0, [4], [1.0], must=True)
    gen.clear()
    gen.data_block(0, 800, [0, 0], [4, 4], [0.1, 0.2])
    a_held = gen.park_held()
    gen.int_pair(0, [-6], [1.0], must=True)
    gen.clear()
    gen.data_block(0, 900, [0, 0], [4, 4], [0.1, 0.2])
    gen.release_from(902)
    gen.clear()
    gen.data_block(0, 902, [0, 0], [4, 4], [0.3, 0.4])
    gen.park_held()
    gen.ctx_load(False, a_held)
    gen.clear()
    gen.data_block(0, 810, [0, 0, 0], [4, 4, 4], [0.2, 0.3, 0.4])
    gen.park_held()
    gen.release_from(813)
    gen.clear()
    gen.data_block(0, 813, [0, 0], [4, 4], [0.1, 0.2])

    # A park after the release came but before the released symbol: the saved word carries
    # the releasing update, so the restore holds nothing although the scanned channel is held
    gen.int_pair(0, [7], [1.0], must=True)
    gen.clear()
    gen.data_block(0, 1000, [0], [4], [0.1])
    gen.release_from(1012)
    gen.data_block(0, 1010, [0, 0], [4, 4], [0.2, 0.3])
    a_held = gen.park_held()
    gen.int_pair(0, [-2], [1.0], must=True)
    gen.clear()
    gen.data_block(0, 1100, [0, 0], [4, 4], [0.1, 0.2])
    gen.ctx_load(False, a_held)
    gen.clear()
    gen.data_block(0, 1020, [0, 0], [4, 4], [0.3, 0.4])

    # A held restore whose verify fails: the cold start that follows holds again up to its
    # own release
    gen.ctx_load(False, True)
    gen.clear()
    gen.data_block(0, 1200, [0], [4], [0.1])
    gen.int_pair(0, [5], [1.0], must=True)
    gen.clear()
    gen.data_block(0, 1210, [0], [4], [0.2])
    gen.release_from(1211)
    gen.clear()
    gen.data_block(0, 1211, [0, 0], [4, 4], [0.3, 0.4])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--set", choices=("pass1", "modes", "flush", "stale"), default="pass1")
    parser.add_argument("--seed-off", action="store_true", help="TRK.SEED at 0 in both banks")
    parser.add_argument("--margins", metavar="RESULT", help="measure the sub-band margins instead")
    parser.add_argument("--map", default="dv/tests/cases/carrier_map.json")
    args = parser.parse_args()
    if args.margins:
        margins(args.map, args.margins)
        return
    if not args.out:
        parser.error("--out is needed")
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    cp_lists = carrier_map(rng)
    if args.set in ("modes", "flush", "stale"):
        offset = {"modes": 1, "flush": 2, "stale": 3}[args.set]
        gen = Writer(out, np.random.default_rng(args.seed + offset), cp_lists, not args.seed_off)
        {"modes": modes_cases, "flush": flush_cases, "stale": stale_cases}[args.set](gen)
        gen.write(cp_lists)
        return
    gen = Writer(out, rng, cp_lists, not args.seed_off)

    # 2K data with window shifts in both directions, every pilot phase and changing exponents
    gen.clear()
    gen.data_block(0, 100, [0, 0, 2, -3, 1, 0], [4, 4, 5, 3, 4, 4], [0.0, 0.11, 0.31, -0.2, 0.47, -0.48])
    # A break in the index leaves the next symbol without a CPE
    gen.data_block(0, 107, [0, 1], [4, 4], [0.05, 0.15])

    # 8K data with the two-sample slips of the window-shift ramp case
    gen.clear()
    gen.data_block(2, 7, [0, 2, -2, 0], [5, 5, 6, 5], [0.1, 0.12, 0.14, 0.16])

    # Bank 1 carries another PRBS seed and map bank 1 is selected
    gen.clear()
    gen.data_block(0, 40, [0, 0, -1], [4, 4, 4], [0.3, 0.2, 0.1], bank=1, map_bank=1)

    # Integer search at the edges and the centre of the range
    gen.clear()
    for offset in (-32, -1, 0, 1, 32):
        gen.int_pair(0, [offset], [1.0])
    gen.int_pair(2, [5], [1.0])
    # Reliability test: noise alone, and two patterns with ratios either side of 16/9. The
    # sub-band magnitudes leave 2K with 45 pilots too little margin for a second pattern, so
    # the pair above 16/9 is in 8K.
    gen.int_pair(0, [], [], noise=1.0)
    gen.int_pair(0, [3, -7], [1.0, 0.85])
    gen.int_pair(0, [-3, 9], [1.0, 0.62])
    gen.int_pair(2, [-3, 9], [1.0, 0.62])

    # Pilot-phase test at every phase, with unequal exponents in the pair
    for phase, (exp_a, exp_b) in enumerate([(4, 4), (4, 5), (5, 3), (3, 3)]):
        gen.phase_pair(0, phase, exp_a, exp_b)

    # 8K guard 1/4 at 117 ppm and 200 ppm: untagged drift of 1.2 and 2.05 samples per symbol
    gen.clear()
    gen.data_block(2, 20, [0, 0, 0, 0], [5, 5, 5, 5], [0.2, 0.25, 0.3, 0.35], drift=1.2)
    # The SCO loop's release ends the hold of the searches above from symbol 32 on
    gen.release_from(32)
    gen.clear()
    gen.data_block(2, 30, [0, 0, 2, 0], [5, 5, 5, 6], [-0.1, -0.05, 0.0, 0.05], drift=2.05)
    gen.clear()
    gen.int_pair(2, [-11], [1.0], drift=1.2)
    gen.int_pair(2, [23], [1.0], drift=2.05)

    gen.write(cp_lists)


if __name__ == "__main__":
    main()
