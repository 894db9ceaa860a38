#!/usr/bin/env python3
"""Receive branches of one transmission: the same symbols through independent channels and noise."""

import argparse
import math
import pathlib
import sys
import tempfile

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "gen"))
import erd_gen  # noqa: E402
import genie  # noqa: E402

OUT_ONE = 512
OUT_MAX = 2047
CSI_MAX = 255
CSI_GAIN = 0x40


def generate_branch(case, branch, level_dbfs, out_dir, map_dir):
    """One branch: channel and noise from the branch seed, symbols from the case seed.

    erd_gen.generate draws the symbols, the channel and the noise from one generator. We
    give its transmitter a generator of its own, seeded by the case, so every branch sends
    the same symbols while the branch seed decides the rest.
    """
    branch_case = dict(case, seed=f"{case['seed']}/branch{branch}", level_dbfs=level_dbfs)
    original = erd_gen.Transmitter
    tx_seed = erd_gen.seed_value(case["seed"])
    erd_gen.Transmitter = lambda c, m, _: original(c, m, np.random.default_rng(tx_seed))
    try:
        return erd_gen.generate(branch_case, out_dir, map_dir)
    finally:
        erd_gen.Transmitter = original


def read_genie(case_dir, count):
    rows = []
    with open(case_dir / "genie.txt") as handle:
        lines = handle.read().splitlines()
    for start in range(0, len(lines), count + 1):
        block = np.loadtxt(lines[start + 1:start + 1 + count], ndmin=2)
        rows.append((block[:, 0] + 1j * block[:, 1], block[:, 2] + 1j * block[:, 3]))
    return rows


def output_format(values):
    """Equalized carriers as the output stream carries them: 1/512 steps, saturated."""
    rails = [np.clip(np.round(part * OUT_ONE), -OUT_MAX, OUT_MAX) for part in (values.real, values.imag)]
    return (rails[0] + 1j * rails[1]) / OUT_ONE


def csi_of(estimate, amplitude, size):
    """CSI rule of the interface with the estimate in front-end LSB per unit carrier."""
    power = (8.0 * size * amplitude) ** 2 * np.abs(estimate) ** 2
    return np.minimum(CSI_MAX, np.round(CSI_GAIN * power / 2.0 ** 36))


def combine(values, weights):
    """x = sum(w x) / sum(w) per carrier, the plain mean where every weight is zero."""
    total = weights.sum(axis=0)
    mean = values.mean(axis=0)
    weighted = (weights * values).sum(axis=0) / np.where(total > 0, total, 1.0)
    return np.where(total > 0, weighted, mean)


