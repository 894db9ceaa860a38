# Erding-OFDM receiver branch

`erd_top` is one antenna branch of a DVB-T/H-class OFDM inner receiver, written
in SystemVerilog for a single 320 MHz clock on ASAP7. It takes 12-bit I/Q from
the digital front end at twice the elementary rate, acquires symbol timing and
carrier frequency on its own, tracks carrier and sampling clock, and delivers
every OFDM symbol as a header beat and its equalized carriers with channel
state information. The chip carries four instances, one per antenna.

```
               +------+  1x   +-----------------+ window+tag +---------+
 i_s_axis ---->| rsmp |------>| acq (cpc inside)|----------->|   fft   |
               +------+       +-----------------+            | 3 bufs  |
                  ^ freq, ratio      ^ slip, drift            +---------+
                  |                  |               pass 1 |      | pass 2
               +------+ cpe,seed +-----+  pilots  +-----+   |   +-----+
               | trk  |<---------| plt |<---------+ che |   |   | sbm | 3-symbol delay, drain
               +------+ pilots,  +-----+--------->+-----+   |   +-----+
                  ^     delay       ^  int, phase,   | H        | Y
                  +-----------------|--lock -> acq   v          v
                                    |              +-----+   +-----+
                                    +------------- | eqz |-->| out |--> o_m_axis
                                                   +-----+   +-----+
  cfg: APB4 registers, shadow and committed banks, carrier map, epochs, counters, scan slots, o_irq
  o_pwr_req/i_pwr_ack: five SRAM groups      o_retune_req/i_retune_ack: tuner
```

## Features

| Feature | State |
| --- | --- |
| DC removal, cubic Farrow resampler with NCO (two outputs per input slot), half-band 2:1, derotator with 32-bit phase and 16-bit sine and cosine, slip/stuff | built, unit-tested |
| Cyclic-prefix ML timing metric with recursive sums on the full band and on low-passed products, every coarse and fine result tested against ρΦ, fine timing over L symbols and the whole period, fractional CFO by CORDIC on a low-passed lag-N correlation | built |
| Blind detection of all twelve mode and guard pairs (four in the 2K build) at every `L_DET`, tracking monitor | built |
| Cold acquisition: timing, fractional, integer (±32 carriers, continual-pilot correlation), pilot phase, fractional again, then tracking and lock, SCO loop seeded from the integer windows and refined on the pilot-phase pair, output released once the SCO pull-in reads within 1/8 sample of drift over four symbols | built |
| Symbol timer, warm verify, input dropout recovery, drift past the guard, loss of lock and mode change recovery, `MODE_CHANGE` counted when cold acquisition tracks in another pair | built |
| Sleep and wake with drain passes, also when the input stops at the request, SRAM retention or power-off in pipeline order with one-bit request changes | built |
| Two scan context slots, park and restore, tuner handshake with timeout, a park whose input stops drains its held symbols, a disable ends a park that has not asked the tuner | built, top-level and four-branch tests |
| Memory-based 2K/4K/8K FFT, radix-4 with a final radix-2 stage, block floating point, three rotating buffers, 2K window deferral after a size change | built, own testbench |
| Pilot extraction, PRBS reference, CPE with window-shift ramp, sub-band continual-pilot correlation | built |
| Least-squares pilot-phase fits on phases unwrapped against a line from neighbour products, SCO batch estimator on per-position sums of the four-apart pilot products with batch length F + 4·M, rejection against the median of the batch's own fits, CFO loop with two gears, SCO loop with a clamped pull-in, a first and a steady gear, an SCO word that survives loss of lock, mode change, failed verify, sleep and park, loops that hold through a channel delay step, window drift management | built, own testbench |
| LS channel estimate, time interpolation over four symbols, early-window ramp taken out around the polyphase frequency FIR with run-time sets, channel delay estimate, every scattered-pilot pattern with shift 1 to 4 | built |
| Zero forcing by Newton-Raphson reciprocal, rounded 8-bit CSI | built |
| Three-symbol parity-banked delay, output framing, store-and-forward buffer of NMAX words, whole-symbol drop with flag, in sleep behind a stopped sink a purge of the symbols not yet presented, with the output group held on for the symbol on the stream (`STATUS.OUT_HELD`) | built |
| APB4 registers, shadow and committed banks, double-banked carrier map, epochs, restart commits that drain under the old bank, W1C interrupts, twelve event counters, SCO batch counters | built |

## Running

The test command is `.ci/run`. It installs NumPy and SciPy with pip and runs
these targets:

```
make lint       # Verilator -Wall and slang, full and 2K-maximum builds
make elab       # Yosys reads the whole design, no latch, loop, undriven or multiply driven net
make test       # unit, FFT, tracking and the short top-level tests, assertions on
make formal     # SymbiYosys proofs and Verilator runs of the same properties
make mutants    # the 30 deliberate one-line faults of dv/mutants/mutants.tsv
make coverage   # line and branch coverage of rtl/ over the CI tests
```

CI runs the tests once, with `BUILD=build/cov COVERAGE=1`, and then
`make cov-report` reads the coverage of that run. `make coverage` alone runs
the tests again for coverage.

CI has a budget of 150 CPU-minutes. Every recipe line runs under
`dv/cpu_shell.sh`, which appends its target and wall, user and system
seconds to `$(BUILD)/cpu.log`, and `.ci/run` ends with `dv/cpu_report.py`,
which sums the run by stage, lists the largest targets, prints the total
against the budget and fails the run above 200 CPU-minutes. To stay inside
it, CI runs every unit, FFT and tracking test and one short top-level case
per function and error path. The simulator builds take the Verilator runtime
from one copy per set of compiler flags (`dv/vl_runtime_cache.sh`, kept in
`$(BUILD)/vl_runtime`), and a unit bench compiles as a single file.

`make accept` runs everything else: the top-level tests that left CI (under
their own names, so the figures below still name them), the 100 timing
trials per guard on the acquisition assembly and on the full top, the SCO
sweep, the 8K and four-branch cases, the placement sweeps and 22 seeds of
the register unit test. It prints the same summary, honours
`dv/known_failures.txt` and fails on any other failure (`ACCEPT_JOBS` sets
the parallel runs, 3 by default). `make accept BUILD=build/acc COVERAGE=1`
followed by `make accept-cov-report ACCEPT_BUILD=build/acc` reports its
coverage on its own.

`make accept` and `make pnr` take longer than a working day, so they run
in parts, and each finished part is recorded in a committed table
(`make accept-record BUILD=build/acc` into `dv/results/accept.tsv`,
`make pnr-record` into `syn/results/pnr.tsv`). `make accept-summary` and
`make pnr-summary` read every row and fail on a test of `ACCEPT_TESTS` or a
unit of the piece table that has no row, failed, does not parse, or ran on
sources that differ from the checked-out tree. Known failures count as in
`make accept`. Both print the totals and the CPU time of each part. The
verification document and `syn/README.rst` give the sources of each row.

The timing-acquisition trials run on a smaller assembly of the full build
(`dv/top/erd_acq_path.sv`) that holds the resampler, synchronizer, registers
and SRAM power control of `erd_top` and stops each trial at the timing
decision. The trials run in `make accept` only, because every cold start of CI
acquires timing already. `make acq-agree` runs the first ten seeds of GI 1/32
and 1/16 on the assembly and on the full top and compares the two (see the
verification document).

`make synth` synthesizes the full build with the OpenROAD flow and reports
timing at the slow corner. `make pnr` lays out the 2K-maximum build in
pieces (see `syn/README.rst`), and `make gate` and `make gate-top` simulate
synthesized netlists in Icarus Verilog from an all-X start.
`make gate-top2k` runs the top-level testbench on the 2K-maximum netlist: the
`top_cold_2k` case in Verilator (`gate_cold_2k`) and the reset check from X in
Icarus (`gate_reset_2k`). It synthesizes the netlist first when it is missing,
which takes one to two hours, so neither CI nor `make accept` runs it.
`GATE_2K_NETLIST` points it at a netlist that exists already, for example a
copy in the build folder, which must be newer than the RTL files or make
starts the synthesis again. Before Verilator reads the netlist,
`dv/gate/gate_flatten.py` rewrites every combinational cell as an assign
taken from the library model, and Icarus compares each rewritten cell type
with that model over every input value. The Verilator build then took 42
minutes on a shared machine, and the simulator runs about 100 clocks per
CPU-second, so the 1.5 million clocks of the cold start take about four hours.
`make gate-lockstep` compares the `erd_out` netlist with its RTL on every
clock. The verification document describes these runs.
Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, Python 3 with
NumPy and SciPy, and GNU make must be on the path (`.ci/run` installs the two
Python packages, `make accept` does not). Tests listed in `dv/known_failures.txt` are
reported as known failures and do not fail the run.
`make test TESTS="name ..."` runs a subset.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `rtl/erd_top.f` lists the whole design |
| `dv/` | testbenches: `fft/` (FFT), `trk/` (tracking unit), `top/` (block), `multi/` (four branches and a combiner), `unit/` (units), `gen/` (NumPy generator and genie receiver), `tests/cases/` |
| `doc/` | `interface.rst` (ports and registers), `architecture.rst`, `verification.rst`, `design_review.rst` |
| `sw/erd_regs.h` | register header for firmware |
| `syn/` | elaboration check, synthesis and layout configuration, constraints, timing and summary scripts |
| `dv/gate/` | gate-level testbenches of the synthesized netlists |
| `formal/`, `cov/` | proofs, coverage scripts and exclusions |

