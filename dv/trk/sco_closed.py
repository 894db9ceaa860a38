#!/usr/bin/env python3
"""Pilot draws for the closed-loop SCO test of the erd_trk testbench, and its check against the model."""

import argparse
import os
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "gen"))
import sco_loop_model as model  # noqa: E402

# Name, mode, guard, profile, F, M, SCO (ppm), data symbols. A run ends after the second gear-1
# batch, because the bank of the current design has no field for the steady gains.
CASES = [
    ("jakes_p50", 0, 3, "jakes", 63, 2, 50.0, 200),
    ("jakes_m50", 0, 3, "jakes", 63, 2, -50.0, 200),
    ("jakes_p200", 0, 3, "jakes", 63, 2, 200.0, 200),
    ("jakes_m200", 0, 3, "jakes", 63, 2, -200.0, 200),
    ("awgn_m200", 0, 0, "awgn", 1, 30, -200.0, 300),
]
DRAWS = 8
CI_RUNS = ["jakes_p200_0", "awgn_m200_0"]

TWO_30 = 2.0 ** 30
SCO_TOL = 107.0
SCO_REL = 0.01
WORD_TOL = 4.0
CLAMP = 107374.0
WORD_LIMIT = 322123.0
AMBIGUOUS_PPM = 2.0
UNWRAP_MARGIN = 0.01
PULL_BOUND_PPM = 10.0
STEP_LIMIT_PPM = 800.0
STEP_CHANGE_PPM = 250.0
MARK_MARGIN_PPM = 5.0
DELAY_WINDOW_PPM = 250.0
DELAY_MARGIN = 0.01
# Eight times the mean absolute delay change in 1/256 sample after reset
SPREAD_RESET = 8 * 4 * 256


def own_delay(carriers, values, fft_size, centre):
    """Channel delay in 1/256 sample as the testbench measures it, from the stepwise unwrapped pilot phase."""
    theta = np.angle(np.asarray(values)) / (2 * np.pi)
    steps = theta[1:] - theta[:-1]
    phase = np.concatenate(([theta[0]], theta[0] + np.cumsum(steps - np.floor(steps + 0.5))))
    x = np.asarray(carriers, float) - centre
    n = len(x)
    slope = (n * np.sum(x * phase) - np.sum(x) * np.sum(phase)) / (n * np.sum(x * x) - np.sum(x) ** 2)
    value = -slope * fft_size * 256.0
    rounded = int(np.floor(value + 0.5)) if value >= 0 else -int(np.floor(-value + 0.5))
    return max(-32768, min(32767, rounded))


def export(out):
    out.mkdir(parents=True, exist_ok=True)
    for name, mode, guard, profile, frames, pairs, ppm, symbols in CASES:
        for number in range(DRAWS):
            run = f"{name}_{number}"
            draw = model.Draw(mode, guard, profile, symbols, f"trk-sco-closed-{run}")
            with open(out / f"{run}.txt", "w") as handle:
                handle.write(f"{mode} {guard} {frames} {pairs} {ppm:.3f} {symbols} {run}\n")
                for symbol in range(symbols):
                    members = draw.phase_members(symbol)
                    handle.write(f"S {symbol} {len(members)}\n")
                    for position, value in zip(members, draw.pilots[symbol, members]):
                        handle.write(f"{draw.positions[position]} {value.real:.7f} {value.imag:.7f}\n")
    for name, *_ in CASES:
        (out / f"{name}.list").write_text("".join(f"{out / name}_{number}.txt\n" for number in range(DRAWS)))
    (out / "ci.list").write_text("".join(f"{out / name}.txt\n" for name in CI_RUNS))