def mer_db(signal, error):
    return 10 * math.log10(signal / error)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case description (JSON) with a branches field")
    parser.add_argument("-o", "--out", required=True, help="output folder")
    parser.add_argument("--maps", help="folder of carrier_map.json, by default that of the case")
    args = parser.parse_args()
    case_path = pathlib.Path(args.case)
    case = erd_gen.load_case(case_path)
    branches = int(case.get("branches", 4))
    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    map_dir = pathlib.Path(args.maps) if args.maps else case_path.parent

    # Common front-end gain: a first pass finds each branch's gain, the second applies the
    # smallest to all, so the noise has one level in LSB and CSI weights give true MRC
    gains = []
    with tempfile.TemporaryDirectory() as scratch:
        for branch in range(branches):
            params, _ = generate_branch(case, branch, case["level_dbfs"], pathlib.Path(scratch) / str(branch),
                                        map_dir)
            gains.append(params["amplitude"])
    common = min(gains)
    truths = []
    for branch in range(branches):
        level = case["level_dbfs"] + 20 * math.log10(common / gains[branch])
        params, truth = generate_branch(case, branch, level, out_dir / f"branch{branch}", map_dir)
        if abs(params["amplitude"] / common - 1) > 1e-9:
            raise SystemExit(f"branch {branch}: tone amplitude {params['amplitude']} against {common}")
        truths.append(truth)
        genie.run(out_dir / f"branch{branch}")

    # Same symbols on every branch
    reference = truths[0]
    for branch, truth in enumerate(truths[1:], 1):
        same = len(truth) == len(reference) and all(
            a["index"] == b["index"] and np.array_equal(a["values"], b["values"]) for a, b in zip(truth, reference))
        if not same:
            raise SystemExit(f"branch {branch} does not carry the symbols of branch 0")

    # Predictions from the true channels, zero forcing per branch and MRC over all
    size = erd_gen.CARRIERS[case["mode"]]
    count = erd_gen.ACTIVE[case["mode"]]
    noise = 10 ** (-case["snr_db"] / 10)
    signal = 0.0
    zf_error = np.zeros(branches)
    mrc_error = 0.0
    for position, symbol in enumerate(reference):
        data = symbol["kinds"] == 0
        power = np.array([np.abs(truths[b][position]["channel"][data] / common) ** 2 for b in range(branches)])
        signal += np.sum(np.abs(symbol["values"][data]) ** 2)
        zf_error += np.sum(noise / power, axis=1)
        mrc_error += np.sum(noise / power.sum(axis=0))

    # Genie receivers per branch, combined by their own CSI; history from the first symbol
    genies = [read_genie(out_dir / f"branch{b}", count) for b in range(branches)]
    genie_error = np.zeros(branches)
    combined_error = 0.0
    csi_values = []
    for position, symbol in enumerate(reference):
        data = symbol["kinds"] == 0
        sent = symbol["values"][data]
        values = np.array([output_format(genies[b][position][1]) for b in range(branches)])
        estimates = np.array([genies[b][position][0] / genies[b][position][1] for b in range(branches)])
        weights = csi_of(estimates, common, size)
        csi_values.append(weights[:, data])
        genie_error += np.sum(np.abs(values[:, data] - sent) ** 2, axis=1)
        combined_error += np.sum(np.abs(combine(values, weights)[data] - sent) ** 2)
    csi_values = np.concatenate(csi_values, axis=1)

    figures = {"branches": branches, "symbols": len(reference), "amplitude": common, "csi_gain": CSI_GAIN}
    for b in range(branches):
        figures[f"zf_theory_db_{b}"] = mer_db(signal, zf_error[b])
        figures[f"genie_db_{b}"] = mer_db(signal, genie_error[b])
        figures[f"level_db_{b}"] = 20 * math.log10(common / gains[b])
    figures["mrc_theory_db"] = mer_db(signal, mrc_error)
    figures["genie_mrc_db"] = mer_db(signal, combined_error)
    figures["csi_mean"] = float(csi_values.mean())
    figures["csi_zero_fraction"] = float(np.mean(csi_values == 0))
    figures["csi_full_fraction"] = float(np.mean(csi_values == CSI_MAX))
    # Second channel for a background scan: its own transmitter, channel, offsets and timing
    if case.get("scan"):
        scan_case = {key: value for key, value in case.items() if key not in ("scan", "branches")}
        scan_case.update(case["scan"])
        params, truth = erd_gen.generate(scan_case, out_dir / "scan", map_dir)
        genie.run(out_dir / "scan")
        if (params["mode"], params["guard"]) != (case["mode"], case["guard"]):
            raise SystemExit("the scan channel must use the mode and guard of the live one")
        figures["scan_cfo_carriers"] = params["cfo_carriers"]
        figures["scan_symbols"] = len(truth)

    with open(out_dir / "multi.txt", "w") as handle:
        for key, value in figures.items():
            handle.write(f"{key} {float(value)!r}\n")
    print(f"{case['name']}: {branches} branches, {len(reference)} symbols")
    for key, value in figures.items():
        print(f"  {key} {value:.3f}" if isinstance(value, float) else f"  {key} {value}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