## Measured results

The Run column says where each figure comes from. CI is the `.ci/run` of
this design on a clean clone before it landed. Accept is a part of
`make accept` (all 221 of its tests) that ran on the RTL and testbench of
this design (known issue 25). Its rows are in `dv/results/accept.tsv`. Design is a run of the named
target on this design outside those two. Earlier is a run on a design before
this one, either the release before or this release before its last changes
were joined, and its figure has not been measured again. This release
rebuilt the SCO loop, and a cold start now holds its output until the loop
has pulled in, so every earlier figure of a cold start (which symbol comes
out first, and the first symbols against the genie) is from the loop before.
Tests marked accept run in `make accept`. The targets are the customer's
requirements.

| Figure | Measured | Target | Run |
| --- | --- | --- | --- |
| Equalized MER, 2K, 25 dB AWGN, 16-QAM, 20-sample offset, CFO 2.45 carriers (`top_cold_2k`) | 23.65 dB, genie-synchronized reference 23.74 dB, worst symbol 0.33 dB below it, CFO_EST 2.450 carriers, 49 symbols out, the first at tracking symbol 9 | within 1 dB of the reference | CI |
| Equalized MER, 4K GI 1/8 and 8K GI 1/16, 25 dB (`big_cold_4k`, `big_cold_8k_ci` with 48 symbols, `big_cold_8k` accept) | 4K 23.71 dB against 23.75 dB over 11 symbols, 8K (48 symbols) 23.70 dB against 23.79 dB over 13 symbols, CSI 0.99 of the model (CI); 8K full case 23.60 dB against 23.66 dB, CSI correlation 0.9858 (earlier, before the SCO hold) | within 1 dB | CI, earlier |
| Equalized MER, 2K, 30 dB, 64-QAM, random backpressure (`top_backpressure`, accept) | 28.51 dB, reference 28.70 dB | within 1 dB | earlier |
| Cold start at ±200 ppm with the reset loop settings, every output symbol checked (`top_sco_start_2k_p200`, `_m200`, accept) | none unmatched, the first out is sent symbol 23, 4.2 symbol periods after tracking started, MER 23.57 and 23.58 dB against 23.71 and 23.73 dB, each of the first eight within 0.34 and 0.33 dB. SCO seed from the integer windows 7.3 and 16.0 ppm off, 1.6 and 0.7 ppm off when tracking starts | no unmatched symbol, within 1 dB | earlier |
| 8K GI 1/4 cold start at ±200 ppm, every output symbol checked (`acc_sco_start_8k_p200`, `_m200`, accept, known failures) | none unmatched, MER 23.50 and 23.44 dB against 23.62 and 23.59 dB, each of the first eight within 0.15 and 0.32 dB, CSI correlation with the model 0.987 and 0.975 at worst (earlier, before the SCO hold). On this design the 36-symbol case gives one output symbol (known issue 26) | no unmatched symbol, within 1 dB | earlier, accept |
| Cold start at ±200 ppm in the quasi-static 5.2 µs exponential channel, 2K GI 1/4, reset loop settings (`top_sco_start_static_2k_ci`, −200 ppm, 52 symbols; `top_sco_start_static_2k_p200`, `_m200`, accept) | CI case: none unmatched, the first out is sent symbol 32, 13.1 symbol periods after tracking started (tracking symbol 9), MER 15.70 dB against the genie's 10.60 dB, first eight within 0.25 dB, CSI correlation 0.9992 at worst, seed 40.9 ppm off and 1.57 ppm at tracking. The accept cases pass on this design | no unmatched symbol, within 1 dB | CI |
| Equalized MER at 25 dB with 200 ppm SCO and `TRK.SEED` = 0, F/M = 8/2 (`top_slip_200ppm_ci`, 76 symbols; `top_slip_200ppm_fast`, `_slow`, accept) | 6 slips under the drift, all while the output is held, none unmatched, the first out is sent symbol 59, 40.1 symbol periods after tracking started, 23.55 dB against 23.72 dB over 14 symbols, first eight within 0.31 dB (CI). The accept cases pass on this design | within 1 dB, no unmatched symbol, at least 2 slips | CI |
| Integer CFO −32 to +32 carriers (`top_int_offset_*`) and all four pilot phases (`top_sp_phase_*`, accept) | all acquired, MER within 0.46 dB of the reference. `top_int_offset_*` and `top_sp_phase_*` fail on this design (known issue 26) | acquired, MER within 1 dB | earlier |
| Timing acquisition, 4K, 10 dB, 16-QAM, 20-sample offset, 100 trials on the full top (`acc_acq_4k_guard0/1/2`, accept) | 94 % (GI 1/32), 97 % (GI 1/16), 97 % (GI 1/8), every failed trial one sample late | at least 90 % | earlier |
| The same trials on the acquisition assembly (`top_acq_4k_guard0/1/2`, accept) | 94 %, 97 % and 97 % | at least 90 % | earlier |
| Frequency tracking from 100 Hz at 10 dB (`top_track_2k`, `top_track_4k`, `top_track_8k`, accept) | 0.14 Hz after 100 symbols (2K), 1.34 Hz after 50 (4K) (accept), 0.27 Hz after 25 (8K, earlier) | 2 Hz or less | earlier |
| SCO residual at 25 dB with the reset gains over the specification's window (tracking symbols 206 to 935 at F/M = 63/2 in 2K GI 1/4, 306 to 1535 at 1/30), and the pull-in bound from tracking symbol 60 (`acc_sco_2k_jakes_p200`, `_m200`, `_m50`, `_p50`, `_p10`, `_m10`, `acc_sco_2k_static_m200`, `acc_sco_2k_awgn_p200`, accept) | 2K Jakes +200 ppm 0.498, −200 ppm 1.495, −50 ppm 0.661, +50 ppm 0.268, +10 ppm 0.398, −10 ppm 0.404 ppm RMS, pull-in at most 4.66 ppm, quasi-static −200 ppm 0.028 and AWGN +200 ppm 0.004 ppm RMS, the word unmoved (0.0000 ppm) through a loss of lock and a guard change in Jakes (`acc_sco_keep_*`), on this design. Jakes +200, +10 and −50 ppm and the quasi-static cases fail the per-symbol comparison with the genie (known issue 1) | 2 ppm RMS or less, 10 ppm pull-in bound | accept |
| Channel delay step of 48 samples while tracking, 2K GI 1/32, 25 dB (`top_delay_step_2k`) | 13 slips, `DELAY_EST` back to 0.00, `SCO_EST` at most 3.5 ppm, no `DRIFT` or `LOCK_LOST`, after the step 23.61 dB against the model's 23.76 dB over 34 symbols, none 3 dB below it | window follows, within 1 dB of the model | CI |
| Channel delay step of 4 samples, under the 6.76-sample hold limit, 2K GI 1/32, 25 dB, −100 ppm (`top_delay_step_small_2k`, `top_delay_step_small_late_2k`, accept) | `SCO_EST` within 0.09 ppm of the truth before the step and 0.08 ppm after it, 4 slips, no `DRIFT` or `LOCK_LOST`, after the step 23.64 dB against the model's 23.79 dB over 34 symbols. The six symbols whose estimates span the step are not judged (the block reads −0.53 dB on them, the model −10.59 dB). The late case fails as a known failure (known issue 26) | `SCO_EST` within 2 ppm of the truth, every symbol after the step correct | accept |
| Timing step of 80 samples, past half the guard (`top_drift_2k`) | `DRIFT` once, 6.15 symbol periods after the step, two failed verifications, `WARM_FAIL` 1, first symbol after it 37.87 symbol periods after the event, 23.69 dB against 23.69 dB over 17 symbols | recovered without firmware | CI |
| Integer search against a carrier map that the transmitter does not use, GI 1/32 (`top_int_fail_2k`, `top_int_fail_4k`; 8K `top_int_fail_8k`, accept) | `INT_FAIL` 4 times in 23.3 symbol periods in 2K and 4K, 3 boundaries apart, each 5,972 and 11,776 clocks after the boundary before it (17.7 and 17.4 % of the period), cold acquisition started in the clock of the fourth, no lock, nothing output; 2K recovered after the map commit, INT_EST exact, 23.68 dB against 23.59 dB over 6 symbols (CI). 8K 4 times in 23.3 periods, 3 boundaries apart (accept) | nothing output, retries as the interface document says, recovered after the right map | CI |
| Warm start, symbol periods from input resuming to the first data window (`top_sleep_ret_2k`, `top_dropout`; `top_sleep_off_2k`, 8K `acc_sleep_ret_8k`, `acc_dropout_8k`, accept) | 2.60 after sleep with retention, 2.16 after a dropout (CI); 2.60 with `PWR_OFF`, 8K 2.53 after sleep and 3.03 after a dropout (earlier). `acc_sleep_ret_8k` fails on this design (known issue 26) | 4 or less | CI, earlier |
| `CTRL.SLEEP` written as the burst ends and the input stops (`top_sleep_burst_end_2k`; with `PWR_OFF` 3 clocks later, `top_sleep_burst_end_off_2k`, accept) | asleep 10,822 clocks after the request, the three held symbols drained (the last window, sent 41, captured whole and output), none dropped, warm start 2.60, 23.53 dB against 23.45 dB (CI); with `PWR_OFF` the same figures (earlier) | asleep within 13,500 clocks, every window captured whole before the gap output | CI, earlier |
| Wake with drift beyond the guard (`top_wake_drift_2k`, accept) | two failed verifications, `WARM_FAIL`, cold start locked again, MER 23.36 dB against 23.61 dB | recovered without firmware | earlier |
| Sink that stops during a sleep with `PWR_OFF`: at the header of the last drained symbol (`top_sleep_stop_2k`), inside the symbol before it (`top_sleep_stop_mid_2k`, accept), and with the wake while the group is held (`top_sleep_stop_wake_2k`, accept) | header stop: none dropped, asleep 200,982 clocks after the request with `OUT_HELD` set and group 4 on, the held symbol (sent 40) out whole with 1,706 beats once the sink took again, then group 4 off, warm start 2.60, 23.51 dB against 23.43 dB; inside stop: stopped after 700 carriers of sent 37, the next drained symbol dropped and counted at its drain timeout, asleep after 329,422 clocks with `OUT_HELD`, sent 38 out whole with its 1,005 remaining beats, warm start 3.00, 28.43 dB against 28.55 dB; wake while held: the held symbol out whole, warm start 2.60 | every presented symbol whole, only unpresented symbols dropped, counted and flagged | CI, accept |
| 8K drain at sleep with a sink taking one beat per 8 clocks, with `PWR_OFF` (`top_drain_slow_8k`) and with retention (`acc_drain_slow_ret_8k`), accept | both: 4 symbols drained, none dropped, group 4 asked to sleep once, with every drained symbol out whole and no beat after, asleep 367,382 clocks after the request | no drop, every drained symbol out before group 4 sleeps | earlier |
| `CTRL.SLEEP` at every clock of a 2K GI 1/32 period in a small build of the sequencer (`make formal`, `erd_acq_sleep`), and at 12 clocks around a boundary and its window start on the full design (`top_sleep_race_2k`, accept) | proved unbounded: a held sleep is asleep within 78 clocks and no window opens asleep; 12 sleeps at 12 distinct offsets, 2 at or before the boundary, 9 inside the interval to the window start, 1 after it, each asleep and tracking again (accept) | every sleep completes, no window opened asleep | CI, earlier |
| Blind detection, 2K build, four guards (`top_blind_2k_g0` to `g3`), all twelve pairs on the full build (`acc_blind_*`), accept | all detected, MER within 0.18 dB (2K build) and 0.22 dB (the four 2K pairs on the full build) of the reference (accept); the 4K and 8K pairs within 0.23 dB (earlier). Eleven of the twelve `acc_blind_m*` cases fail on this design (known issue 26) | detected | earlier |
| Transmitter mode change in automatic mode: 2K guard 1/32 to 1/8 (`top_auto_guard_early_2k`; `top_auto_guard_2k`, accept), 2K to 8K and 8K guard 1/4 to 1/32 (`acc_auto_mode_2k8k`, `acc_auto_guard_8k`, accept) | `MODE_CHANGE` 1 with its status bit, `LOCK_LOST` 1, 16 symbols in the new guard at 23.50 dB against 23.62 dB (CI); `top_auto_guard_2k` and `acc_auto_mode_2k8k` pass on this design (accept), and `acc_auto_guard_8k` fails (known issue 26) | recovered without firmware, counted | CI |
| Bandwidth change 8, 7, 6 MHz under traffic with restart commits (`top_bandwidth_2k`, accept) | each epoch locks, held symbols drain under the old epoch, MER 23.39, 23.98 and 24.68 dB at 8, 7 and 6 MHz against the model's 23.19, 23.76 and 24.84 dB. `top_bandwidth_2k` fails on this design (known issue 26) | every symbol correct under its epoch | earlier |
| Restart commit of the carrier map, the boost and the pilot pattern mid-stream (`top_restart_map_2k`, `top_restart_boost_2k`, `top_restart_pilot_2k`, accept) | held symbols drained under the old bank, MAP write refused during the drain, relock, MER before the commit 23.33 dB (map) and 23.35 dB (boost) against 23.07 dB, 23.34 dB (pilot pattern) against 23.11 dB, and after it 23.57 to 23.88 dB against 23.64 to 23.98 dB. The three fail on this design (known issue 26) | every symbol correct under its epoch | earlier |
| Commit with its access phase in the boundary clock, one clock before and one after (`top_commit_boundary_2k`) | taken at that boundary with the access phase in the boundary clock or one before, and at the next one with the phase one clock after, 28.59 dB against 28.69 dB | as the commit rules say | CI |
| Restart commit in the boundary clock three data symbols after a relock (`top_commit_race_boundary_2k`, accept), 8 placements (`acc_commit_race_2k`, accept) | nothing of the old epoch output, the next header with `GAP`; the 8 placements pass on this design | every symbol correct under its epoch | accept |
| Park in the boundary clock (`top_park_race_boundary_2k`), 8 placements around a boundary (`acc_park_race_2k`, accept) | one retune request, slot valid, restored (CI); all 8 placements pass (accept) | one retune request per park | CI |
| Restore one clock before a window start of the scanned channel (`top_restore_race_start_2k`, accept), cold restart and cold sleep in the clock of a window sample (`top_restart_race_sample_2k`, accept, and `top_sleep_race_sample_2k`) | no window sample leaves without timing; the restart and the sleep each landed on their first try with one sample held back, and tracked again with 4 symbols at 28.48 and 28.70 dB against 28.33 and 28.55 dB | every restore and stop completes, no sample without timing | CI, accept |
| Park whose input stops at the write or between its two boundaries (`top_scan_park_stop_2k`; `top_scan_park_stop_late_2k` and 8K `acc_scan_park_stop_8k`, accept), `CTRL.ENABLE` cleared in a park's boundary wait and in its drain (`top_scan_park_disable_2k`, accept), sleep during the tuner wait of a park with a tuner that never answers (`top_scan_sleep_2k`) | window being captured abandoned, the held symbols drained, the last whole window (sent 40 and 41) output, retune request 10,803 and 10,800 clocks after the stop; disable: `SCAN.BUSY` fell 2 clocks after the write, no retune request, first symbol 36.5 symbol periods after the enable, 23.74 and 23.70 dB against 23.59 and 23.60 dB; sleep: 4 symbols drained, asleep 79 clocks after the retune request, `RETUNE_TIMEOUT` 1 (CI). The 8K case failed on the model's pilot history in the accept part, which the last testbench change fixes, and has not run again | every window captured whole before the stop output, no hang | CI, accept |
| `CTRL.SLEEP` written in a guard 200 input samples before the planned window opens, as the input stops, 2K GI 1/4 (`top_sleep_guard_stop_2k`), and `SCAN.PARK` placed the same way (`top_scan_park_guard_2k`), both accept | sleep: asleep 11,522 clocks after the request, 4 symbols drained (the last whole window, sent 49, output), no `DROPOUT`, warm start 3.04, 23.56 dB against 23.68 dB; park: the last whole window (sent 41) output, retune request 15,607 clocks after the stop | every window captured whole before the stop output, request within the interface's 17,800 clocks | accept |
| Input stopping during a sleep drain behind a sink taking one beat in 16 clocks, 2K GI 1/32 (`top_sleep_slow_drain_2k`; 8K GI 1/4 with one beat in 24, `acc_sleep_slow_drain_8k`; both accept) | 5 symbols drained, no `WARM_FAIL`, warm start 2.57 symbol periods, 23.60 dB against 23.65 dB; 8K 5 drained, warm start 3.67, 23.53 dB against 23.62 dB | warm start within 4 symbol periods | accept |
| `CTRL.SLEEP` written during the warm verify after a dropout, 2K GI 1/8 (`top_sleep_verify_2k`, accept) | no assertion, warm start 2.66, CFO_EST 0.400 carriers (true 0.400), 23.60 dB against 23.63 dB | correct frequency after the wake | accept |
| Restore two periods after the scanned channel locks, while its output is held (`top_scan_restore_held_2k`), and with a batch-driven word at F/M 1/2 (`top_scan_restore_batch_2k`), both accept | first restored window 3.93 symbol periods after input resumed in both, `GAP`, 23.48 and 23.59 dB against 23.54 and 23.68 dB | within 4 symbol periods | accept |
| Channel delay step of 4 samples at data symbols 3 and 5 of two warm starts after dropouts, 2K GI 1/32, 25 dB (`top_warm_step_2k`), 3 samples at data symbol 5 with the SCO word still in the pull-in gear and a sleep five symbols later (`top_warm_step_sco_2k`, accept), 4 samples at data symbol 5 after a wake (`acc_wake_step_2k`, accept) and a control at data symbol 12 (`top_warm_step_late_2k`, accept) | CFO word unmoved across the step symbol and the next one in every case (bound 4,000), `SCO_EST` within 0.30 ppm of the truth through the steps (0.22 ppm in the pull-in case), every judged symbol after the held ones within 0.40 dB of the genie, lowest 23.01 dB (CI and accept) | loops unmoved, every symbol after the held ones within 1 dB of the genie | CI, accept |
| Channel delay step of 4 samples at a start after stretches that must not teach the delay test's mean change: data symbol 3 of the cold start after four periods of noise and a loss of lock, with the batch-driven word kept, 2K GI 1/8 (`top_noise_step_2k`; −4 samples, `top_noise_step_minus_2k`; both accept), data symbol 3 of a warm start after four periods of noise that the lock tests ride out (`top_step_warm_noise_2k`; one period, `acc_step_warm_noise_short_2k`; both accept), the first data symbol after a hold (`top_step_hold_end_2k`; in steady tracking, `acc_step_hold_end_tracking_2k`, accept), data symbol 3 after a restore that follows four steps (`acc_step_restore_2k`, accept) and data symbol 5 of a third wake after steps of 6 to 14 samples (`acc_steps_wake_step_2k`, accept) | CFO word unmoved across every step (bound 4,000), `SCO_EST` within 0.61 ppm of the truth, every judged symbol after the held ones within 0.40 dB of the genie; after the noise the 16 symbols after the step 23.56 dB against the genie's 23.71 dB (accept) | loops unmoved, every symbol after the held ones within 1 dB of the genie | CI, accept |
| Park of a 2K cold start at 170 ppm with `TRK.SEED` = 0 while its output is held and `SCO_EST` sits at the 100 ppm clamp, restore after a second channel (`top_scan_restore_pull_2k`; the full build, four draws from 145 to 199 ppm either way and a control parked after its release, accept) | no restored symbol before the channel's own pull-in release, the first restored header 34.22 symbol periods after input resumed after three pull-in updates, first symbol 23.31 dB against 23.60 dB with `GAP` (CI); all five accept cases and the control pass, the control's first window 3.75 periods after the tuner came back | output held until the restored channel's release, every symbol correct | CI, accept |
| Sleep behind a sink stopped until the output buffer is full, the input stopping 0.9 to 2.0 symbol periods after the write and the sink taking again 0.65 to 1.55 periods after the stop, every guard, with and without `PWR_OFF` (`top_sleep_sink_gap_2k` and 16 placements on both builds, accept) | asleep 1.89 periods after the input stopped, `DROPOUT` 0, no `WARM_FAIL`, warm start 2.54 periods with `GAP`, 23.57 dB against 23.63 dB over 19 symbols; all 16 accept placements pass | asleep, no `DROPOUT`, the wake ends in data | accept |
| Restore of a channel at +3.278 carriers after one at −3.3 carriers, 2K GI 1/32, each of the first 8 restored symbols against the genie (`top_scan_restore_mer_2k`, accept) | first restored window 3.65 periods after input resumed, 23.55 dB against 23.62 dB over 18 symbols, none more than 1 dB below | within 1 dB from the first symbol | accept |
| Noise alone for 4 symbol periods after lock, 2K GI 1/8, −3.153 carriers, −42.6 ppm, `N_LOSS` 2 (`top_lock_lost_noise_2k`; 3.5 and 6 periods, `_short_2k`, `_long_2k`, accept), and a transmitter appearing 7 periods after the enable, 2K GI 1/4 (`top_signal_late_2k`; 5 periods, `top_signal_late_5_2k`, accept) | loss of lock: `LOCK_LOST` 1, first symbol 35.2 periods after the signal returned, `DELAY_EST` −1.5 samples, 32 symbols judged one by one, none more than 1 dB below the genie, 22.89 dB against 23.67 dB; late signal: first symbol 35.2 periods after it appeared, 8 matched, `DELAY_EST` 0.1 samples (CI); the accept draws the same, first symbol 35.2 to 35.7 periods after the signal, none more than 1 dB below | every symbol matched and within 1 dB, output within 84 periods | CI, accept |
| 8K GI 1/32 cold start at −180, −125 and +170 ppm with `L_FINE` 1 (`acc_sco_start_8k_g0_m180`, `_m125`, `_p170`, accept) | no `LOCK_LOST`, none unmatched, 34 symbols out, the first 13.2 symbol periods after tracking started, MER 23.56, 23.51 and 23.49 dB against 23.72 dB, each of the first eight within 0.20, 0.46 and 0.82 dB | no unmatched symbol, within 1 dB, no `LOCK_LOST` | accept |
| Equalized MER at GI 1/4, 25 dB AWGN, reset registers, 2K (`top_mer_2k_g4`) and 8K (`acc_mer_8k_g4`, accept) | 2K 24.01 dB against 24.09 dB over 15 symbols, worst symbol 0.23 dB below (CI); 8K 23.99 dB against 24.07 dB over 9 symbols (accept) | within 1 dB | CI, accept |
| Blind detection with `CPC.L_DET` 1, 2K GI 1/8 (`top_blind_ldet1_2k`; `L_DET` 2 and the full build, `top_blind_ldet2_2k`, `acc_blind_ldet1`, `acc_blind_ldet2`, accept) | first detected pair GI 1/8, `DETECT` 0x28, 23.70 dB against 23.78 dB (CI); `L_DET` 2 and both on the full build the same pair first, within 0.09 dB (accept) | the transmitted pair | CI, accept |
| Retention sleep and wake behind a power controller that takes each request bit on its own (`top_sleep_sync_2k`) | every group sampled 4 values, each the old or the new request, warm start 2.60, 23.49 dB against 23.50 dB | no value the block did not request | CI |
| Reset of one clock in mid-traffic with every group on (`top_reset_pulse`, accept), register values right after reset under six draws of the initial state (`top_reset_values_seed1` to `4`, `top_reset_values_full_seed1`, `2`) | no assertion, relock at 28.52 dB against 28.76 dB; every register at its reset value, `DETECT` 0 | as the reset rules say | CI, accept |
| Front-end DC offset of 5 % of full scale (`top_dc_offset`, accept) | every symbol within 1 dB of the reference from input sample 97,192, MER 23.59 dB against 23.70 dB from sample 163,840 | settles | earlier |
| Four branches, Rayleigh channels with the 5.2 µs profile, maximum-ratio combining (`multi_mrc_2k`, accept) | combined 27.36 dB, combined reference 27.97 dB, best branch 14.34 dB. `multi_mrc_2k` fails on this design (known issue 15) | at least 6 dB over the best branch, within 1 dB of the combined reference | earlier |
| Background scan on one branch (`top_scan_2k`, `top_scan_timeout_2k`, `top_scan_refuse_2k`; `top_scan_late_ack_2k`, `top_scan_auto_2k`, `top_scan_park_early_2k`, accept) | 4 held symbols out before the retune request, scanned channel CFO_EST −3.300 carriers (true −3.300), TIMING_EST 0.02 samples off, SCO_EST −11.87 ppm (true −12.00), first restored symbol 3.84 symbol periods after input resumed with `GAP`, live 23.45 dB against 23.44 dB, every refusal and the timeout as specified (CI); the three accept cases pass | restored service only, correct estimates | CI |
| Four branches, one parks, scans a second channel and restores (`multi_scan_2k`, accept) | branches 0, 2 and 3 bit-identical to a run without the scan (92,124 beats each), scanned channel locked after 25.3 symbol periods with CFO_EST −4.3007 carriers (true −4.3) and TIMING_EST exact, restored window 3.46 periods after the tuner came back with `GAP`, combined 28.26 dB against the model's 28.65 dB | other branches unaffected, within 1 dB of the model | earlier |
| The same with 76 symbols (`multi_scan_short_2k`, accept) | branches 0, 2 and 3 bit-identical to a run without the scan (85,300 beats each), scanned channel locked 25.30 symbol periods after the tuner moved with CFO_EST −4.3001 carriers (true −4.3) and TIMING_EST exact, `ACQ_STATE` 1 to 8 while parked, restored window 3.46 periods after the tuner came back with `GAP`, combined 28.21 dB against the model's 28.61 dB, the other three during the scan 26.68 dB against 26.94 dB | other branches unaffected, within 1 dB of the model | earlier |
| FFT SQNR against NumPy, 16-QAM OFDM, worst of 20 windows (`fft_sqnr_2k/4k/8k`) | 69.5, 68.8, 68.7 dB | 60 dB or better | CI |
| FFT SQNR, bin-centred tone and impulse (`fft_sqnr_tone_*`) | 72.4, 71.4, 74.2 dB | 60 dB or better | CI |
| FFT SQNR, tone between bins, worst of 6 windows (`fft_sqnr_offtone_*`) | 61.1, 60.1 dB; 8K fails at its first window with 56.3 dB (55.8 dB worst of 6, earlier), where no 16-bit output can exceed 64.7, 61.8 and 58.5 dB (`dv/fft/offtone_bound.py`) | 60 dB or better (8K missed) | CI |
| FFT clocks from last sample to result, 2K/4K/8K (`fft_stream_*`) | 3,155, 6,227, 14,432 | within one symbol | CI |
| Resampler outputs over one 8K symbol at ±200 ppm (`rsmp_count_plus/minus`) | 10,240, ideal 10,240.05 and 10,239.95 | within one sample | CI |
| Derotator (`rsmp_derot`) | spurious-free range 109.8 dB, worst error 1.01 LSB | 32-bit phase, 16-bit sine and cosine | CI |
| Noise-only symbol pairs passing the default lock test, 20,000 per mode (`plt_margins`) | none in 2K, 4K or 8K | at most 1 in 1,000 | CI |
| Fine timing at +200 ppm in 8K GI 1/4 and −200 ppm in 8K GI 1/32 (`cpc_8k_g4_p200`, `cpc_8k_g32_m200`) | 1 and 0 samples from the true boundary | within the unit test's bounds of 6.1 and 5.4 samples | CI |
| Fine timing in 8K GI 1/32 at −180, −125 and +170 ppm with one fine period (`cpc_8k_g32_m180_l1`, `cpc_8k_g32_m125_l1`, `cpc_8k_g32_p170_l1`) | 1, 2 and 1 samples from the true boundary | within 2.8, 2.5 and 2.7 samples | CI |
| Fine timing after 7 and 3 periods of noise alone, 2K GI 1/4 and 1/8, and across a dropout of 1.5 periods during the fine passes, 2K GI 1/8 (`cpc_2k_g4_noise7`, `cpc_2k_g8_noise3`, `cpc_2k_g8_drop`) | 0, 0 and 1 samples from the true boundary | within 2 samples | CI |
| Scattered-pilot patterns 4/1, 8/2, 16/4, 2K cold start (`top_pilot_dense_2k`, `top_pilot_8_2_2k`, `top_pilot_16_4_2k`), 8K 4/1 (`acc_pilot_dense_8k`), accept | 23.71 against 23.89, 23.51 against 23.66, 23.82 against 23.95 dB (accept), 8K 23.76 against 23.83 dB (earlier). `top_pilot_8_2_2k` and `top_pilot_16_4_2k` fail on this design (known issue 26). `acc_pilot_dense_8k` fails on this design as well | within 1 dB | earlier |
| Slips at 200 ppm with pilot spacings 8 and 16 and `TRK.SEED` = 0 (`top_slip_pilot_8_2_2k` at −200 ppm, `top_slip_pilot_16_4_2k` at +200 ppm, accept) | 16/4 23.54 dB against 23.66 dB, 8/2 23.69 dB against 23.82 dB, 3 slips each, 1 of them with output on both sides, none unmatched, each of the first eight within 0.29 and 0.16 dB of the genie | within 1 dB, slips with output on both sides | earlier |
| `DELAY_EST` against the true delay of a single path, every guard, 2K, 4K and 8K, every pilot shift (`che_unit_2k`, `che_unit_8k`, `che_unit_*_shift*`) | at worst 0.4/256 (2K) and 0.7/256 (8K) sample with the default pattern (shift 3), and 0.6/256 (2K) and 0.7/256 (8K) with shifts 1, 2 and 4 | the specification's origin at the end of the guard | CI |
| CSI per carrier against the model, quasi-static multipath (`acc_sco_2k_static_m200`, accept) | lowest symbol 0.9980 over 924 symbols, at most 0.9787 against the model shifted by 1 to 3 carriers | correlation 0.95, best at no carrier shift | earlier |
| SCO loop model, 8 channel draws per case, 25 dB, ±10, ±50 and ±200 ppm, 2K and 8K Jakes and 2K quasi-static at 63/2, 2K AWGN at 1/30 (`python3 dv/gen/sco_loop_model.py`) | window RMS at most 1.56 ppm on every draw, pull-in at most 6.50 ppm from tracking symbol 60; per batch in 2K Jakes 1.0 to 1.3 ppm RMS, against 34 to 59 for the SCO paper's section IV estimator and 18 to 23 for the mean of the fits | 2 ppm RMS, 10 ppm pull-in | design |
| SCO loop of `erd_trk` on the model's pilots in a closed loop, two draws (`trk_sco_closed`), and the release, gears, clamp and kept word on clean pilots (`trk_track`) | every batch estimate and word step within the bench's tolerance, pull-in at most 2.05 ppm from symbol 60; estimates within 0.0101 ppm, release at tracking symbol 9, 27 or 36 as the rule gives, once per start | as the specification | CI |
| Lock correlation of repeated pilots against their energy, full scale in 2K, 4K and 8K, energies within 1/256 of 2^32, pilots of 1 to 300 LSB, exponent differences of 1 to 20 (`plt_cpe_bound`) | 33 pairs, energy exact, correlation at most 0.253 of the derived margin above Cauchy–Schwarz | within the datapath's derived rounding | CI |
| Line and branch coverage of `rtl/` over the passing CI tests (`make cov-report`) | 96.9 % of lines and 97.2 % of branches, every cover bin hit or excluded with a reason | 90 % | CI |
| Formal proofs (`make formal`) | 17 of 17 pass: commit atomicity (k-induction, depth 4), power handshake with the held output group, one purge per sleep after the sink wait and the sleep complete with the group held (k-induction, depth 12), output stream with a free purge (k-induction, depth 6), context restore, stop and tuner handshake with the dropout, FFT-idle, stop and parked inputs free (pdr), sleep at any clock in a small build of the sequencer (pdr) and whole-symbol output order with a free flush and a free purge in a small build (k-induction, depth 1) unbounded, output admission at the real sizes bounded at 16 clocks, two covers, and the eight Verilator runs of the same properties | all pass | CI |
| Mutants (`make mutants`) | 28 of 30 killed, 2 waived as equivalent (m25, proved again by `dv/mutants/eqy_m25.sh` on this release's `erd_out` before the changes were joined, and m29) | every survivor explained | CI |
| Synthesis, full build, slow corner before placement (`make synth`) | 705,028 cells, 265 macros, worst setup slack +841 ps at 3.125 ns, no failing endpoint, reset paths +1,514 ps, on the RTL of this design (see `syn/README.rst`) | no negative slack | design |
| Full-build netlist of `make synth` from an all-X start in Icarus (`make gate-top`) | every one of the 15 control output bits known at 212 of 212 clocks from the first reset clock, register access and power-up pass, on the netlist of this design | every control output known after reset | design |
| 2K-maximum netlist from the flow's synthesis of `erd_top` at `NMAX` = 2048, from an all-X start in Icarus (`gate_reset_2k`, part of `make gate-top2k`) | every one of the 15 control output bits known at 212 of 212 clocks from the first reset clock, on the netlist of this design | every control output known after reset | design |
| The `top_cold_2k` case on the 2K-maximum netlist in Verilator (`gate_cold_2k`, part of `make gate-top2k`) | fails at its cycle watchdog of 2.5 million clocks (10,271 CPU-seconds), which was set before the cold start held its output for the SCO pull-in, where the RTL case allows 5.5 million. Up to the watchdog the netlist output 38 symbols, sent 32 to 69, in the same clocks and with the same MER as the RTL run of `top_cold_2k` (23.39 to 23.91 dB, at most 0.33 dB below the genie), on the netlist of this design | the RTL case's checks | design |
| Place and route of the 2K-maximum build in pieces, 3.125 ns, WC and BC (`make pnr`, rows in `syn/results/pnr.tsv`) | 12 of 53 layouts current on this design, each passing with no DRC violation and no unrouted net, among them `erd_che_fir_own` (36,353 cells, +704.4 ps setup at WC, +33.5 ps hold at BC), `erd_eqz` (37,343, +1,259.9, +22.4), `erd_trk_sco_own` (30,377, +365.4, +24.7) and `erd_acq_own` (4,663, +1,179.6, +21.3). `erd_cpc_lowpass` failed with −1.6 ps hold at BC, and its row is not current since its hold margin was added | every piece routed, no DRC violation, no negative slack | design |
| `.ci/run`, clean clone, empty HOME, on this 8-core machine | 22.9 minutes on 8 cores shared with a gate-level run and an acceptance part, 142.5 CPU-minutes: 184 tests passed, 1 known failure, 17 of 17 formal checks, 28 mutants killed and 2 waived, coverage 96.9 % of lines and 97.2 % of branches, on commit 7bd1c77. No run was pinned to two cores | 150 CPU-minutes, half an hour, under 90 minutes on 2 cores | CI |

The MER reference is a floating-point receiver with the true timing, CFO
and SCO that estimates the channel from the pilots as the block does. The SCO
residual is the RMS of `SCO_EST` against the true ratio, read once per symbol
from the fit-driven loop through the first batch update (symbols 100 to 260
of tracking at F/M = 1/30, 60 to 160 at 63/2).

## Known issues

Tests that fail stay in the suite and are listed in `dv/known_failures.txt`.

1. The SCO loop was rebuilt in this release on per-position sums of the
   four-apart pilot products, with a clamped pull-in, a first and a steady
   gear and a kept word (see the interface and architecture documents). In
   the floating-point model it meets 2 ppm RMS on every draw of the sweep
   (worst 1.56 ppm, 2K Jakes). At the top level the 2K Jakes sweep read
   0.498 ppm RMS (+200 ppm), 1.495 (−200), 0.661 (−50), 0.268 (+50), 0.398
   (+10) and 0.404 (−10) over the window on this design, with the pull-in
   bound held (at most 4.66 ppm), and the word stayed unmoved through a loss
   of lock in a fade (`acc_sco_keep_lock_lost_2k`). A second check compares
   every output symbol with the genie, within 3 dB in Jakes.
   `acc_sco_2k_jakes_m200`, `_p50` and `_m10` pass it. In
   `acc_sco_2k_jakes_p200` and `top_sco_2k_jakes_p200` 2 of 924 symbols
   fall below it (the first sent symbol 561 at 11.45 dB against 14.83 dB,
   worst 3.53 dB), 2 in `_p10` (worst 4.05 dB), 4 in `_m50` (worst 3.69 dB)
   and 10 in `acc_sco_keep_lock_lost_2k`, although over the whole run the
   block's MER is 1.7 to 4.9 dB above the genie's. The genie's own pilot
   estimate is erratic from symbol to symbol in these channels, and whether
   the block loses on those symbols for a reason of its own (its window
   follows the channel's wandering delay with 150 to 170 slips over the
   window in Jakes) has not been traced. These cases are known failures.
   In the quasi-static channel the residual is 0.018 to 0.190 ppm RMS, but
   8 to 59 of the 924 symbols of each case (`acc_sco_2k_static_*`,
   `top_sco_2k_static_m200`) fall more than 1 dB below the genie, and
   `acc_sco_keep_guard_2k` has 5 symbols more than 3 dB below it across its
   guard change (known failures). The AWGN cases pass at 0.003 to 0.012 ppm
   RMS. The
   closed-loop `trk_sco_closed_*` runs outside CI stay in the known-failure
   list, because they have not run either. The SCO residual is judged only
   from tracking symbol 206 (63/2) or 306 (1/30), which takes 17 to 25
   minutes of simulation per 2K case and about an hour in 8K.
2. Against the model's floating-point batch estimates the RTL's Jakes
   batches differed by 0.41 ppm RMS in pull-in and 0.10 ppm RMS in gear 1
   (worst 3.0 ppm) in the closed-loop bench of the design before its last
   alignment change (`make trkv-sco-closed`), beyond that bench's tolerance
   of 0.1 ppm plus 1 %. AWGN batches matched. The cause has not been found,
   and the five `trk_sco_closed_*` cases have not run on this design.
   `trk_sco_closed` (CI, two draws) passes with a pull-in of 2.05 ppm.
3. A cold start with no batch-driven SCO word holds its output until the
   first pull-in update that reads within 1/8 sample of drift over four
   symbols, or the fourth (tracking symbol 9 with a good seed, at most 36).
   The first output symbols can carry a larger SCO error than later ones.
   In the model the word was at most 10.25 ppm off from the release on
   (2K Jakes, started 65 ppm off) and the 10 ppm bound holds only from
   tracking symbol 60. `top_sco_jakes_ci` (CI) judges every symbol of a
   Jakes cold start at −200 ppm against 3 dB of the genie and passes, with
   the first batch update 125.3 periods after tracking started. A warm
   start, a dropout or a wake during that hold keeps it, and a park saves it
   in the slot for the restore.
4. With the seed off at 200 ppm the loop pulls in before the first output
   symbol, so every slip under that drift comes while the output is held.
   The slip tests (`top_slip_200ppm_ci`, `top_slip_200ppm_slow`, `_fast`,
   `top_slip_pilot_*`) now count at least two slips under the drift and
   judge every output symbol, and no longer look for output on both sides
   of a slip. A slip with output on both sides is covered by
   `top_delay_step_2k` (13 slips while the output flows, CI).
5. A batch that holds a marked delay step, or one of the three symbols
   after it, is discarded, and a step under 4·(N + Ng)·250·10⁻⁶ samples is
   not marked and enters one batch. A step close to a multiple of N/12
   (DC-R11) aliases in both the pair products and the channel delay
   measurement. `top_delay_step_alias_2k` (accept, known failure)
   puts the 171-sample step at tracking symbol 7, which is now
   inside the SCO pull-in and before the first output symbol. `SCO_EST` was
   up to 25.69 ppm off after it and the 87 symbols after the step read
   22.81 dB against the model's 23.64 dB. The case has not been moved to the
   steady gear. The six symbols whose channel estimates span a delay step are
   not judged, because any step spoils them in the model as well. Where the
   fits have no reference (the first data symbols of every start and the end
   of a hold) the step is marked by the measured channel delay instead, and
   the warm-start tests `top_warm_step_2k` (CI), `top_warm_step_sco_2k` and
   `acc_wake_step_2k` (accept) show a 3- and a 4-sample step there held,
   as do the tests of a step after noise, at a hold end and after earlier
   steps (`top_noise_step_2k`, `top_step_warm_noise_2k`,
   `top_step_hold_end_2k` and their accept cases).
6. Time-sliced bursts shorter than F + 4·M + 2 data symbols (73 at 63/2)
   never finish an SCO batch, so the word is kept but not refined in them.
7. The testbench forms the expected CSI from the carriers as the receiver
   takes them, and from the pilots the block holds, so a drained symbol
   after a commit, a sleep or a park is estimated from the pilots up to
   the last captured symbol. The race sequences and `top_commit_sweep`
   still give the model pilots that the block never held, and the sleep and
   park limit is set from the request time, which can hold one symbol too
   many when a request lands just before a boundary. The per-carrier check
   judges only symbols whose model CSI spreads by 8 units or more, so in 2K
   AWGN it judges none. The four-branch model (`dv/multi/gen_multi.py`)
   still weights its combiner by the genie's own estimate.
8. In 2K GI 1/32 the low-pass coarse test (|γ| > ½·ρ·Φ) is passed by about
   two periods in five of noise alone, because the third-band products
   change slowly across a 64-sample window. With the default
   `L_FINE` of 4 the fine test still rejects every such window (0 of 49 in
   the model), but with `L_FINE` 1 about one in five passes, so a cold start
   on noise can still report a timing there and rely on the integer search
   to fail.
9. After `DRIFT` the warm verify searches ±Ng/2 around the predicted
   boundary, where the peak no longer is, so both verifications fail and
   the branch recovers by a cold start. The `INT_FAIL` spacing of 3
   boundaries holds in every mode and is checked in 2K and 4K (CI) and 8K
   (accept) at GI 1/32 and the fastest input, and only the 2K case runs the
   recovery after the map commit.
10. A sink that stops in sleep with a symbol on the stream keeps the output
    group on until it has taken that symbol, and one that never takes
    again keeps it on for good (`STATUS.OUT_HELD`). The purge is proved
    with free inputs in the small build of `erd_out`, and at the real sizes
    only for stream stability. No top-level case purges several symbols in
    the full build. Reset and a change of `PWR_OFF` while the group is held
    are exercised only in the proofs and their Verilator runs, and
    `CTRL.ENABLE` cleared while held only in `out_unit`.
11. The delay test that marks steps where the fits have no reference
    compares the delay of each symbol with that of the one before, beyond
    the step window and four times the mean change. In a fading channel
    the measured delay moves by several samples between symbols (3.2
    samples RMS in the 2K GI 1/4 Jakes case), so the limit there rises to
    about 10 samples and a smaller step in the first symbols of a start can
    still reach a loop. After reset the limit starts at 16 samples and falls
    to the window in about 15 tracked symbols of a clean channel, so a
    4-sample step in the first symbols of the first cold start after reset
    is not marked. A cold start holds its output for the SCO pull-in unless
    its word is batch-driven, which needs a start before it. The mean
    change is taught only by pairs whose lock tests passed and takes a
    change at four times the mean at most, so it grows by at most 3/8 per
    symbol. Where a single path turns into Jakes fading, the delay jumps by
    about 45 samples and the test then marks ordinary fading changes until
    the mean has caught up. The CFO loop was held for 7 and 18 symbols
    after the change in `acc_delay_flat_onset_2k` and
    `acc_delay_flat_onset_late_gap_2k`, against 4 under the rule of the
    release before, whose MER and `SCO_EST` were within 0.02 dB and
    0.01 ppm of these runs. A 4-sample step at the second data symbol after
    a wake makes the branch verify again with no event counted, so five
    sent symbols never leave the block and the first data symbol comes 7.10
    symbol periods after the input resumed, against 2.10 without the step
    (a run by hand on this design of `acc_wake_step_2k` with its step three
    symbols earlier). No test of the suite covers it, because the warm-step
    sequence fails any case whose step lands off its data symbol.
12. A `MAP` read whose access phase began in reset waits one clock. The
    interface document says so, and the design was not changed.
13. A park whose input stops at the write or between its two boundaries
    drains its held symbols as a sleep does, and a disable ends a park that
    has not asked the tuner. Both are tested in 2K (and the stop in 8K,
    accept), each at one placement. A disable during the tuner wait, a
    restart commit during a park (ignored until the acknowledge, by
    reading) and a disable during the FFT wait are covered only by the
    context proof of the scan unit or not at all. A park of a start whose
    output is still held by the SCO loop keeps that hold in the slot, and
    the restored channel is output only from its own pull-in release
    (`top_scan_restore_pull_2k`, CI, and five accept cases). A warm start or
    a wake during a hold is not run at the top level.
14. A cold restart and a cold sleep in the clock of a window sample are
    placed once each in CI. A restart commit cannot land there. The cold
    sleep that falls back from tracking before the rate is measured is not
    placed.
15. No four-branch case runs in CI, because the four-branch simulator takes
    about 20 CPU-minutes to build. `multi_scan_short_2k` and `multi_scan_2k`
    pass on this design. `multi_mrc_2k` (accept, known failure) outputs 5
    symbols on branch 0 where it needs 10, because its case was written
    before the cold start held its output (item 26).
16. The FFT misses 60 dB SQNR on a full-scale tone between two bins in 8K
    (55.8 dB, `fft_sqnr_offtone_8k`, known failure). Rounding the exact
    spectrum of those windows once to 16-bit mantissas with the best common
    exponent gives 58.5 dB, so no 16-bit output can pass this case.
17. The whole-symbol order proof of `erd_out` holds in a small build. At
    the real carrier counts order is checked in simulation, with the
    assertion `a_out_upstream_bound` of `erd_top` in every top-level test.
    The scan unit's request, drop and timeout assertions are proved in the
    context proof, and its other assertions are checked in simulation only.
18. The lock metric of `erd_plt_cpe` can read above the pilot energy on very
    small pilots (1.13 of it at 1 LSB, 1 % at 100 LSB), because the
    shift-ramp rotator keeps only 2 fraction bits. Real pilots are far
    larger (4.4·10⁻⁴ at the Jakes case's mean level). The assertion's bound
    is derived from the datapath's rounding (`plt_cpe_bound`).
19. `make pnr` fails (`make pnr-summary`). Of the 53 layouts, 13 have rows
    (`syn/results/pnr.tsv`). Twelve are current and routed with no DRC
    violation, no unrouted net and no negative slack at WC or BC.
    `erd_cpc_lowpass` misses hold at BC by 1.6 ps on three flops that drive
    its lag macro. Its piece settings now give the hold repair a 20 ps
    margin, which was not laid out again, so its row is not current. The other 40 units have no row. On
    their new dies `erd_top_own` and `erd_trk_own` met hold after clock-tree
    synthesis, but the detailed router left 16 and 2 violations, mostly on M6
    at the one-track pins, and the runs were stopped. The whole flow costs
    4 to 7 CPU-minutes per 1,000 cells here, so the missing units need some
    35 CPU-hours. The wiring between pieces and the
    clock tree above them are not laid out, and every piece port takes the
    full 625 ps budget. `make pnr-size` gives 59 pieces with 673,039 cells on
    the RTL of this design.
20. Timing before placement is met at the slow corner (`make synth`, +841 ps,
    705,028 cells and 265 macros) on the RTL of this design. After placement
    timing is shown only for the routed pieces of item 19.
21. The SCO estimator is split into `erd_trk_sco`, `erd_trk_sco_sum` and
    `erd_trk_sco_hist`. The split left every result file of the eleven
    `trk_*` tests byte-identical, and its Yosys equivalence proof did not
    finish (1,235 of 4,951 bits proven, none failed). `erd_trk_sco` still
    holds about 820 lines of logic. The pilot unit still runs its old F/M
    batch bookkeeping and lag-2 lane, which the new loop does not use.
22. The trace of the SCO loop (`+SCO_TRACE`) is bound into the full-top
    builds only, not into the acquisition assembly, and still labels
    pull-in updates as fit updates.
23. Stuffs of 2 and 3 samples (`cg_slip`) are excluded from the CI
    coverage, because the CI tests move the window earlier only by one
    sample or by four.
24. `.ci/run` spends 142.5 CPU-minutes of its 150 and took 22.9 minutes on
    8 cores shared with a gate-level run and an acceptance part, so a new
    CI test has about 7 CPU-minutes left. No run was pinned to two cores,
    so the 90-minute aim on two cores is not shown.
25. `make accept` ran all 221 of its tests on the RTL and testbench of
    this design (rows in `dv/results/accept.tsv`, in five parts,
    `make accept-summary`): 157 passed, and the 64 that failed are
    known failures (items 1, 5, 15, 26 and 30 to 33). The 21 tests that
    left CI ran on commit 76a4546 and gave the figures of their last CI
    run exactly. The other 200 ran on commit a542ce1. Since then only
    `dv/top/test.mk` has changed among their sources, to move those 21
    tests and the CI timing trials out of CI and to build the full top
    with link-time optimization, so `make accept-summary` lists those 178
    top-level rows as not current and fails. They were not run again. Every failure that
    had no row on an earlier design was run on the release before as well
    and failed there in the same way, except
    `acc_delay_fading_onset_gap_10db_lock_2k`, which was not run there, and
    `acc_sco_8k_jakes_m200`, of which the first 250 symbols were compared.
26. `top_wake_drift_2k`, `top_scan_sleep_restore_2k`, `top_restart_map_2k`
    and `top_mode_change` (accept, known failures) fail on this design, and
    they failed in the same way on the release before when it was run here
    for comparison. Their cases were written before the SCO output hold, so
    the sleep of `top_wake_drift_2k` comes before the first output symbol,
    and the other three run out of cycles (`top_restart_map_2k` also finds
    `MAP_BUSY` clear after its restart commit, because no symbol is held
    yet). `acc_sco_start_8k_p200` and `_m200` (accept, known failures) send
    36 symbols, and the first output is sent symbol 32 (tracking symbol 9),
    so they see one symbol where they need eight. It matched at 23.57 dB
    against 23.82 dB. `acc_dropout_8k` (52 symbols, output from sent
    symbol 32) sees 11 symbols where it needs 12, and in
    `top_delay_step_small_late_2k` the 100 ppm pull-in holds the output
    until after the step, so it has no `SCO_EST` reads in tracking before
    it and its first four output symbols, whose estimates span the step,
    match no sent symbol. Both fail the same way on the release before
    (accept, known failures). `top_drain_slow_8k` and
    `acc_drain_slow_ret_8k` (accept, known failures) wait for three output
    symbols before their sleep, and their 5 million clocks end before the
    8K cold start has released its output. The same holds for 26 short
    cold-start cases written before the output hold, which ran on this
    design for the first time since it: `top_int_offset_*` and
    `top_sp_phase_*` (0 symbols out where 6 are needed),
    `top_pilot_8_2_2k` and `top_pilot_16_4_2k` (1 of 8), eleven of the
    twelve `acc_blind_m*` cases (0 to 3 symbols out),
    `top_restart_pilot_2k` and `top_restart_boost_2k` (no symbol of the
    second epoch), `top_bandwidth_2k` (2 symbols under the first bandwidth)
    and `top_spacing_random` (cycle watchdog), and the 8K cases
    `acc_mer_8k_p200` and `_m200` (4 and 3 settled symbols of 8),
    `acc_pilot_dense_8k` (0 of 8), `acc_sleep_ret_8k` (no output before its
    sleep) and `acc_auto_guard_8k` (no symbol after the guard change), and
    `multi_mrc_2k` (item 15). `top_track_8k_g4_200ppm` counts no slip where
    it needs one, because the SCO loop now follows the 200 ppm ratio. Each
    of these failed the same way on the release before when it was run here
    (accept, known failures), and none has been lengthened.
27. The restore's frequency step of 0.019 carriers the wrong way was traced
    to a slot whose predicted boundary came one sample late, which put one
    product of non-copy samples into the frequency window. The window now
    leaves 8 products out at each end, and the unit tests
    `cpc_shift_2k_g32_p1`, `_m2` and `_0` hold the estimate within 0.004
    carriers at positions moved by +1, −2 and 0. The late prediction itself
    has not been traced, and `top_scan_restore_mer_2k` does not show the
    fault on the design before (its restored symbols were within 0.1 dB of
    the genie there too). A single-pass estimate in 2K GI 1/32 still reads
    about 0.0013 carriers RMS at 25 dB.
28. The channel estimator turns the early-window ramp out before its
    frequency FIR and back after it, which adds a rounding. The unit bench
    of the estimator (`che_unit_*`) now allows 0.89 LSB plus 0.71·2⁻¹⁶ of the
    reference per beat, against 0.71 LSB before, and measured at worst 1.48
    to 1.61 LSB. There is no figure of the design before under the new
    bench to compare.
29. The power request falls from on to off in one clock at reset, the one
    change of two bits, so a controller that samples the bits apart can see
    2'b10 or retention for a moment (the interface says so). The testbench
    power controller cannot lose SRAM contents, so `top_sleep_sync_2k` shows
    a wrong encoding only by the values it samples. The sby property
    `a_down_all_asleep` takes retention as asleep on the way to off, which
    the RTL assertion `a_down_at_target` covers in simulation only. The
    retune checks of the testbench (`dv/top/erd_tb_scan.svh`,
    `dv/multi/erd_multi_checks.sv`) still look back across a reset of one
    clock.
30. Where a single path turns into Jakes fading and the channel delay
    jumps by about 45 samples, a dropout of 1.5 periods four symbols later
    (`acc_delay_flat_onset_gap_2k`, accept, known failure) gives corrupt
    output. The first symbol after the gap matches no sent symbol (best
    candidate −7.3 dB), and the 97 after it read about −8 dB against the
    model's 11 dB with a CSI correlation near 0.55. The loops stay held
    almost to the end of the run, with 41 slips, no `LOCK_LOST` and no
    `DRIFT`. The same dropout at stream symbol 160, once the window has
    followed the jump, recovers (`acc_delay_flat_onset_late_gap_2k`). The
    release before gave the same output. The cause has not been traced.
31. After the 48-sample step of `top_delay_step_2k` and a dropout four
    symbols later (`acc_delay_step_gap_2k`, accept, known failure) the
    branch acquires cold, and no symbol has left it by the end of the case,
    36 symbols later. The case is too short to tell a cold start whose
    output waits for the SCO pull-in from a stall. The release before did
    the same.
32. In the probes of a channel that starts to fade, one symbol falls more
    than 3 dB below the genie after the dropout of
    `acc_delay_fading_onset_gap_2k` (sent 148, 13.10 dB against 16.38 dB)
    and one below the model in `acc_delay_flat_onset_2k` (sent 164,
    12.77 dB against 15.79 dB), as in the Jakes cases of item 1. At 10 dB
    the fits of `acc_delay_fading_onset_gap_10db_2k` mark six holds, which
    discard every SCO batch, so the case has no batch update. With
    `LOCK_FRAC` 238 (`_10db_lock_2k`) the branch loses lock twice and its
    cold start, which has no batch-driven word, clears `SCO_EST` as the
    interface specifies, so the case's 10 ppm bound cannot hold. All four
    are known failures and failed the same way on the release before (the
    last one was not run there).
33. In 8K GI 1/4 Jakes at −200 ppm (`acc_sco_8k_jakes_m200`, accept,
    known failure) the output falls away from the genie from about sent
    symbol 61, the 30th output symbol, on. Over the 924 symbols the block
    reads −1.54 dB against the genie's 10.72 dB, 858 symbols are more than
    3 dB below it (the first sent symbol 61 at 8.58 dB against 13.05 dB), the CSI
    correlates 0.83 on average with the model, and the window slips 204
    times, while `SCO_EST` stays within 0.55 ppm of the truth (0.508 ppm
    RMS over the window). The first 250 symbols read the same on the
    release before, and the loops are held on only 20 of them, all after
    the output had already degraded, so the delay test is not the cause.
    The case had not run on any recent design, and the cause has not been
    traced. These symbols match their sent symbols in the model's search,
    but their data are not usable, so the 8K fading case is not met.
34. `gate_cold_2k` (the netlist cold start of `make gate-top2k`) stops at
    its cycle watchdog of 2.5 million clocks, which was set before the cold
    start held its output for the SCO pull-in. `top_cold_2k` on the RTL
    allows 5.5 million. Up to the watchdog the netlist gave the RTL run's 38
    output symbols in the same clocks and with the same MER. The limit was
    not raised, and the whole case, about 6.3 CPU-hours on the netlist at
    243 clocks per CPU-second, has not run.
35. The CI set is close to its CPU budget. It took 142.5 CPU-minutes of 150
    on an earlier machine, and 217.1 on a 2.0 GHz Xeon, where `.ci/run`
    therefore failed its 200-minute limit with every test passing (184
    passed, 1 known failure, formal 17 of 17, coverage 96.9 % line and
    97.2 % branch). Every stage took about 1.5 times as long there.