def read_log(path):
    """Runs of the simulation log: header, then per symbol its step record and its pilots."""
    runs = []
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "RUN":
                runs.append({"header": fields[1:], "symbols": [], "end": None})
            elif fields[0] == "S":
                pulses = [int(value) for value in fields[8:8 + int(fields[7])]]
                runs[-1]["symbols"].append({"index": int(fields[1]), "shift": int(fields[2]),
                                            "exponent": int(fields[3]), "applied": int(fields[4]),
                                            "word": int(fields[5]), "freq": int(fields[6]), "pulses": pulses,
                                            "carriers": [], "values": []})
            elif fields[0] == "P":
                record = runs[-1]["symbols"][-1]
                record["carriers"].append(int(fields[1]))
                record["values"].append(complex(int(fields[2]), int(fields[3])))
            elif fields[0] == "END":
                runs[-1]["end"] = fields[1:]
    return runs


class Replay:
    """The specification's batch schedule on the pilots that the testbench fed."""

    def __init__(self, run, draw_dir):
        mode, guard, frames, pairs = (int(value) for value in run["header"][:4])
        self.sco = float(run["header"][4])
        self.name = run["header"][6]
        self.draw = model.Draw(mode, guard, "awgn", 1, "unused")
        self.frames = frames
        self.pairs = pairs
        self.symbols = run["symbols"]
        self.draw_file = pathlib.Path(draw_dir) / f"{self.name}.txt"

    def received(self, symbol):
        record = self.symbols[symbol]
        carriers = np.array(record["carriers"])
        values = np.array(record["values"]) * 2.0 ** record["exponent"]
        return carriers // 3, values

    def net_shift(self, older, newer):
        return sum(self.symbols[s]["shift"] for s in range(older + 1, newer + 1))

    def batch(self, first, length):
        draw = self.draw
        sums = np.zeros(len(draw.positions), complex)
        fits = []
        for symbol in range(first + 4, first + length):
            members, value = self.received(symbol)
            old_members, reference = self.received(symbol - 4)
            if not np.array_equal(members, old_members):
                raise ValueError(f"symbol {symbol}: pilots differ from those four symbols earlier")
            ramp = np.exp(-2j * np.pi * draw.offsets[members] * self.net_shift(symbol - 4, symbol)
                          / draw.fft_size)
            product = value * np.conj(reference) * ramp
            sums[members] += product
            fits.append(draw.ppm(model.line_slope(draw.offsets[members], product, draw.spacing), 4))
        lag = 16 * draw.fft_size // 2048
        return draw.ppm(model.sum_slope(draw.offsets, sums, lag), 4), np.array(fits), self.unwrap_allowance(sums, lag)

    def unwrap_allowance(self, sums, lag):
        """Largest change of the estimate, in ppm, from positions that either unwrap could take.

        A position whose residual lies within UNWRAP_MARGIN of a half turn may fall on the other
        side in a design with 16-bit angles (2^-16 turn per angle, and a coarse slope that far
        off moves the line by under 0.002 rad at the band edge), so flipping it by a turn counts
        as a match. Each flip moves the slope by 2*pi*|x - xbar| / sum((x - xbar)^2).
        """
        x = self.draw.offsets
        slope = np.angle(np.sum(sums[lag:] * np.conj(sums[:-lag]))) / (x[lag] - x[0])
        centre = np.mean(x)
        intercept = np.angle(np.sum(sums * np.exp(-1j * slope * (x - centre))))
        residual = model.wrap(np.angle(sums) - intercept - slope * (x - centre))
        close = np.pi - np.abs(residual) < UNWRAP_MARGIN
        flips = 2 * np.pi * np.abs(x[close] - centre) / np.sum((x - centre) ** 2)
        return abs(self.draw.ppm(np.sum(flips), 4))

    def step_marks(self):
        """Symbols held by the delay-step mark of the interface document, and decisions too close to call.

        A fit marks a step when its drift exceeds 800 ppm over four symbols, or differs by more
        than 250 ppm from the last accepted fit. The channel delay of a symbol marks a step when
        it differs from that of the previous symbol by more than 4 (N + Ng) 250e-6 samples, which
        is judged from the start, from the end of every hold to the next accepted fit, and during
        a hold, where it starts the hold again. The change must also exceed four times the mean
        absolute change from symbol to symbol, kept as eight times that mean with a factor of
        1/8 per symbol, where a change beyond four times the mean counts as four times the
        mean and each pair is taken at the next delay. The draws carry no failed lock test, so
        every pair teaches the mean. The marked
        symbol and the three after it are held, and the first fit after them is accepted
        without the second test.
        """
        draw = self.draw
        centre = draw.positions[0] - draw.offsets[0]
        window = 4 * draw.period * DELAY_WINDOW_PPM * 1e-6
        held = set()
        close = []
        last = None
        hold = 0
        previous = None
        pending = None
        spread = SPREAD_RESET
        for symbol in range(len(self.symbols)):
            record = self.symbols[symbol]
            delay = own_delay(record["carriers"], record["values"], draw.fft_size, centre)
            delay_step = False
            if previous is not None:
                size = abs(delay + 256 * record["shift"] - previous)
                if last is None or hold:
                    change = size / 256.0
                    if abs(change - window) < DELAY_MARGIN * window:
                        close.append(symbol)
                    delay_step = change > window and 2 * size > spread
                if pending is not None:
                    spread = spread + min(pending, spread >> 1) - (spread >> 3)
                pending = size
            previous = delay
            if delay_step:
                held.add(symbol)
                hold = 3
                last = None
                continue
            if hold:
                hold -= 1
                held.add(symbol)
                continue
            if symbol < 4:
                continue
            members, value = self.received(symbol)
            _, reference = self.received(symbol - 4)
            ramp = np.exp(-2j * np.pi * draw.offsets[members] * self.net_shift(symbol - 4, symbol)
                          / draw.fft_size)
            fit = draw.ppm(model.line_slope(draw.offsets[members], value * np.conj(reference) * ramp,
                                            draw.spacing), 4)
            change = None if last is None else abs(fit - last)
            if abs(abs(fit) - STEP_LIMIT_PPM) < MARK_MARGIN_PPM or (
                    change is not None and abs(change - STEP_CHANGE_PPM) < MARK_MARGIN_PPM):
                close.append(symbol)
            if abs(fit) > STEP_LIMIT_PPM or (change is not None and change > STEP_CHANGE_PPM):
                held.add(symbol)
                hold = 3
                last = None
            else:
                last = fit
        return held, close

    def stimulus_error(self):
        """Largest deviation of the fed pilots from the draw, rotated by the applied words and shifts."""
        truth = []
        with open(self.draw_file) as lines:
            next(lines)
            for line in lines:
                fields = line.split()
                if fields[0] == "S":
                    truth.append({})
                else:
                    truth[-1][int(fields[0])] = complex(float(fields[1]), float(fields[2]))
        draw = self.draw
        centre = draw.positions[0] - draw.offsets[0]
        timing = 0.0
        worst = 0.0
        for symbol, record in enumerate(self.symbols):
            if symbol > 0:
                timing += draw.period * (self.sco * 1e-6 + self.symbols[symbol - 1]["applied"] / TWO_30)
                timing -= record["shift"]
            scale = 4000.0 * 2.0 ** -record["exponent"]
            for carrier, value in zip(record["carriers"], record["values"]):
                expected = truth[symbol][carrier] * np.exp(-2j * np.pi * (carrier - centre) * timing
                                                           / draw.fft_size) * scale
                worst = max(worst, abs(value - expected))
        return worst


