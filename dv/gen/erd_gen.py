#!/usr/bin/env python3
"""OFDM transmitter and channel model that writes front-end stimulus and ground truth."""

import argparse
import json
import math
import pathlib
import sys
import zlib

import numpy as np
from scipy.special import i0

sys.dont_write_bytecode = True
import genie  # noqa: E402

CARRIERS = {0: 2048, 1: 4096, 2: 8192}
ACTIVE = {0: 1705, 1: 3409, 2: 6817}
PERIOD_US = {0: 7.0 / 64.0, 1: 1.0 / 8.0, 2: 7.0 / 48.0}
CP_TOTAL = {0: 45, 1: 89, 2: 177}
QAM_SCALE = {4: math.sqrt(2.0), 16: math.sqrt(10.0), 64: math.sqrt(42.0)}
FULL_SCALE = 2048.0

DEFAULTS = {
    "description": "",
    "seed": "default",
    "mode": 0,
    "guard": 0,
    "bw": 0,
    "qam": 16,
    "symbols": 30,
    "first_index": 0,
    "timing_offset": 0,
    "cfo_carriers": 0.0,
    "cfo_hz": None,
    "sco_ppm": 0.0,
    "snr_db": 25.0,
    "level_dbfs": -12.0,
    "dc_offset": 0.0,
    "channel": {"profile": "awgn"},
    "dropouts": [],
    "fades": [],
    "silences": [],
    "segments": None,
    "boost_q14": 21845,
    "sp_spacing": 12,
    "sp_shift": 3,
    "prbs_poly": 0x005,
    "prbs_seed": 0x7FF,
    "carrier_map": "carrier_map.json",
    "fir": "sinc",
}

# Frequency-interpolator set that firmware programs: the reset set 0, or set 1 loaded
FIR_CHOICES = {"linear": 0, "sinc": 1}


def seed_value(name):
    return zlib.crc32(name.encode("utf-8"))


def guard_length(mode, guard):
    return CARRIERS[mode] >> (5 - guard)


def prbs_bits(count, poly, seed):
    state = seed
    bits = np.empty(count, dtype=np.int8)
    for k in range(count):
        bits[k] = state & 1
        feedback = bin(state & poly).count("1") & 1
        state = (feedback << 10) | (state >> 1)
    return bits


def gray_to_binary(gray):
    value = gray.copy()
    shift = gray >> 1
    while np.any(shift):
        value ^= shift
        shift >>= 1
    return value


def qam_points(rng, count, order):
    bits_per_rail = int(math.log2(order)) // 2
    levels = 1 << bits_per_rail
    rails = []
    for _ in range(2):
        gray = rng.integers(0, levels, count)
        rails.append(2 * gray_to_binary(gray) - (levels - 1))
    return (rails[0] + 1j * rails[1]) / QAM_SCALE[order]


# Carrier map
def make_carrier_map(seed_name="carrier-map"):
    """Draw the continual-pilot lists: both band edges plus a uniform draw of the rest."""
    rng = np.random.default_rng(seed_value(seed_name))
    lists = {}
    for mode, name in ((0, "2k"), (1, "4k"), (2, "8k")):
        count = CP_TOTAL[mode]
        last = ACTIVE[mode] - 1
        inner = rng.choice(np.arange(1, last), size=count - 2, replace=False)
        lists[name] = sorted([0, last] + [int(k) for k in inner])
    return lists


def load_carrier_map(path):
    with open(path) as handle:
        data = json.load(handle)
    return {0: data["2k"], 1: data["4k"], 2: data["8k"]}


