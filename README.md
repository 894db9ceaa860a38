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
| Cyclic-prefix ML timing metric with recursive sums, fine timing over L symbols, fractional CFO by CORDIC on a low-passed lag-N correlation | built |
| Blind detection of all twelve mode and guard pairs (four in the 2K build), tracking monitor | built |
| Cold acquisition: timing, fractional, integer (±32 carriers, continual-pilot correlation), pilot phase, fractional again, then tracking and lock, SCO loop seeded from the integer windows and refined on the pilot-phase pair, output released once the SCO pull-in reads within 1/8 sample of drift over four symbols | built |
| Symbol timer, warm verify, input dropout recovery, drift past the guard, loss of lock and mode change recovery, `MODE_CHANGE` counted when cold acquisition tracks in another pair | built |
| Sleep and wake with drain passes, SRAM retention or power-off in pipeline order | built |
| Two scan context slots, park and restore, tuner handshake with timeout, a park whose input stops drains its held symbols, a disable ends a park that has not asked the tuner | built, top-level and four-branch tests |
| Memory-based 2K/4K/8K FFT, radix-4 with a final radix-2 stage, block floating point, three rotating buffers, 2K window deferral after a size change | built, own testbench |
| Pilot extraction, PRBS reference, CPE with window-shift ramp, sub-band continual-pilot correlation | built |
| Least-squares pilot-phase fits on phases unwrapped against a line from neighbour products, SCO batch estimator on per-position sums of the four-apart pilot products with batch length F + 4·M, rejection against the median of the batch's own fits, CFO loop with two gears, SCO loop with a clamped pull-in, a first and a steady gear, an SCO word that survives loss of lock, mode change, failed verify, sleep and park, loops that hold through a channel delay step, window drift management | built, own testbench |
| LS channel estimate, time interpolation over four symbols, polyphase frequency FIR with run-time sets, channel delay estimate, every scattered-pilot pattern with shift 1 to 4 | built |
| Zero forcing by Newton-Raphson reciprocal, rounded 8-bit CSI | built |
| Three-symbol parity-banked delay, output framing, one-symbol store-and-forward buffer, whole-symbol drop with flag, in sleep behind a stopped sink a purge of the symbols not yet presented, with the output group held on for the symbol on the stream (`STATUS.OUT_HELD`) | built |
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
decision. CI runs the first 20 trials per guard (`top_acq_4k_guard0_ci` to
`guard2_ci`, 18 needed). `make acq-agree` runs the first ten seeds of GI 1/32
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
`make accept` (14 of its 149 tests) that ran on the RTL of this design with
the testbench before its last changes, which lengthened short cases for the
SCO output hold and started the model's pilot history before the first
output. Its rows are in `dv/results/accept.tsv`. Design is a run of the named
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
| Equalized MER, 2K, 25 dB AWGN, 16-QAM, 20-sample offset, CFO 2.45 carriers (`top_cold_2k`) | 23.47 dB, genie-synchronized reference 23.65 dB, worst symbol 0.49 dB below it, CFO_EST 2.450 carriers | within 1 dB of the reference | CI |
| Equalized MER, 4K GI 1/8 and 8K GI 1/16, 25 dB (`big_cold_4k`, `big_cold_8k_ci` with 32 symbols, `big_cold_8k` accept) | 4K 23.64 dB against 23.67 dB, 8K (32 symbols) 23.49 dB against 23.57 dB; 8K full case 23.60 dB against 23.66 dB, CSI correlation 0.9858 | within 1 dB | CI, accept |
| Equalized MER, 2K, 30 dB, 64-QAM, random backpressure (`top_backpressure`, accept) | 28.51 dB, reference 28.70 dB | within 1 dB | accept |
| Cold start at ±200 ppm with the reset loop settings, every output symbol checked (`top_sco_start_2k_p200`, `_m200`, accept) | none unmatched, the first out is sent symbol 23, 4.2 symbol periods after tracking started, MER 23.57 and 23.58 dB against 23.71 and 23.73 dB, each of the first eight within 0.34 and 0.33 dB. SCO seed from the integer windows 7.3 and 16.0 ppm off, 1.6 and 0.7 ppm off when tracking starts | no unmatched symbol, within 1 dB | accept |
| 8K GI 1/4 cold start at ±200 ppm, every output symbol checked (`acc_sco_start_8k_p200`, `_m200`, accept) | none unmatched, MER 23.50 and 23.44 dB against 23.62 and 23.59 dB, each of the first eight within 0.15 and 0.32 dB, CSI correlation with the model 0.987 and 0.975 at worst | no unmatched symbol, within 1 dB | earlier |
| Cold start at ±200 ppm in the quasi-static 5.2 µs exponential channel, 2K GI 1/4, reset loop settings (`top_sco_start_static_2k_p200`, `_m200`, accept; `top_sco_start_static_2k_ci`, −200 ppm on another channel draw, 40 symbols) | none unmatched, the first out is sent symbol 23, MER 14.46 and 12.40 dB against the genie's 14.67 and 11.07 dB, each of the first eight within 0.15 and 0.03 dB, CSI correlation 0.9965 and 0.9958 at worst. SCO seed 12.6 and 26.6 ppm off, 2.8 and 2.4 ppm off when tracking starts. CI case 14.09 dB against 7.85 dB, first eight within 0.86 dB, seed 12.6 ppm off and 0.2 ppm at tracking | no unmatched symbol, within 1 dB | accept, CI |
| Equalized MER at 25 dB with 200 ppm SCO and `TRK.SEED` = 0, after 80 symbols of tracking at F/M = 8/2 (`top_slip_200ppm_fast`, `_slow`, accept), short case after 14 symbols (`top_slip_200ppm_ci`), every output symbol judged | +200 ppm 23.56 dB against 23.70 dB, −200 ppm 23.60 dB against 23.74 dB, 3 slips each, 1 with output on both sides. None unmatched, the first out is sent symbol 39, 20.1 symbol periods after tracking started, each of the first eight within 0.26 and 0.42 dB of the genie. Short case (76 symbols) 23.57 dB against 23.67 dB over 34 symbols, first eight within 0.25 dB, 3 slips, 1 with output on both sides | within 1 dB, no unmatched symbol | accept, CI |
| Integer CFO −32 to +32 carriers (`top_int_offset_*`) and all four pilot phases (`top_sp_phase_*`, accept) | all acquired, MER within 0.46 dB of the reference | acquired, MER within 1 dB | accept |
| Timing acquisition, 4K, 10 dB, 16-QAM, 20-sample offset, 100 trials on the full top (`acc_acq_4k_guard0/1/2`, accept) | 94 % (GI 1/32), 97 % (GI 1/16), 97 % (GI 1/8), every failed trial one sample late | at least 90 % | earlier |
| The same trials on the acquisition assembly (`top_acq_4k_guard0/1/2`, accept), 20 per guard in CI (`top_acq_4k_guard*_ci`) | 94 % (GI 1/32), 97 % (GI 1/16), 97 % (GI 1/8) (earlier); 90 %, 95 % and 90 % of the first 20 per guard (CI) | at least 90 % | earlier, CI |
| Frequency tracking from 100 Hz at 10 dB (`top_track_2k`, `top_track_4k`, `top_track_8k`, accept) | 0.14 Hz after 100 symbols (2K), 1.34 Hz after 50 (4K) (accept), 0.27 Hz after 25 (8K, earlier) | 2 Hz or less | accept, earlier |
| SCO residual at 25 dB with the reset gains, 2K, F/M = 1/30 in AWGN (GI 1/32) and 63/2 in the 5.2 µs exponential channel (GI 1/4), from the fit-driven loop through the first batch update (`acc_sco_2k_awgn_p200`, `_m200`, `acc_sco_2k_static_m200`; the same cases as `top_sco_2k_awgn_p200`, `_m200`, `top_sco_2k_static_m200`; Jakes `top_sco_2k_jakes_p200`, `_m200`, accept) | AWGN +200 ppm 0.093, −200 ppm 0.135 ppm RMS, quasi-static −200 ppm 0.716 ppm RMS (accept). Jakes +200 ppm 16.3 and −200 ppm 89.8 ppm RMS (known failures, see the known issues; earlier, +200 ppm 16.3 again on the delay-step change). The 10 and 50 ppm cases of the `acc_sco_*` sweep have not run | 2 ppm RMS or less | accept, earlier |
| Channel delay step of 48 samples while tracking, 2K GI 1/32, 25 dB (`top_delay_step_2k`) | 13 slips, `DELAY_EST` back to 0.00, `SCO_EST` at most 0.5 ppm, no `DRIFT` or `LOCK_LOST`, after the step 23.57 dB against the model's 23.70 dB over 34 symbols, none 3 dB below it | window follows, within 1 dB of the model | CI |
| Channel delay step of 4 samples, under the 6.76-sample hold limit, 2K GI 1/32, 25 dB, −100 ppm, about 7 symbol periods into tracking (`top_delay_step_small_2k`) and 11 periods in (`top_delay_step_small_late_2k`, accept) | `SCO_EST` within 0.23 and 0.49 ppm of the truth after the step, `CFO_EST` within 0.0002 and 0.0001 carriers, 3 slips, no `DRIFT` or `LOCK_LOST`, after the step 23.59 dB against the model's 23.72 dB over 34 and 30 symbols. The six symbols whose estimates span the step are not judged (the block reads −0.5 and −0.6 dB on them, the model −19.3 and −11.0 dB) | `SCO_EST` within 2 ppm of the truth, every symbol after the step correct | CI, accept |
| Timing step of 80 samples, past half the guard (`top_drift_2k`) | `DRIFT` once, 6.12 symbol periods after the step, two failed verifications, `WARM_FAIL`, first window 28.91 periods after the event, 23.42 dB against 23.56 dB after it | recovered without firmware | CI |
| Integer search against a carrier map that the transmitter does not use (`top_int_fail_2k`) | `INT_FAIL` 4 times in 23.3 symbol periods, 3 boundaries apart, cold acquisition started in the clock of the fourth, no lock, nothing output; recovered after the map commit | nothing output, retries as the interface document says, recovered after the right map | CI |
| Warm start, symbol periods from input resuming to the first data window (`top_sleep_ret_2k`, `top_dropout`, `top_sleep_burst_end_2k`; `top_sleep_off_2k`, 8K `acc_sleep_ret_8k`, `acc_dropout_8k`, accept) | 2.60 after sleep with retention, 2.16 after a dropout (CI); 2.60 with `PWR_OFF` (`top_sleep_off_2k`, accept); 8K 2.53 after sleep, 3.03 after a dropout (earlier) | 4 or less | CI, accept, earlier |
| `CTRL.SLEEP` written as the burst ends and the input stops (`top_sleep_burst_end_2k`; with `PWR_OFF` 3 clocks later, `top_sleep_burst_end_off_2k`, accept) | asleep 10,822 clocks after the request, the three held symbols (sent 27 to 29, the last window captured whole) drained, none dropped, no `DROPOUT`, warm start 2.60, MER 23.35 dB against 23.37 dB (CI); the same with `PWR_OFF`, MER 23.47 dB against 23.47 dB (accept) | asleep within 13,500 clocks, every window captured whole before the gap output | CI, accept |
| Wake with drift beyond the guard (`top_wake_drift_2k`, accept) | two failed verifications, `WARM_FAIL`, cold start locked again, MER 23.36 dB against 23.61 dB | recovered without firmware | accept |
| Sink that stops for good during a sleep with `PWR_OFF` (`top_sleep_stop_2k`) | sink stopped after sent symbol 27, 1 symbol dropped and counted at the output-group timeout, no beat of it after the wake, `GAP` and `DROP` on the next header, warm start 2.60, MER 23.50 dB against 23.56 dB | dropped whole, counted and flagged | CI |
| 8K drain at sleep with a sink taking one beat per 8 clocks, with `PWR_OFF` (`top_drain_slow_8k`) and with retention (`acc_drain_slow_ret_8k`), accept | both: 4 symbols drained, none dropped, group 4 asked to sleep once, with every drained symbol out whole and no beat after, asleep 367,382 clocks after the request | no drop, every drained symbol out before group 4 sleeps | earlier |
| `CTRL.SLEEP` at every clock of a 2K GI 1/32 period in a small build of the sequencer (`make formal`, `erd_acq_sleep`), and at 12 clocks around a boundary and its window start on the full design (`top_sleep_race_2k`, accept) | proved unbounded: a held sleep is asleep within 78 clocks and no window opens asleep; 12 sleeps at 12 distinct offsets, 2 at or before the boundary, 9 inside the interval to the window start, 1 after it, each asleep and tracking again (accept) | every sleep completes, no window opened asleep | CI, accept |
| Blind detection, 2K build, four guards (`top_blind_2k_g0` to `g3`), all twelve pairs on the full build (`acc_blind_*`), accept | all detected, MER within 0.18 dB (2K build) and 0.22 dB (the four 2K pairs on the full build) of the reference (accept); the 4K and 8K pairs within 0.23 dB (earlier) | detected | accept, earlier |
| Transmitter mode change in automatic mode: 2K guard 1/32 to 1/8 (`top_auto_guard_early_2k`; `top_auto_guard_2k`, accept), 2K to 8K and 8K guard 1/4 to 1/32 (`acc_auto_mode_2k8k`, `acc_auto_guard_8k`, accept) | `MODE_CHANGE` 1 with its status bit, `LOCK_LOST` 1, 19 symbols in the new guard at 23.62 dB against 23.72 dB (CI); `top_auto_guard_2k` `MODE_CHANGE` 1, `LOCK_LOST` 1, 19 symbols at 23.63 dB against 23.77 dB (accept); 8K cases 15 and 9 symbols at 29.50 and 23.47 dB against 29.65 and 23.57 dB, `MODE_CHANGE` not checked (earlier) | recovered without firmware, counted | CI, accept, earlier |
| Bandwidth change 8, 7, 6 MHz under traffic with restart commits (`top_bandwidth_2k`, accept) | each epoch locks, held symbols drain under the old epoch, MER 23.39, 23.98 and 24.68 dB at 8, 7 and 6 MHz against the model's 23.19, 23.76 and 24.84 dB | every symbol correct under its epoch | accept |
| Restart commit of the carrier map, the boost and the pilot pattern mid-stream (`top_restart_map_2k`, `top_restart_boost_2k`, `top_restart_pilot_2k`, accept) | held symbols drained under the old bank, MAP write refused during the drain, relock, MER before the commit 23.33 dB (map) and 23.35 dB (boost) against 23.07 dB, 23.34 dB (pilot pattern) against 23.11 dB, and after it 23.57 to 23.88 dB against 23.64 to 23.98 dB | every symbol correct under its epoch | accept |
| Commit with its access phase in the boundary clock, one clock before and one after (`top_commit_boundary_2k`) | taken at that boundary with the access phase in the boundary clock or one before, and at the next one with the phase one clock after, MER 28.51 dB against 28.70 dB | as the commit rules say | CI |
| Restart commit in the boundary clock three data symbols after a relock (`top_commit_race_boundary_2k`), 8 placements (`acc_commit_race_2k`, accept) | nothing of the old epoch output, the next header with `GAP` (CI); 8 of 8 commits taken and relocked with no corrupt symbol (accept). The design before put out 3 symbols at −7.2 dB | every symbol correct under its epoch | CI, accept |
| Park in the boundary clock (`top_park_race_boundary_2k`), 8 placements around a boundary (`acc_park_race_2k`, accept) | one retune request, slot valid, restored (CI); 8 parks at 8 distinct offsets, 2 at or before the boundary, 5 inside the interval to the window start, 1 after it, each restored (accept) | one retune request per park | CI, accept |
| Restore one clock before a window start of the scanned channel (`top_restore_race_start_2k`), 8 placements (`acc_restore_race_2k`, accept) | no window leaves without timing, 8 restores at 8 offsets, each back in service | every restore completes | CI, accept |
| Park written as the input stops (`top_scan_park_stop_2k`), sleep during the tuner wait of a park with a tuner that never answers (`top_scan_sleep_2k`) and of a restore (`top_scan_sleep_restore_2k`, accept) | retune request 1,089 clocks after the park, no `DROPOUT`, restored with `WARM_FAIL` 0 and the gap counted; asleep 51 clocks after the retune request, `RETUNE_TIMEOUT` 1, cold wake and 4 live symbols | park and sleep complete without input or tuner | CI, accept |
| Front-end DC offset of 5 % of full scale (`top_dc_offset`, accept) | every symbol within 1 dB of the reference from input sample 97,192, MER 23.59 dB against 23.70 dB from sample 163,840 | settles | accept |
| Four branches, Rayleigh channels with the 5.2 µs profile, maximum-ratio combining (`multi_mrc_2k`, accept) | combined 27.36 dB, combined reference 27.97 dB, best branch 14.34 dB | at least 6 dB over the best branch, within 1 dB of the combined reference | earlier |
| Background scan on one branch (`top_scan_2k`, `top_scan_timeout_2k`, `top_scan_refuse_2k`; `top_scan_late_ack_2k`, `top_scan_auto_2k`, `top_scan_park_early_2k`, accept) | 4 held symbols out before the retune request, scanned channel CFO_EST −3.300 carriers (true −3.300), TIMING_EST 0.02 samples off, SCO_EST −12.35 ppm (true −12.00), first restored symbol 3.84 symbol periods after input resumed with `GAP`, live MER 23.46 dB against 23.56 dB, every refusal and the timeout as specified (CI); with the acknowledge 147,462 clocks after the write the first restored symbol 3.90 periods after input resumed (accept) | restored service only, correct estimates | CI, accept |
| Four branches, one parks, scans a second channel and restores (`multi_scan_2k`, accept) | branches 0, 2 and 3 bit-identical to a run without the scan (92,124 beats each), scanned channel locked after 25.3 symbol periods with CFO_EST −4.3007 carriers (true −4.3) and TIMING_EST exact, restored window 3.46 periods after the tuner came back with `GAP`, combined 28.26 dB against the model's 28.65 dB | other branches unaffected, within 1 dB of the model | earlier |
| The same with 76 symbols (`multi_scan_short_2k`, accept) | branches 0, 2 and 3 bit-identical to a run without the scan (85,300 beats each), scanned channel locked 25.30 symbol periods after the tuner moved with CFO_EST −4.3001 carriers (true −4.3) and TIMING_EST exact, `ACQ_STATE` 1 to 8 while parked, restored window 3.46 periods after the tuner came back with `GAP`, combined 28.21 dB against the model's 28.61 dB, the other three during the scan 26.68 dB against 26.94 dB | other branches unaffected, within 1 dB of the model | earlier, with the low-passed fine metric |
| FFT SQNR against NumPy, 16-QAM OFDM, worst of 20 windows (`fft_sqnr_2k/4k/8k`) | 69.5, 68.8, 68.7 dB | 60 dB or better | CI |
| FFT SQNR, bin-centred tone and impulse (`fft_sqnr_tone_*`) | 72.4, 71.4, 74.2 dB | 60 dB or better | CI |
| FFT SQNR, tone between bins, worst of 6 windows (`fft_sqnr_offtone_*`) | 61.1, 60.1 dB; 8K fails at its first window with 56.3 dB (55.8 dB worst of 6, earlier), where no 16-bit output can exceed 64.7, 61.8 and 58.5 dB (`dv/fft/offtone_bound.py`) | 60 dB or better (8K missed) | CI |
| FFT clocks from last sample to result, 2K/4K/8K (`fft_stream_*`) | 3,155, 6,227, 14,432 | within one symbol | CI |
| Resampler outputs over one 8K symbol at ±200 ppm (`rsmp_count_plus/minus`) | 10,240, ideal 10,240.05 and 10,239.95 | within one sample | CI |
| Derotator (`rsmp_derot`) | spurious-free range 109.8 dB, worst error 1.01 LSB | 32-bit phase, 16-bit sine and cosine | CI |
| Noise-only symbol pairs passing the default lock test, 20,000 per mode (`plt_margins`) | none in 2K, 4K or 8K | at most 1 in 1,000 | CI |
| Fine timing at +200 ppm in 8K GI 1/4 and −200 ppm in 8K GI 1/32 (`cpc_8k_g4_p200`, known failure, `cpc_8k_g32_m200`) | 8 and 5 samples from the true boundary | within the unit test's bounds of 6.1 and 5.4 samples | CI |
| Scattered-pilot patterns 4/1, 8/2, 16/4, 2K cold start (`top_pilot_dense_2k`, `top_pilot_8_2_2k`, `top_pilot_16_4_2k`), 8K 4/1 (`acc_pilot_dense_8k`), accept | 23.71 against 23.89, 23.51 against 23.66, 23.82 against 23.95 dB (accept), 8K 23.76 against 23.83 dB (earlier) | within 1 dB | accept, earlier |
| Slips at 200 ppm with pilot spacings 8 and 16 and `TRK.SEED` = 0 (`top_slip_pilot_8_2_2k` at −200 ppm, `top_slip_pilot_16_4_2k` at +200 ppm, accept) | 16/4 23.54 dB against 23.66 dB, 8/2 23.69 dB against 23.82 dB, 3 slips each, 1 of them with output on both sides, none unmatched, each of the first eight within 0.29 and 0.16 dB of the genie | within 1 dB, slips with output on both sides | accept |
| `DELAY_EST` against the true delay of a single path, every guard, 2K, 4K and 8K, every pilot shift (`che_unit_2k`, `che_unit_8k`, `che_unit_*_shift*`) | at worst 0.4/256 (2K) and 0.7/256 (8K) sample with the default pattern (shift 3), and 0.6/256 (2K) and 0.7/256 (8K) with shifts 1, 2 and 4 | the specification's origin at the end of the guard | CI |
| CSI per carrier against the model, quasi-static multipath (`top_sco_2k_static_m200`, accept) | lowest symbol 0.9986 over 96 symbols, with the model taking the carriers as the receiver does (window Ng/8 early, cubic interpolation); at most 0.9796 against the model shifted by 1 to 3 carriers (earlier) | correlation 0.95, best at no carrier shift | accept, earlier |
| Line and branch coverage of `rtl/` over the passing CI tests (`make cov-report`) | 97.8 % and 97.5 %, every cover bin hit or excluded with a reason | 90 % | CI |
| Formal proofs (`make formal`) | 17 of 17 pass: commit atomicity (k-induction, depth 4), power handshake with sleep at the 4,096-clock timeout, the output group held until the output buffer is empty and the purge in the clock after it leaves on (k-induction, depth 12), output stream (k-induction, depth 6), context restore (pdr), sleep at any clock in a small build of the sequencer (pdr, three legs of 8, 30 and 40 clocks) and whole-symbol output order with a free flush in a small build (k-induction, depth 1) unbounded, output admission at the real sizes bounded at 16 clocks, two covers, and the eight Verilator runs of the same properties | all pass | CI |
| Mutants (`make mutants`) | 28 of 30 killed, 2 waived as equivalent (m25, proved again by `dv/mutants/eqy_m25.sh` against this design's `erd_out` with the purge, and m29) | every survivor explained | CI |
| Synthesis, full build, slow corner before placement (`make synth`) | 631,172 cells, 244 macros, worst setup slack +755 ps at 3.125 ns, no failing endpoint, reset paths +1,500 ps (see `syn/README.rst`) | no negative slack | design |
| Place and route of the 2K-maximum build in pieces, 3.125 ns, WC and BC (`make pnr`) | 8 of 45 layouts routed: no DRC violation, no unrouted net, worst setup slack +1,016.6 ps at WC, worst hold slack +22.3 ps at BC (`erd_rsmp_nco`), 67,384 cells and 14 macros; the other 37 not finished (see the known issues) | every piece routed, no DRC violation, no negative slack | design |
| `.ci/run`, clean clone, empty HOME, on this 8-core machine | 39 minutes on a machine loaded by other runs, 113.3 CPU-minutes (tests 60.5, simulator builds 27.5, mutants 9.2, formal 8.8, other 3.6, case generation 2.9, lint and elaboration 0.8): 128 tests passed, 2 known failures, 17 of 17 formal checks, 28 mutants killed and 2 waived. No run pinned to two cores | 150 CPU-minutes, half an hour, under 90 minutes on 2 cores | CI |

The MER reference is a floating-point receiver with the true timing, CFO
and SCO that estimates the channel from the pilots as the block does. The SCO
residual is the RMS of `SCO_EST` against the true ratio, read once per symbol
from the fit-driven loop through the first batch update (symbols 100 to 260
of tracking at F/M = 1/30, 60 to 160 at 63/2).

## Known issues

Tests that fail stay in the suite and are listed in `dv/known_failures.txt`.

1. The SCO target in Jakes fading is missed. `top_sco_2k_jakes_p200` and
   `_m200` (accept, known failures, 2K GI 1/4, 25 dB, 5.2 µs exponential
   profile at fmTU = 0.015, F/M = 63/2, reset gains) read 16.4 and 90.4 ppm RMS.
   The pair units once unwrapped their phases step by step along the
   carriers and lost whole turns at deep fades (114.8 ppm RMS at +200 ppm
   before), which the line unwrap of DC-6 removes. What is left comes from
   the channel itself, whose mean delay moves between symbols four apart
   and reads as 60 to 70 ppm RMS of apparent SCO in each four-apart fit
   (`dv/gen/sco_pair_noise.py` on the generated pilots). The fit-driven
   loop takes one such fit per update, and the last fit update before the
   hand-over to the batch estimate stays in the loop word until the first
   batch update, about 70 symbols later. At −200 ppm that fit came from a
   pair next to a deep flat fade, read −143 ppm and moved the word 95 ppm
   to the 300 ppm limit, where it stayed until the batch update at window
   symbol 83 (traced with `+SCO_TRACE`, see the architecture document). At
   +200 ppm the last fit left the word 18.4 ppm off. A coherence gate on
   single fits cannot tell those fits apart. A closed-loop model
   (`dv/gen/sco_loop_model.py`) of an estimator that sums the products per
   carrier, with the loop's own drift rotated out, reads 1.45 to 1.68 ppm
   RMS at −200 ppm and 0.21 to 0.39 ppm RMS at +200 ppm, where the same
   model of the loop as built reads 3 to 96 ppm depending on where tracking
   starts. On the −50 ppm Jakes case of the sweep the same estimator still
   reads 6.2 to 9.0 ppm RMS, so it is not enough on every channel. It is
   not built. A rerun on this design read 89.8 and 16.3 ppm RMS. Of the
   `acc_sco_*` sweep only the AWGN ±200 ppm cases had finished in the
   acceptance run when this release landed.
2. The acquisition SCO seed leaves the loop within about 2 ppm when
   tracking starts, so at 200 ppm the window no longer drifts far enough to
   slip. The slip tests (`top_slip_200ppm_ci`, `top_slip_200ppm_slow`,
   `_fast`, `top_slip_pilot_*`) clear `TRK.SEED` to test a slip under
   200 ppm drift. With the seed on, slips come only from a moving channel
   delay (`top_delay_step_2k`). With the seed off, the loop starts from
   zero, and the block holds its output until two SCO fits in a row read
   less than 1/8 sample of drift over four symbols (see the interface
   document). Before that hold, the first 6 output symbols of every slip
   test matched no transmitted symbol. The slip tests now judge every
   output symbol. At 200 ppm the first two of their three slips come
   while the output is held, so only the third has output on both sides,
   and `top_slip_200ppm_ci` runs 76 symbols to reach it. An unseeded start
   in a fading channel has not been run. Its fits scatter with the
   channel, so its hold can last much longer.
3. The testbench forms the expected CSI from the carriers as the receiver
   takes them (window Ng/8 before the end of the guard, cubic
   interpolation), not from the genie's own FFT. Against the genie's
   carriers the first output symbol of `acc_sco_start_8k_p200` and `_m200`
   correlated only 0.868 and 0.871, because its single-pilot estimate saw
   the noise of 256 other samples and, at 200 ppm, the interpolator's edge
   droop of up to 7 % in power. The per-carrier check judges only symbols
   whose model CSI spreads by 8 units or more, so in 2K AWGN it judges none
   and in 8K AWGN it judges noise. The four-branch model
   (`dv/multi/gen_multi.py`) still weights its combiner by the genie's own
   estimate.
4. The SCO seed follows the power-weighted centres of the sub-bands, so in
   frequency-selective channels the integer-window seed was 19 to 27 ppm off
   in the unit cases, and the refinement on the pilot-phase pair 0.8 ppm in
   the one case run. At the top level in the quasi-static 5.2 µs channel at
   ±200 ppm (`top_sco_start_static_2k_*`) the seed was 12.6 and 26.6 ppm off
   and the word 2.8 and 2.4 ppm off when tracking started, and every output
   symbol passed. In that channel the genie's own MER falls to −2.4 dB on
   single symbols, apparently where its pilot estimate sits in a deep fade.
   That can put the design's aggregate above the genie's (14.09 against
   7.85 dB in the CI case), so there the aggregate check is weaker than the
   check of each of the first eight. Later symbols were up to 1.9 dB below
   the genie one by one, which no check covers. No Jakes cold start has
   been run.
5. Fine timing at 200 ppm: in the correlator's unit test at +200 ppm in 8K
   GI 1/4 (`cpc_8k_g4_p200`, known failure) the fine timing is 8 samples
   off where 6.1 is allowed, because the full-band timing metric is weak at
   that offset (the copy of the prefix sits 1.64 samples off the lag). A
   model study found that correcting the drift over the L averaged symbols
   cannot fix it, because the single-symbol peak scatters by about 70
   samples RMS there. Adding a low-passed metric to the full-band one
   brought the case to 4 samples, but one more GI 1/8 timing trial of the
   first 20 came out a sample late (17 of 20 acquired where 18 are needed,
   against 18 without it) in the CI run of the joined design, so it was
   taken back. Every failed trial of the CI set, with and without it, is
   one sample late. Coarse and fine
   timing from the low-passed products alone had failed the GI 1/32 trials
   in the release before.
6. A channel delay step smaller than 4·(N + Ng)·250·10⁻⁶ samples (2.11
   samples in 2K GI 1/32, 10.2 in 8K GI 1/4) is not marked and enters the
   SCO loop as up to 250 ppm of drift. Larger steps under the hold limit are
   marked, because their fits move by more than 250 ppm from the last
   accepted fit (DC-R10 of the design review). `top_delay_step_small_2k`
   and `top_delay_step_small_late_2k` pass. A step close to a multiple of
   N/12 (or N/16 with spacing 16) still passes, because both the pair
   products and the channel delay measurement alias it (DC-R11, not fixed).
   In `top_delay_step_alias_2k` (accept, known failure) a 171-sample step
   in 2K GI 1/4 reads as 31 ppm, `SCO_EST` ends 24.28 ppm off and 7 symbols
   fall 3.3 to 5.3 dB below the model. That case also misses two of its
   other checks, because `SCO_EST` is already 2.87 ppm off before the step
   and the step lies outside the ±85.3-sample range of the delay
   measurement, so no slip follows. A hold on a single very large CPE
   (−0.388 carriers at the step symbol, against about ±0.003 otherwise) was
   not tried. A step within the first four symbols of an SCO batch also
   drops that batch. The six symbols whose channel estimates span a step
   are not judged. The block reads −0.5 and −0.6 dB on them in the two
   4-sample cases, and the model, which interpolates its pilots in time in
   the same way, reads −19.3 and −11.0 dB, so any delay step spoils them.
7. After `DRIFT` the warm verify searches ±Ng/2 around the predicted
   boundary, where the peak no longer is, so both verifications fail and
   the branch recovers by a cold start (28.9 symbol periods to the first
   window in `top_drift_2k`). The `INT_FAIL` spacing of 3 boundaries is
   exact in 2K only. In 4K and 8K it holds only if the answer arrives
   before the next boundary, which no test checks.
8. When the output group is forced off after 2^17 clocks with nothing
   taken, a beat waiting on the stream is withdrawn (`o_m_axis_tvalid` falls
   without a transfer) and a symbol that the sink had started is cut short
   without `o_m_axis_tlast`. The interface document lists both as
   exceptions of the stream rules, as for a reset. The top-level test
   (`top_sleep_stop_2k`) stops the sink between two symbols, and the cut
   case is checked in `out_unit` only. No proof covers the purge.
   `acc_drain_slow_ret_8k` and `top_drain_slow_8k` passed in the
   acceptance run.
9. A `MAP` read whose access phase began in reset waits one clock. The
   interface document says so, and the design was not changed.
10. A park written as the input stops ends its wait on the dropout time.
    The held symbols are flushed, the timer coasts, and the slot is saved
    once the coast has caught up (`top_scan_park_stop_2k`). A sleep written
    during a park waits for the drain, and is taken at once while a park or
    restore waits for the tuner (`top_scan_sleep_2k`,
    `top_scan_sleep_restore_2k`). Only a stop at the park write is tested,
    not one between the two boundaries of the wait, and neither path is
    tested in 4K or 8K. The context proof ties the new dropout and park
    inputs off, so these paths are checked in simulation only.
11. A stop decided in the clock of a window sample let that sample leave
    the window unit one clock later without valid timing
    (`acc_restore_race_2k` stopped on `a_window_with_timing`). The window
    output is now gated with the run flag that the stop clears, and
    `top_restore_race_start_2k` covers that placement in CI. A cold restart
    or a cold sleep on a window sample takes the same gate, and no test
    places one there.
12. No four-branch case runs in CI, because the four-branch simulator takes
    about 20 CPU-minutes to build. `multi_scan_short_2k`, `multi_scan_2k`
    and `multi_mrc_2k` passed in the acceptance run of the release before
    and have not run on this design.
13. The FFT misses 60 dB SQNR on a full-scale tone between two bins in 8K
    (55.8 dB, `fft_sqnr_offtone_8k`, known failure). Rounding the exact
    spectrum of those windows once to 16-bit mantissas with the best common
    exponent gives 58.5 dB, so no 16-bit output can pass this case, and the
    design is 2.7 dB below that bound.
14. The whole-symbol order proof of `erd_out` holds in a small build (7, 11
    and 15 carriers, a 16-word buffer). At the real carrier counts the
    bounded run sees no output, because a symbol leaves only once it is
    whole, so order there is checked in simulation. The proof assumes at
    most two symbols between their pass-2 start and their first beat,
    which the assertion `a_out_upstream_bound` of `erd_top` checks in every
    top-level test. The new scan assertions `a_one_request_per_command`
    and `a_request_before_drop` are checked in simulation only, because
    the context proof reads the RTL with `SYNTHESIS` defined.
15. `make pnr` fails, because 8 of the 45 layouts are done. They are
    routed with no DRC violation, no unrouted net and no negative slack at
    WC or BC: the whole resampler (`erd_rsmp_own`, `erd_rsmp_farrow`, `erd_rsmp_hb`, `erd_rsmp_nco`, `erd_rsmp_rot`), `erd_che_own` with its 14 macros, `erd_acq_scan` and `erd_acq_corr_own` (table in `syn/README.rst`). Detailed routing costs
    about 4 CPU-minutes per 1,000 cells here, so the whole 2K-maximum build
    needs some 30 CPU-hours of it. `erd_che_fir` was killed for memory in
    its router's second iteration (10.4 GB, 3,391 violations at 60 % after
    6,304 after the first), and `erd_eqz` reached detailed routing twice
    without finishing. The other pieces reached floorplan with their macros
    placed, or were not started where their RTL changed in this release.
    The flow takes every piece of the 2K-maximum build (51 pieces in 45
    layouts), and `make pnr-equiv` proves all 13 own-logic pieces equal to
    their units. The wiring between pieces and the clock tree above them
    are not laid out, every piece port takes the full 625 ps budget, and
    feed-through nets of the own-logic pieces become buffers (5,668 of the
    6,907 cells of `erd_top_own`). The 2K-maximum netlist (576,728 cells,
    118 macros, synthesized before this release's last RTL changes) leaves
    reset with every control output known from an all-X start in Icarus
    (`make gate-top2k`, `gate_reset_2k`), and the `erd_out` netlist matches
    its RTL on every clock (`make gate-lockstep`). The cold start on the
    2K-maximum netlist (`gate_cold_2k`) now builds in about 42 minutes, but
    it runs at about 106 clocks per CPU-second, so its 1.5 million clocks
    need about four CPU-hours. It was stopped at about 410,000 clocks, with
    no error and no symbol out yet.
16. Timing before placement is met at the slow corner (`make synth`,
    +755 ps), including the wide products of the Farrow interpolator, the
    blind-detection decision and the channel-delay weights, the delay-step
    compares and the SCO seed reciprocal. After placement it is shown only
    for the routed pieces of known issue 15.
17. The trace of the SCO loop (`+SCO_TRACE`) is bound into the full-top
    builds only, not into the acquisition assembly.
18. Stuffs of 2 and 3 samples (`cg_slip`) are excluded from the CI
    coverage, because the CI tests move the window earlier only by one
    sample (the slip case) or by four (the guard change). Slips of 1 to 4
    samples and stuffs of 1 and 4 are reached in CI.
19. The three architecture changes of the release before (DC-4 to DC-6 in
    the design review document), the output purge, the drain that flushes
    before the fourth data symbol and the dropout watch of a warm sleep
    were reviewed by reading only. Of the findings, DC-R6, DC-R9, DC-R10 and
    DC-R12 are fixed, each with a test that fails on the old behaviour
    (`out_unit_purge_race`, `top_sleep_burst_end_2k`, `trk_drift` and
    `top_delay_step_small_2k`, `plt_seed_stale`). DC-R8 is stated in the
    interface instead of fixed, and DC-R13 is covered by
    `top_sco_start_static_2k_ci`. DC-R7 and DC-R11 are not fixed. A park
    whose input stops before its second boundary still flushes the held
    symbols, where a sleep now drains them (`top_scan_park_stop_2k`).
20. `.ci/run` spends 113.3 CPU-minutes of its 150 and took 39 minutes on 8
    cores loaded by other runs. No run was pinned to two cores, so the
    90-minute aim on two cores is not shown. A first run of the same code
    with the machine at a load of 20 failed only because the sleep proof
    (`erd_acq_sleep`) reached its 1,200-second wall-clock limit after 244
    CPU-seconds. On its own it passes in about 340 seconds.
21. `make accept` ran 82 of its 132 tests on this design: every test of the
    paths this release changed (sleep, slips, delay steps, SCO cold starts,
    scan and restart commits), the 2K blind detection, pilot patterns,
    integer offsets, tracking in 2K and 4K, `big_cold_8k` and the 22 seeds
    of the register unit test. All passed but `top_delay_step_alias_2k`
    (known issue 6) and `top_mode_change` (known issue 22). The run was cut
    to these tests for time. Not run on this design: the 300 timing trials
    on the full top and on the acquisition assembly, the other 8K cases, the
    SCO sweep at 10 and 50 ppm and in Jakes fading, `top_sco_2k_*`, the
    four-branch cases and the blind detection of 4K and 8K. Their figures
    above are earlier ones.
22. `top_mode_change` (accept, known failure) fails the per-carrier CSI
    check on the two symbols output after the guard-change commit (sent 28
    and 29). Their CSI averages 35.37 on both, where the model gives 27.65
    and 23.96, with a correlation of 0.12 and 0.07, while their MER is within
    0.8 dB of the genie. The test passed in the acceptance run of the release
    before, which used the testbench before the per-carrier CSI check and
    the receiver-view CSI model. It fails in the same way on the RTL of the
    release before with today's testbench, so it does not come from this
    release's RTL changes. Whether the design or the model is wrong there
    has not been traced, so these symbols may carry wrong CSI.