def check_run(run, draw_dir, log):
    replay = Replay(run, draw_dir)
    symbols = replay.symbols
    count = len(symbols)
    errors = []
    notes = {"batches": 0, "matched": 0, "ambiguous": 0, "discarded": 0, "held": 0, "worst_sco": 0.0,
             "worst_word": 0.0}
    if run["end"] is None or count == 0:
        return ["run did not finish"], notes, None

    # Stimulus: the pilots are the draw at the timing that the DUT's own words and slips set
    stimulus = replay.stimulus_error()
    if stimulus > 1.5:
        errors.append(f"fed pilots up to {stimulus:.2f} LSB off the draw at the applied timing")

    # Batches by the specification, decided on the model's own estimates. A batch that holds a
    # symbol of a delay-step hold is discarded and gives no estimate.
    held, close = replay.step_marks()
    notes["held"] = len(held)
    if close:
        errors.append(f"step-mark decision within {MARK_MARGIN_PPM:.0f} ppm of its threshold at symbol "
                      f"{close[0]}, so the batches after it cannot be judged")
        count = min(count, close[0])
    expected = []
    first = 0
    accepted = 0
    while True:
        gear = model.Schedule.gear(accepted)
        length = model.PULL_LENGTH if gear == 0 else replay.frames + 4 * replay.pairs
        last = first + length - 1
        if last + 1 >= count:
            break
        if held & set(range(first, last + 1)):
            expected.append({"last": last, "gear": gear, "discarded": True})
            first = last + 1
            continue
        estimate, fits, allowance = replay.batch(first, length)
        distance = abs(estimate - model.fit_median(fits)) if gear > 0 else 0.0
        rejected = gear > 0 and distance > model.REJECT_PPM
        expected.append({"last": last, "gear": gear, "estimate": estimate, "rejected": rejected,
                         "discarded": False,
                         "allowance": allowance,
                         "ambiguous": gear > 0 and abs(distance - model.REJECT_PPM) < AMBIGUOUS_PPM})
        if rejected:
            first = last + 1
        else:
            accepted += 1
            first = last + model.LATENCY

    # Every DUT estimate must be one of the model's, in the step of the batch's last symbol or the next
    pulses = [(symbol, value) for symbol, record in enumerate(symbols) for value in record["pulses"]]
    taken = set()
    for batch in expected:
        notes["batches"] += 1
        matches = [i for i, (symbol, _) in enumerate(pulses) if symbol in (batch["last"], batch["last"] + 1)
                   and i not in taken]
        if batch["discarded"]:
            notes["discarded"] += 1
            if matches:
                errors.append(f"batch ending at symbol {batch['last']} holds a delay-step hold, but the DUT "
                              f"gave an estimate")
            continue
        want = batch["estimate"] * 1e-6 * TWO_30
        if batch["rejected"] and not matches:
            continue
        if len(matches) != 1:
            errors.append(f"batch ending at symbol {batch['last']} (gear {batch['gear']}): "
                          f"{len(matches)} DUT estimates in its two steps, one expected")
            continue
        taken.add(matches[0])
        got = pulses[matches[0]][1]
        difference = abs(got - want)
        tolerance = SCO_TOL + SCO_REL * abs(want) + batch["allowance"] * 1e-6 * TWO_30
        if batch["ambiguous"]:
            notes["ambiguous"] += 1
            continue
        notes["worst_sco"] = max(notes["worst_sco"], difference)
        if difference > tolerance:
            errors.append(f"batch ending at symbol {batch['last']} (gear {batch['gear']}): o_sco_est {got} "
                          f"({got / TWO_30 * 1e6:.3f} ppm), model {want:.0f} ({batch['estimate']:.3f} ppm), "
                          f"tolerance {tolerance:.0f}")
        else:
            notes["matched"] += 1
        batch["dut"] = got
    for i, (symbol, value) in enumerate(pulses):
        if i not in taken:
            errors.append(f"DUT estimate {value} at symbol {symbol} belongs to no batch of the model")

    # The loop word moves only at an accepted batch, in its last step or the next, by KP·e of the
    # DUT's own estimate
    word = 0
    settle = {}
    for batch in expected:
        if not batch["discarded"] and not batch["rejected"] and "dut" in batch:
            settle[batch["last"] + 1] = batch
    moving = set(settle) | {symbol - 1 for symbol in settle}
    for symbol, record in enumerate(symbols):
        if symbol in settle:
            batch = settle[symbol]
            step = model.KP[batch["gear"]] * batch["dut"]
            if batch["gear"] == 0:
                step = max(-CLAMP, min(CLAMP, step))
            word = max(-WORD_LIMIT, min(WORD_LIMIT, word - step))
            difference = abs(record["word"] - word)
            notes["worst_word"] = max(notes["worst_word"], difference)
            if difference > WORD_TOL:
                errors.append(f"symbol {symbol}: o_ratio_adj {record['word']} after the batch update, "
                              f"expected {word:.0f}")
            word = record["word"]
        elif symbol not in moving and record["word"] != word:
            errors.append(f"symbol {symbol}: o_ratio_adj moved to {record['word']} with no batch update")
            word = record["word"]

    # Pull-in bound on the applied words from tracking symbol 60
    window = [abs(-record["applied"] / TWO_30 * 1e6 - replay.sco)
              for record in symbols[model.PULL_BOUND_SYMBOL:]]
    if not window:
        errors.append("empty pull-in window")
        worst = None
    else:
        worst = max(window)
        if worst > PULL_BOUND_PPM:
            errors.append(f"|SCO_EST - truth| reached {worst:.2f} ppm after symbol {model.PULL_BOUND_SYMBOL}")
    slips = sum(1 for record in symbols if record["shift"])
    print(f"{replay.name}: {count} symbols, {notes['batches']} batches ({notes['matched']} matched, "
          f"{notes['ambiguous']} near the rejection limit, {notes['discarded']} discarded by "
          f"{notes['held']} held symbols), worst |o_sco_est - model| {notes['worst_sco']:.0f} "
          f"LSB, worst word {notes['worst_word']:.0f} LSB, {slips} window shifts, stimulus within "
          f"{stimulus:.2f} LSB, pull-in window symbols {model.PULL_BOUND_SYMBOL} to {count - 1}: "
          + (f"worst {worst:.2f} ppm" if worst is not None else "empty"), file=log)
    for line in errors[:5]:
        print("  " + line, file=log)
    return errors, notes, worst