class Transmitter:
    def __init__(self, case, carrier_map, rng):
        self.case = case
        self.rng = rng
        self.boost = case["boost_q14"] / 16384.0
        self.carrier_map = carrier_map
        self.prbs = {}

    def reference(self, mode, boost):
        if mode not in self.prbs:
            bits = prbs_bits(ACTIVE[mode], self.case["prbs_poly"], self.case["prbs_seed"])
            self.prbs[mode] = 1.0 - 2.0 * bits
        return boost * self.prbs[mode]

    def carriers(self, mode, index, pilots_of=None):
        setting = pilots_of or {"sp_spacing": self.case["sp_spacing"], "sp_shift": self.case["sp_shift"],
                                "boost": self.boost, "map": self.carrier_map}
        count = ACTIVE[mode]
        k = np.arange(count)
        values = qam_points(self.rng, count, self.case["qam"])
        kinds = np.zeros(count, dtype=np.int8)
        phase = index % 4
        scattered = (k % setting["sp_spacing"]) == setting["sp_shift"] * phase
        kinds[scattered] = 1
        kinds[setting["map"][mode]] = 2
        pilots = kinds > 0
        values[pilots] = self.reference(mode, setting["boost"])[pilots]
        return values, kinds

    def waveform(self, mode, guard, values):
        """Two samples per elementary period, cyclic prefix included, unit tone amplitude."""
        size = 2 * CARRIERS[mode]
        spectrum = np.zeros(size, dtype=complex)
        bins = (np.arange(ACTIVE[mode]) - (ACTIVE[mode] - 1) // 2) % size
        spectrum[bins] = values
        useful = np.fft.ifft(spectrum) * size
        prefix = 2 * guard_length(mode, guard)
        return np.concatenate([useful[-prefix:], useful])


# Channel
def delay_profile(case, period_us, rng):
    channel = case["channel"]
    if channel.get("profile", "awgn") == "awgn":
        return np.ones(1), np.ones(1)
    rms_us = channel.get("rms_delay_us", 5.2)
    max_us = channel.get("max_delay_us") or 6.0 * rms_us
    step_us = period_us / 2.0
    taps = max(1, int(max_us / step_us))
    power = np.exp(-np.arange(taps) * step_us / rms_us)
    power /= power.sum()
    gains = np.sqrt(power / 2.0) * (rng.standard_normal(taps) + 1j * rng.standard_normal(taps))
    return power, gains


class Doppler:
    """Sum of sinusoids per tap with a Jakes spectrum, evaluated on a coarse grid."""

    SINUSOIDS = 16
    GRID = 32

    def __init__(self, power, doppler_per_sample, rng, still_until=0.0):
        taps = len(power)
        self.still_until = still_until
        self.scale = np.sqrt(power / self.SINUSOIDS)
        angles = (2 * np.pi * (np.arange(self.SINUSOIDS)[None, :] + rng.random((taps, self.SINUSOIDS)))
                  / self.SINUSOIDS)
        self.rate = 2 * np.pi * doppler_per_sample * np.cos(angles)
        self.phase = 2 * np.pi * rng.random((taps, self.SINUSOIDS))

    def gains_at(self, time, taps=slice(None)):
        time = np.maximum(np.atleast_1d(np.asarray(time, dtype=float)), self.still_until)
        phases = self.rate[taps, :, None] * time[None, None, :] + self.phase[taps, :, None]
        return self.scale[taps, None] * np.exp(1j * phases).sum(axis=1)

    def apply(self, signal):
        # One tap at a time, because the whole grid of every tap and sinusoid
        # takes gigabytes for a long case
        length = len(signal)
        grid = np.arange(0, length + self.GRID, self.GRID)
        times = np.arange(length)
        out = np.zeros(length, dtype=complex)
        for tap in range(len(self.scale)):
            coarse = self.gains_at(grid, slice(tap, tap + 1))[0]
            gain = np.interp(times, grid, coarse.real) + 1j * np.interp(times, grid, coarse.imag)
            out[tap:] += gain[tap:] * signal[:length - tap]
        return out


def interpolate(signal, positions, half=32, cutoff=0.4, beta=9.0):
    """Band-limited value of signal (unit spacing) at real positions, windowed-sinc kernel."""
    out = np.zeros(len(positions), dtype=complex)
    offsets = np.arange(-half + 1, half + 1)
    padded = np.concatenate([np.zeros(half), signal, np.zeros(half + 1)])
    norm = i0(beta)
    for start in range(0, len(positions), 65536):
        pos = positions[start:start + 65536]
        base = np.floor(pos).astype(np.int64)
        distance = (pos - base)[:, None] - offsets[None, :]
        window = i0(beta * np.sqrt(np.clip(1.0 - (distance / half) ** 2, 0.0, None))) / norm
        kernel = 2 * cutoff * np.sinc(2 * cutoff * distance) * window
        out[start:start + len(pos)] = (padded[base[:, None] + offsets[None, :] + half] * kernel).sum(axis=1)
    return out


# Case handling
def load_case(path, overrides=()):
    with open(path) as handle:
        case = dict(DEFAULTS)
        case.update(json.load(handle))
    for item in overrides:
        key, value = item.split("=", 1)
        try:
            case[key] = json.loads(value)
        except json.JSONDecodeError:
            case[key] = value
    case["name"] = pathlib.Path(path).stem
    return case


def segment_list(case):
    if case["segments"]:
        return [(seg["mode"], seg["guard"], seg["symbols"]) for seg in case["segments"]]
    return [(case["mode"], case["guard"], case["symbols"])]


# A segment may change the channel bandwidth, the carrier map or the pilot pattern and boost.
# The front end keeps the sample rate of the case's own bandwidth.
def segment_settings(case, carrier_map, map_dir):
    settings = []
    for seg in case["segments"] or [{}]:
        map_name = seg.get("carrier_map", case["carrier_map"])
        settings.append({"bw": seg.get("bw", case["bw"]),
                         "sp_spacing": seg.get("sp_spacing", case["sp_spacing"]),
                         "sp_shift": seg.get("sp_shift", case["sp_shift"]),
                         "boost_q14": seg.get("boost_q14", case["boost_q14"]),
                         "boost": seg.get("boost_q14", case["boost_q14"]) / 16384.0,
                         "delay": seg.get("delay", 0),
                         "late": seg.get("late", 0),
                         "map_name": map_name,
                         "map": carrier_map if map_name == case["carrier_map"]
                         else load_carrier_map(map_dir / map_name)})
    return settings


def to_front_end(pieces, stretches):
    """Places native-rate pieces on the front-end sample grid; returns the stream and starts."""
    starts = np.concatenate([[0.0], np.cumsum([len(p) * r for p, r in zip(pieces, stretches)])])
    out = np.zeros(int(np.ceil(starts[-1])), dtype=complex)
    first = 0
    while first < len(pieces):
        last = first
        while last + 1 < len(pieces) and stretches[last + 1] == stretches[first]:
            last += 1
        native = np.concatenate(pieces[first:last + 1])
        begin = starts[first]
        if stretches[first] == 1.0 and begin == int(begin):
            out[int(begin):int(begin) + len(native)] += native
        else:
            end = begin + (len(native) - 1) * stretches[first]
            grid = np.arange(int(np.ceil(begin)), min(len(out), int(end) + 1))
            out[grid] += interpolate(native, (grid - begin) / stretches[first])
        first = last + 1
    return out, starts[:-1]


def generate(case, out_dir, map_dir):
    rng = np.random.default_rng(seed_value(case["seed"]))
    carrier_map = load_carrier_map(map_dir / case["carrier_map"])
    transmitter = Transmitter(case, carrier_map, rng)
    period_us = PERIOD_US[case["bw"]]
    segments = segment_list(case)
    settings = segment_settings(case, carrier_map, map_dir)
    mode0, guard0, _ = segments[0]
    size0 = CARRIERS[mode0]
    length0 = size0 + guard_length(mode0, guard0)

    # Symbol list, with lead-in symbols ahead of symbol 0 and one spare after the last
    lead = case["timing_offset"] // length0 + 1
    plan = [(mode0, guard0, False, 0)] * lead
    for number, (mode, guard, count) in enumerate(segments):
        plan += [(mode, guard, True, number)] * count
    plan.append(plan[-1][:2] + (False, plan[-1][3]))

    # Transmitter
    pieces = []
    stretches = []
    records = []
    index = case["first_index"] - lead
    # A segment delay is a channel delay that steps at the segment's first symbol, and a
    # segment's late is a step of the transmitter's own timing. Either way that symbol takes the
    # extra samples as a longer prefix, or loses them from its prefix when the delay shrinks.
    # The truth stays on the transmitter's grid, so it follows a late step but not a delay step.
    delay_now = 0
    late_now = 0
    for mode, guard, kept, number in plan:
        setting = settings[number]
        values, kinds = transmitter.carriers(mode, index, setting)
        wave = transmitter.waveform(mode, guard, values)
        step = 2 * (setting["delay"] - delay_now + setting["late"] - late_now)
        if setting["late"] < late_now:
            raise ValueError(f"segment {number}: a late step may only grow")
        if setting["delay"] < 0:
            raise ValueError(f"segment {number}: a delay may not be negative")
        if 2 * abs(setting["delay"] - delay_now) > len(wave) - 2 * CARRIERS[mode]:
            raise ValueError(f"segment {number}: a delay may move by at most one guard")
        if (setting["delay"] or setting["late"]) and setting["bw"] != case["bw"]:
            raise ValueError(f"segment {number}: a delay needs the case's own bandwidth")
        if step > 0:
            useful = wave[-2 * CARRIERS[mode]:]
            prefix = np.arange(len(useful) - len(wave) - step, 0) % len(useful)
            wave = np.concatenate([useful[prefix], useful])
        elif step < 0:
            wave = wave[-step:]
        if kept:
            records.append({"index": index, "mode": mode, "guard": guard, "segment": number,
                            "stretch": PERIOD_US[setting["bw"]] / period_us,
                            "delay": setting["delay"], "lead": step,
                            "values": values, "kinds": kinds})
        delay_now = setting["delay"]
        late_now = setting["late"]
        pieces.append(wave)
        stretches.append(PERIOD_US[setting["bw"]] / period_us)
        index += 1
    tx, starts = to_front_end(pieces, stretches)
    kept_starts = [start for start, step in zip(starts, plan) if step[2]]
    for rec, start in zip(records, kept_starts):
        rec["start"] = start + rec["lead"] - 2 * rec["delay"]
    origin = int(records[0]["start"]) - 2 * case["timing_offset"]

    # Tone amplitude that gives unit mean power for the first mode
    first_power = np.mean([np.sum(np.abs(rec["values"]) ** 2) for rec in records])
    amplitude = 1.0 / math.sqrt(first_power)
    tx = tx * amplitude

    # Multipath
    power, gains = delay_profile(case, period_us, rng)
    fm_tu = case["channel"].get("fm_tu", 0.0)
    doppler = None
    if fm_tu > 0:
        # The taps may stand still up to the start of a given stream symbol and fade from there
        still = case["channel"].get("still_until_symbol", 0)
        still_until = records[still]["start"] if still > 0 else 0.0
        doppler = Doppler(power, fm_tu / (2 * size0), rng, still_until)
        rx = doppler.apply(tx)
    else:
        rx = np.convolve(tx, gains)[:len(tx)]

    # A single path up to the start of a given stream symbol, and the multipath from there
    flat = case["channel"].get("flat_until_symbol", 0)
    flat_until = int(records[flat]["start"]) if flat > 0 else 0
    rx[:flat_until] = tx[:flat_until]

    # Carrier frequency offset, phase zero at the stream origin
    if case["cfo_hz"] is not None:
        cfo_hz = float(case["cfo_hz"])
    else:
        cfo_hz = case["cfo_carriers"] / (size0 * period_us * 1e-6)
    cfo_cycles = cfo_hz * period_us * 1e-6 / 2.0
    rx = rx * np.exp(2j * np.pi * cfo_cycles * (np.arange(len(rx)) - origin))

    # Receiver sampling clock
    rate = 1.0 + case["sco_ppm"] * 1e-6
    margin = 40
    count = int((len(rx) - origin - margin) * rate)
    if case["sco_ppm"] == 0:
        rx = rx[origin:origin + count]
    else:
        rx = interpolate(rx, origin + np.arange(count) / rate)

    # Deep fades of the signal alone, given in 1x samples of the receiver as start, length and
    # depth in dB. The noise stays, so the lock test fails inside a fade.
    fade_gain = np.ones(count)
    for start, length, depth_db in case["fades"]:
        fade_gain[2 * start:2 * (start + length)] = 10 ** (-depth_db / 20)
    rx = rx * fade_gain

    # Stretches of noise alone, given like fades. The symbols that touch one are left out of
    # the truth, so a symbol output from one matches nothing.
    silent = np.zeros(count, dtype=bool)
    for start, length in case["silences"]:
        silent[2 * start:2 * (start + length)] = True
    rx[silent] = 0

    # Noise, defined as Es/N0 of a unit-power data carrier
    sigma2 = 2 * size0 * amplitude ** 2 / 10 ** (case["snr_db"] / 10)
    rx = rx + np.sqrt(sigma2 / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))

    # Front-end level, DC offset of the front end (a fraction of full scale on both rails)
    # and 12-bit quantization
    scale = FULL_SCALE * 10 ** (case["level_dbfs"] / 20) / np.sqrt(np.mean(np.abs(rx) ** 2))
    dc = case["dc_offset"] * FULL_SCALE
    rails = np.stack([np.round(rx.real * scale + dc), np.round(rx.imag * scale + dc)], axis=1)
    clipped = int(np.sum((rails > 2047) | (rails < -2048)))
    rails = np.clip(rails, -2048, 2047).astype(np.int64)

    # Dropouts, given in 1x samples
    keep = np.ones(count, dtype=bool)
    dropouts = []
    for start, length in case["dropouts"]:
        first = 2 * start
        keep[first:first + 2 * length] = False
        dropouts.append((first - int(np.sum(~keep[:first])), 2 * length))

    # Ground truth per kept symbol
    truth = []
    switch_sample = 0
    segment_starts = [(0, records[0]["index"], 0)]
    for rec in records:
        mode, guard = rec["mode"], rec["guard"]
        size = CARRIERS[mode]
        stretch = rec["stretch"]
        prefix = 2 * guard_length(mode, guard) * stretch
        start = rec["start"] - origin
        useful = start + prefix
        if (useful + 2 * size * stretch + margin) * rate >= count:
            break
        span = np.arange(int(start * rate), int((useful + 2 * size * stretch) * rate) + 1)
        if not np.all(keep[span]) or np.any(silent[span]):
            continue
        offset = np.arange(ACTIVE[mode]) - (ACTIVE[mode] - 1) // 2
        if rec["start"] < flat_until:
            taps = np.ones(1)
        elif doppler is not None:
            taps = doppler.gains_at(origin + useful + size)[:, 0]
        else:
            taps = gains
        response = np.exp(-2j * np.pi * np.outer(offset, np.arange(len(taps)) + 2 * rec["delay"])
                          / (2 * size * stretch)) @ taps
        response = response * np.mean(fade_gain[span])
        if truth and not switch_sample and (mode, guard) != (truth[-1]["mode"], truth[-1]["guard"]):
            switch_sample = int(start * rate)
        if truth and rec["segment"] != truth[-1]["segment"]:
            segment_starts.append((rec["segment"], rec["index"], int(start * rate)))
        truth.append({"index": rec["index"], "mode": mode, "guard": guard, "segment": rec["segment"],
                      "boundary": start * rate / 2.0, "useful": useful * rate / 2.0,
                      "values": rec["values"], "kinds": rec["kinds"],
                      "channel": response * amplitude * scale})

    # Files
    out_dir.mkdir(parents=True, exist_ok=True)
    np.savetxt(out_dir / "input.txt", rails[keep], fmt="%d")
    with open(out_dir / "dropouts.txt", "w") as handle:
        for position, length in dropouts:
            handle.write(f"{position} {length}\n")
    taps_rms = math.sqrt(np.sum(power * (np.arange(len(power)) * period_us / 2) ** 2)
                         - np.sum(power * np.arange(len(power)) * period_us / 2) ** 2)
    params = {
        "mode": mode0, "guard": guard0, "bw": case["bw"], "fft_size": size0,
        "carriers": ACTIVE[mode0], "guard_length": guard_length(mode0, guard0),
        "symbols": len(truth), "first_index": case["first_index"], "qam": case["qam"],
        "timing_offset": case["timing_offset"], "cfo_hz": cfo_hz,
        "cfo_carriers": cfo_hz * size0 * period_us * 1e-6, "cfo_word": cfo_hz * period_us * 1e-6 * 2 ** 32,
        "sco_ppm": case["sco_ppm"], "snr_db": case["snr_db"], "level_dbfs": case["level_dbfs"],
        "boost_q14": case["boost_q14"], "sp_spacing": case["sp_spacing"], "sp_shift": case["sp_shift"],
        "prbs_poly": case["prbs_poly"], "prbs_seed": case["prbs_seed"], "samples": int(np.sum(keep)),
        "clipped": clipped, "dropouts": len(dropouts), "amplitude": amplitude * scale,
        "period_us": period_us, "delay_spread_us": taps_rms, "fm_tu": fm_tu, "dc_offset": dc,
        "switch_sample": switch_sample,
        "fade_sample": 2 * case["fades"][0][0] if case["fades"] else -1,
        "fade_end_sample": 2 * sum(case["fades"][0][:2]) if case["fades"] else -1,
        "silence_sample": 2 * case["silences"][0][0] if case["silences"] else -1,
        "silence_end_sample": 2 * sum(case["silences"][0][:2]) if case["silences"] else -1,
    }
    with open(out_dir / "params.txt", "w") as handle:
        for key, value in params.items():
            handle.write(f"{key} {float(value)!r}\n" if isinstance(value, float) else f"{key} {value}\n")
    fir_set = FIR_CHOICES[case["fir"]]
    if fir_set == 0:
        rows = genie.linear_set(case["sp_shift"])
    else:
        rows = genie.sinc_set(shift=case["sp_shift"])
    with open(out_dir / "fir.txt", "w") as handle:
        for phase, row in enumerate(rows):
            for tap, value in enumerate(row):
                handle.write(f"{fir_set} {phase} {tap} {value}\n")
    with open(out_dir / "map.txt", "w") as handle:
        for mode, base in ((0, 0), (1, 64), (2, 192)):
            for offset, position in enumerate(carrier_map[mode]):
                handle.write(f"{base + offset} {position}\n")
    with open(out_dir / "segments.txt", "w") as handle:
        for number, first_index, sample in segment_starts:
            setting = settings[number]
            handle.write(f"{number} {first_index} {sample} {setting['bw']} "
                         f"{PERIOD_US[setting['bw']] / period_us!r} {setting['sp_spacing']} "
                         f"{setting['sp_shift']} {setting['boost_q14']}\n")
            with open(out_dir / f"map_{number}.txt", "w") as map_handle:
                for mode, base in ((0, 0), (1, 64), (2, 192)):
                    for offset, position in enumerate(setting["map"][mode]):
                        map_handle.write(f"{base + offset} {position}\n")
    with open(out_dir / "symbols.txt", "w") as handle:
        for rec in truth:
            handle.write(f"S {rec['index']} {rec['mode']} {rec['guard']} {rec['boundary']:.6f} {rec['useful']:.6f}\n")
            block = np.column_stack([rec["kinds"], rec["values"].real, rec["values"].imag,
                                     rec["channel"].real, rec["channel"].imag])
            np.savetxt(handle, block, fmt=["%d", "%.7f", "%.7f", "%.6f", "%.6f"])
    return params, truth


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", nargs="?", help="case description (JSON)")
    parser.add_argument("-o", "--out", help="output folder")
    parser.add_argument("--set", action="append", default=[], metavar="KEY=VALUE",
                        help="override a case field (JSON value)")
    parser.add_argument("--no-genie", action="store_true", help="skip the genie receiver")
    parser.add_argument("--write-carrier-map", metavar="PATH", help="draw the carrier map and exit")
    args = parser.parse_args()

    if args.write_carrier_map:
        lists = make_carrier_map()
        rule = ("Carriers 0 and K-1 of each mode, plus 43, 87 and 175 further positions for 2K, 4K "
                "and 8K drawn uniformly without replacement from 1..K-2 in that order by NumPy "
                "default_rng seeded with crc32('carrier-map'), then sorted.")
        with open(args.write_carrier_map, "w") as handle:
            handle.write("{\n" f' "rule": {json.dumps(rule)},\n')
            handle.write(",\n".join(f' "{name}": {json.dumps(lists[name])}' for name in ("2k", "4k", "8k")))
            handle.write("\n}\n")
        return 0

    if not args.case or not args.out:
        parser.error("a case and an output folder are needed")
    case_path = pathlib.Path(args.case)
    case = load_case(case_path, args.set)
    out_dir = pathlib.Path(args.out)
    params, truth = generate(case, out_dir, case_path.parent)
    print(f"{case['name']}: {params['samples']} samples, {len(truth)} symbols, "
          f"{params['clipped']} clipped rails, delay spread {params['delay_spread_us']:.2f} us")
    if not args.no_genie:
        result = genie.run(out_dir)
        print(f"{case['name']}: genie MER {result['mer_db']:.2f} dB, true channel "
              f"{result['perfect_mer_db']:.2f} dB over {result['data_carriers']} data carriers")
    return 0


if __name__ == "__main__":
    sys.exit(main())