def check(log_path, draw_dir, result_path, expect_runs):
    runs = read_log(log_path)
    failed = []
    worst = []
    with open(pathlib.Path(result_path).with_suffix(".check.log"), "w") as log:
        if len(runs) != expect_runs:
            failed.append(f"{len(runs)} runs in the log, {expect_runs} expected")
        for run in runs:
            errors, _, pull = check_run(run, draw_dir, log)
            if errors:
                failed.append(f"{run['header'][6]}: {errors[0]} ({len(errors)} errors)")
            if pull is not None:
                worst.append(pull)
    verdict = "PASS" if not failed else "FAIL"
    summary = (f"{len(runs)} runs, {len(failed)} failed; worst pull-in |SCO_EST - truth| from symbol "
               f"{model.PULL_BOUND_SYMBOL}: " + (f"{max(worst):.2f} ppm" if worst else "none"))
    with open(result_path, "w") as handle:
        handle.write(verdict + "\n")
        handle.write(summary + ("; " + "; ".join(failed[:4]) if failed else "") + "\n")
    print(verdict, summary)
    for line in failed:
        print("  " + line)
    return 0


def emulate(draw_path, fault, rng):
    """A log as the testbench would write it, with the specification's loop in place of the design."""
    lines = open(draw_path).read().split("\n")
    header = lines[0].split()
    mode, guard, frames, pairs = (int(value) for value in header[:4])
    sco = float(header[4])
    count = int(header[5])
    draw = model.Draw(mode, guard, "awgn", 1, "unused")
    centre = draw.positions[0] - draw.offsets[0]
    pilots = []
    for line in lines[1:]:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "S":
            pilots.append([])
        else:
            pilots[-1].append((int(fields[0]), complex(float(fields[1]), float(fields[2]))))
    run = {"header": header, "symbols": [], "end": [str(count)]}
    replay = Replay(run, pathlib.Path(draw_path).parent)
    words = []
    timing = 0.0
    word = 0
    first = 0
    accepted = 0
    applied_before = 0
    for symbol in range(count):
        applied = words[symbol - 2] if symbol >= 2 else 0
        if symbol > 0:
            timing += draw.period * (sco * 1e-6 + applied_before / TWO_30)
        applied_before = applied
        exponent = int(rng.integers(-1, 2))
        scale = 4000.0 * 2.0 ** -exponent
        record = {"index": symbol, "shift": 0, "exponent": exponent, "applied": applied, "freq": 0, "pulses": [],
                  "carriers": [], "values": []}
        for carrier, value in pilots[symbol]:
            rotated = value * np.exp(-2j * np.pi * (carrier - centre) * timing / draw.fft_size) * scale
            record["carriers"].append(carrier)
            record["values"].append(complex(round(rotated.real), round(rotated.imag)))
        run["symbols"].append(record)
        gear = model.Schedule.gear(accepted)
        length = model.PULL_LENGTH if gear == 0 else frames + 4 * pairs
        if symbol == first + length - 1 and set(range(first, symbol + 1)) & replay.step_marks()[0]:
            first = symbol + 1
        elif symbol == first + length - 1:
            estimate, fits, _ = replay.batch(first, length)
            rejected = gear > 0 and abs(estimate - model.fit_median(fits)) > model.REJECT_PPM
            value = round(estimate * 1e-6 * TWO_30)
            record["pulses"].append(value)
            if rejected:
                first = symbol + 1
            else:
                gain = model.KP[gear] * (1.5 if fault == 2 and gear == 1 else 1.0)
                step = gain * value
                if gear == 0 and fault != 3:
                    step = max(-CLAMP, min(CLAMP, step))
                word = int(round(max(-WORD_LIMIT, min(WORD_LIMIT, word - step))))
                accepted += 1
                first = symbol + (1 if fault == 1 else model.LATENCY)
        record["word"] = word
        words.append(word)
    return run


def selftest(draw_dir):
    """The check passes on the specification's own loop and fails on each deliberate fault."""
    rng = np.random.default_rng(5)
    failures = 0
    for name in CI_RUNS:
        for fault, label in ((0, "no fault"), (1, "next batch one symbol early"), (2, "gear-1 KP 0.75"),
                             (3, "no pull-in clamp")):
            run = emulate(pathlib.Path(draw_dir) / f"{name}.txt", fault, rng)
            with open(os.devnull, "w") as log:
                errors, _, pull = check_run(run, draw_dir, log)
            caught = bool(errors)
            good = caught == (fault != 0)
            failures += not good
            print(f"{name}, {label}: {len(errors)} errors, pull-in worst {pull:.2f} ppm"
                  + ("" if good else "  <- wrong verdict") + (f" ({errors[0]})" if errors else ""))
    print("PASS" if failures == 0 else "FAIL")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    writer = commands.add_parser("export", help="write the pilot draws and the run lists")
    writer.add_argument("--out", required=True, type=pathlib.Path)
    checker = commands.add_parser("check", help="compare a simulation log with the model")
    checker.add_argument("log")
    checker.add_argument("--draws", required=True)
    checker.add_argument("--result", required=True)
    checker.add_argument("--runs", type=int, required=True, help="runs the log must hold")
    tester = commands.add_parser("selftest", help="run the check on the specification's own loop, and with faults")
    tester.add_argument("--draws", required=True)
    args = parser.parse_args()
    if args.command == "selftest":
        return selftest(args.draws)
    if args.command == "export":
        export(args.out)
        return 0
    return check(args.log, args.draws, args.result, args.runs)


if __name__ == "__main__":
    sys.exit(main())
