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
               +------+   cpe    +-----+  pilots  +-----+   |   +-----+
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
| Cold acquisition: timing, fractional, integer (±32 carriers, continual-pilot correlation), pilot phase, fractional again, then tracking and lock | built |
| Symbol timer, warm verify, input dropout recovery, drift past the guard, loss of lock and mode change recovery | built |
| Sleep and wake with drain passes, SRAM retention or power-off in pipeline order | built |
| Two scan context slots, park and restore, tuner handshake with timeout | built, top-level and four-branch tests |
| Memory-based 2K/4K/8K FFT, radix-4 with a final radix-2 stage, block floating point, three rotating buffers, 2K window deferral after a size change | built, own testbench |
| Pilot extraction, PRBS reference, CPE with window-shift ramp, sub-band continual-pilot correlation | built |
| Least-squares pilot-phase fits, SCO estimator with programmable F and M and histogram mode, CFO and SCO PI loops with two gears, window drift management | built, own testbench |
| LS channel estimate, time interpolation over four symbols, polyphase frequency FIR with run-time sets, channel delay estimate, every scattered-pilot pattern with shift 1 to 4 | built |
| Zero forcing by Newton-Raphson reciprocal, rounded 8-bit CSI | built |
| Three-symbol parity-banked delay, output framing, one-symbol store-and-forward buffer, whole-symbol drop with flag | built |
| APB4 registers, shadow and committed banks, double-banked carrier map, epochs, restart commits that drain under the old bank, W1C interrupts, twelve event counters | built |

## Running

The test command is `.ci/run`. It installs NumPy and SciPy with pip and runs
these targets:

```
make lint       # Verilator -Wall and slang, full and 2K-maximum builds
make elab       # Yosys reads the whole design, no latch, loop, undriven or multiply driven net
make test       # unit, FFT, tracking and top-level tests, assertions on
make formal     # SymbiYosys proofs and Verilator runs of the same properties
make mutants    # the 30 deliberate one-line faults of dv/mutants/mutants.tsv
make coverage   # line and branch coverage of rtl/ over every simulator test
```

CI runs the tests once, with `BUILD=build/cov COVERAGE=1`, and then
`make cov-report` reads the coverage of that run. `make coverage` alone runs
the tests again for coverage.

The timing-acquisition trials run on a smaller assembly of the full build
(`dv/top/erd_acq_path.sv`) that holds the resampler, synchronizer, registers
and SRAM power control of `erd_top` and stops each trial at the timing
decision. `make acq-agree` runs the first ten seeds of GI 1/32 and 1/16 on it and on
the full top and compares the two (see the verification document).

Every recipe line runs under `dv/cpu_shell.sh`, which appends its target and
wall, user and system seconds to `$(BUILD)/cpu.log`. The test summary shows
each test's CPU seconds, and `dv/cpu_report.py build/cov/cpu.log` sums a run
by stage (lint and elaboration, simulator builds, case generation, tests,
formal, mutants) and lists the largest targets. `.ci/run` starts both logs
afresh and ends with that table for `build/cpu.log` and `build/cov/cpu.log`.

Outside CI, `make accept` runs the long acceptance cases (8K tracking, the
SCO sweep, 8K MER at 200 ppm, blind starts of all twelve pairs, 8K mode
changes, sleep and dropout, the 300 timing trials on the full top
(`acc_acq_4k_guard0/1/2`) and the full four-branch scan (`multi_scan_2k`)),
and `make synth` synthesizes the full build with
the OpenROAD flow and reports timing at the slow corner. `make pnr` lays out
the 2K-maximum build in pieces (see `syn/README.rst`), and `make gate` and
`make gate-top` simulate synthesized netlists in Icarus Verilog from an all-X
start.
Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, Python 3 and
GNU make must be on the path. Tests listed in `dv/known_failures.txt` are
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

Figures from `make test` (test name in brackets), `make accept` (marked
accept), `make formal`, `make mutants`, `make coverage` and `make synth`. The
targets are the customer's requirements.

| Figure | Measured | Target |
| --- | --- | --- |
| Equalized MER, 2K, 25 dB AWGN, 16-QAM, 20-sample offset, CFO 2.45 carriers (`top_cold_2k`) | 23.53 dB, genie-synchronized reference 23.65 dB | within 1 dB of the reference |
| Equalized MER, 4K GI 1/8 and 8K GI 1/16, 25 dB (`big_cold_4k`, `big_cold_8k`) | 4K 23.64 dB against 23.67 dB, 8K 23.61 dB against 23.66 dB | within 1 dB |
| Equalized MER, 2K, 30 dB, 64-QAM, random backpressure (`top_backpressure`) | 28.52 dB, reference 28.70 dB | within 1 dB |
| Equalized MER at 25 dB with 200 ppm SCO, after 80 symbols of tracking at F/M = 8/2 (`top_slip_200ppm_slow`, `top_slip_200ppm_fast`) | −200 ppm 23.60 dB, +200 ppm 23.56 dB, reference 23.74 and 23.70 dB | within 1 dB |
| Integer CFO −32 to +32 carriers (`top_int_offset_*`) and all four pilot phases (`top_sp_phase_*`) | all acquired, MER within 0.39 dB of the reference | acquired, MER within 1 dB |
| Timing acquisition, 4K, 10 dB, 16-QAM, 20-sample offset, 100 trials on the full top (`acc_acq_4k_guard0/1/2`, accept, measured when the trials ran on the full top in `make test`, on the design before the low-passed timing metric) | 94 % (GI 1/32), 97 % (GI 1/16), 97 % (GI 1/8) | at least 90 % |
| The same trials on the acquisition assembly (`top_acq_4k_guard0/1/2`) | 94 % (GI 1/32), 97 % (GI 1/16), 97 % (GI 1/8), run on the final design outside `.ci/run` with the same make targets | at least 90 % |
| Frequency tracking from 100 Hz at 10 dB (`top_track_2k`, `top_track_4k`) | 0.14 Hz after 100 symbols (2K), 0.41 Hz after 50 (4K), 0.27 Hz after 25 (8K, `top_track_8k`, accept, on an earlier design) | 2 Hz or less |
| SCO residual at 25 dB with the reset gains, 2K, F/M = 1/30 in AWGN (GI 1/32) and 63/2 in the 5.2 µs exponential channel (GI 1/4), from the fit-driven loop through the first batch update (`top_sco_2k_awgn_p200`, `_m200`, `top_sco_2k_static_m200`, `top_sco_2k_jakes_p200`) | +200 ppm 0.212, −200 ppm 0.084 ppm RMS in AWGN, quasi-static −200 ppm 0.679 ppm RMS. Jakes at fmTU = 0.015 +200 ppm 114.8 ppm RMS (known failure). In the `erd_trk` testbench (`trk_sco_switch`) worst 0.29 ppm at 1/30 and 0.13 ppm at 63/2 across the first batch update | 2 ppm RMS or less |
| Warm start, symbol periods from input resuming to the first data window (`top_sleep_ret_2k`, `top_sleep_off_2k`, `top_dropout`; 8K `acc_sleep_ret_8k`, `acc_dropout_8k`, accept) | 2.60 after sleep with retention or power-off, 2.16 after a dropout; 8K 2.53 after sleep, 3.03 after a dropout | 4 or less |
| Wake with drift beyond the guard (`top_wake_drift_2k`) | two failed verifications, `WARM_FAIL`, cold start locked again, MER 23.38 dB against 23.61 dB | recovered without firmware |
| 8K drain at sleep with a sink taking one beat per 8 clocks, with `PWR_OFF` (`top_drain_slow_8k`) and with retention (`acc_drain_slow_ret_8k`, accept) | both: 4 symbols drained, none dropped, group 4 asked to sleep once, with every drained symbol out whole and no beat after, asleep 367,382 clocks after the request | no drop, every drained symbol out before group 4 sleeps |
| `CTRL.SLEEP` written at every clock from 1 before a 2K GI 1/32 boundary to 4 after it and from 4 before its window start to 1 after it (`top_sleep_race_2k`) | 12 sleeps at 12 distinct offsets (2 at or before the boundary, 9 inside the 896-clock interval, 1 after the window start), each asleep and tracking again, no assertion | every sleep completes, no window opened asleep |
| Blind detection, 2K build, four guards (`top_blind_2k_g0` to `g3`), all twelve pairs on the full build (`acc_blind_*`, accept) | all detected, MER within 0.12 dB (2K build) and 0.23 dB (full build) of the reference | detected |
| Transmitter mode change in automatic mode: 2K guard 1/32 to 1/8 (`top_auto_guard_2k`, `top_auto_guard_early_2k`), 2K to 8K and 8K guard 1/4 to 1/32 (`acc_auto_mode_2k8k`, `acc_auto_guard_8k`, accept) | no symbol under the wrong mode, LOCK_LOST counted, 19, 19, 15 and 9 symbols in the new mode at 23.64, 23.63, 29.50 and 23.47 dB against 23.77, 23.72, 29.65 and 23.57 dB | recovered without firmware |
| Bandwidth change 8, 7, 6 MHz under traffic with restart commits (`top_bandwidth_2k`) | each epoch locks, held symbols drain under the old epoch, MER 23.40, 24.02, 24.70 dB against the model's 23.19, 23.76, 24.84 dB | every symbol correct under its epoch |
| Restart commit of the carrier map, the boost and the pilot pattern mid-stream (`top_restart_map_2k`, `top_restart_boost_2k`, `top_restart_pilot_2k`) | held symbols drained under the old bank, MAP write refused during the drain, relock, MER 23.41 and 23.37 dB against 23.07 dB, pilot pattern 23.42 dB against 23.11 dB | every symbol correct under its epoch |
| Commit with its access phase in the boundary clock, one clock before and one after (`top_commit_boundary_2k`) | taken at that boundary in the first two cases and at the next one in the third | as the commit rules say |
| Front-end DC offset of 5 % of full scale (`top_dc_offset`) | every symbol within 1 dB of the reference from input sample 97,192, MER 23.59 dB against 23.70 dB from sample 163,840 | settles |
| Four branches, Rayleigh channels with the 5.2 µs profile, maximum-ratio combining (`multi_mrc_2k`) | combined 27.48 dB, combined reference 27.97 dB, best branch 14.36 dB | at least 6 dB over the best branch, within 1 dB of the combined reference |
| Background scan on one branch (`top_scan_2k`, `top_scan_late_ack_2k`, `top_scan_auto_2k`, `top_scan_timeout_2k`, `top_scan_refuse_2k`, `top_scan_park_early_2k`) | 4 held symbols out before the retune request, scanned channel CFO_EST −3.300 carriers (true −3.300), TIMING_EST 0.02 samples off, SCO_EST −12.22 ppm (true −12.00), first restored symbol 3.85 symbol periods after input resumed (3.90 with the acknowledge 147,456 clocks late), `GAP` and the index counting the gap, nothing of the scanned channel after the restore, live MER 23.47 dB against 23.56 dB, every refusal and the timeout as specified | restored service only, correct estimates |
| Four branches, one parks, scans a second channel and restores (`multi_scan_2k`, accept, run with `make test` before it moved there) | branches 0, 2 and 3 bit-identical to a run without the scan (92,124 beats each), scanned channel locked after 25.3 symbol periods with CFO_EST −4.3007 carriers (true −4.3) and TIMING_EST exact, `ACQ_STATE` 1 to 8 and the slot valid in all 565 reads while parked, restored window 3.46 periods after the tuner came back with `GAP` and the index counting the gap, combined 28.27 dB against the model's 28.65 dB, the other three during the scan 26.70 dB against 26.97 dB | other branches unaffected, within 1 dB of the model |
| FFT SQNR against NumPy, 16-QAM OFDM, worst of 20 windows (`fft_sqnr_2k/4k/8k`) | 69.5, 68.8, 68.7 dB | 60 dB or better |
| FFT SQNR, bin-centred tone and impulse (`fft_sqnr_tone_*`) | 72.4, 71.4, 74.2 dB | 60 dB or better |
| FFT SQNR, tone between bins, worst of 6 windows (`fft_sqnr_offtone_*`) | 61.1, 60.1, 55.8 dB, where no 16-bit output can exceed 64.7, 61.8 and 58.5 dB (`dv/fft/offtone_bound.py`) | 60 dB or better (8K missed) |
| FFT clocks from last sample to result, 2K/4K/8K (`fft_stream_*`) | 3,155, 6,227, 14,432 | within one symbol |
| Resampler outputs over one 8K symbol at ±200 ppm (`rsmp_count_plus/minus`) | 10,240, ideal 10,240.05 and 10,239.95 | within one sample |
| Derotator (`rsmp_derot`) | spurious-free range 109.8 dB, worst error 1.01 LSB | 32-bit phase, 16-bit sine and cosine |
| Noise-only symbol pairs passing the default lock test, 20,000 per mode (`plt_margins`) | none in 2K, 4K or 8K | at most 1 in 1,000 |
| Scattered-pilot patterns 4/1, 8/2, 16/4, 2K cold start (`top_pilot_dense_2k`, `top_pilot_8_2_2k`, `top_pilot_16_4_2k`), 8K 4/1 (`acc_pilot_dense_8k`, accept, one run) | 23.70 against 23.89, 23.55 against 23.66, 23.83 against 23.95 dB, 8K 23.76 against 23.83 dB | within 1 dB |
| Slips at 200 ppm with pilot spacings 8 and 16 (`top_slip_pilot_8_2_2k` at −200 ppm, `top_slip_pilot_16_4_2k` at +200 ppm) | −200 ppm with 8/2 23.69 dB against 23.82 dB, +200 ppm with 16/4 23.54 dB against 23.66 dB, 3 slips each, 2 of them with output on both sides | within 1 dB, slips with output on both sides |
| `DELAY_EST` against the true delay of a single path, every guard, 2K, 4K and 8K, every pilot shift (`che_unit_2k`, `che_unit_8k`, `che_unit_*_shift*`) | at worst 0.4/256 (2K) and 0.7/256 (4K and 8K) sample with spacing 12, 0.6/256 with spacing 8 and 0.5/256 with spacing 16 | the specification's origin at the end of the guard |
| CSI per carrier against the model, quasi-static multipath (`top_sco_2k_static_m200`) | lowest symbol 0.9988, mean 0.9993 over 96 symbols, at most 0.9796 against the model shifted by 1 to 3 carriers | correlation 0.95, best at no carrier shift |
| Line and branch coverage of `rtl/` over the passing tests (`make cov-report` on the data of the `.ci/run` above) | 98.0 % and 97.5 %, every cover bin hit or excluded with a reason | 90 % |
| Formal proofs (`make formal`) | 15 of 15 pass: commit atomicity (k-induction, depth 4), power handshake with sleep at the 4,096-clock timeout and the output group held until the output buffer is empty (k-induction, depth 12), output stream (k-induction, depth 6), context restore (pdr) and whole-symbol output order with a free flush in a small build (k-induction, depth 1) unbounded, output admission at the real sizes bounded at 16 clocks, two covers, and the seven Verilator runs of the same properties | all pass |
| Mutants (`make mutants`) | 28 of 30 killed, 2 waived as equivalent (m25 proved by eqy in the small build, m29). Rows whose lines moved follow their text, and the two coefficient-store rows whose lines were rewritten were drawn again | every survivor explained |
| Synthesis, full build, slow corner before placement (`make synth`, on the design before this release's last changes, see the known issues) | 566,444 cells, 198 macros, worst setup slack +783 ps at 3.125 ns | no negative slack |
| `.ci/run` on this 8-core machine, clean clone, before the last fixes of the acquisition assembly, the timing metric and the coverage exclusions (one run, a layout and other runs alongside) | 60 minutes, 400 CPU-minutes: 157 tests pass, 4 known failures, 4 failures since fixed or listed (the 300 trials, which stopped at an unconnected assembly port, and the shortened scan case), 15 of 15 formal checks, 28 mutants killed and 2 waived | half an hour, and 90 minutes on 2 cores |

The accept figures (marked accept) were measured on earlier designs, as
their rows say, and `make accept` has not been run on this one.

The MER reference is a floating-point receiver with the true timing, CFO
and SCO that estimates the channel from the pilots as the block does. The SCO
residual is the RMS of `SCO_EST` against the true ratio, read once per symbol
from the fit-driven loop through the first batch update (symbols 100 to 260
of tracking at F/M = 1/30, 60 to 160 at 63/2).

## Known issues

Tests that fail stay in the suite and are listed in `dv/known_failures.txt`.

1. Cold start at ±200 ppm: until the SCO loop's first updates the
   uncorrected drift turns the pilots that the time interpolation combines
   by more than a radian at the band edges, so the first output symbols
   match no transmitted symbol. `top_sco_start_2k_p200` and `_m200` (known
   failures) accept no unmatched symbol and check the MER of every output
   symbol from the first one, so they fail until output after a cold start
   is held or the loop is seeded. A hold that dropped whole symbols until
   the first small SCO update was tried and left out, because it held
   output past the point where `top_sleep_ret_2k` requests sleep. The
   interface document does not yet say when output starts after a cold
   start, a warm start or a restore.
2. Fine timing at 200 ppm: in the correlator's unit test at +200 ppm in 8K
   GI 1/4 (`cpc_8k_g4_p200`, known failure) the fine timing is 8 samples
   off where 6.1 is allowed, because the full-band timing metric is weak at
   that offset. Taking coarse and fine timing from the low-passed products
   brought it to 1 sample, but the broader peak put one trial in six of the
   4K GI 1/32 acquisition target a sample off (50 of 60 acquired), so that
   change was taken back. The timing over L symbols still does not account
   for the drift it averages.
3. 8K guard 1/4 at +200 ppm and 10 dB from cold start
   (`top_track_8k_g4_200ppm`, accept) has not been run since the SCO gains
   got their new reset values (KP, KI = 3/4, 1/16 on the fit error and 1/2,
   1/16 on the batch error in every mode). With the old reset gains it
   reached tracking and slipped, but none of its 25 scored symbols matched
   a transmitted symbol.
4. The SCO target in Jakes fading is missed. `top_sco_2k_jakes_p200`
   (known failure, 2K GI 1/4, +200 ppm, 25 dB, exponential 5.2 µs profile
   at fmTU = 0.015, F/M = 63/2, reset gains) ends with `SCO_EST` about
   109 ppm from the truth, 114.8 ppm RMS over its window, with 32 slips.
   The quasi-static case with the same settings passes at 0.68 ppm RMS, and
   the `erd_trk` testbench holds the loop within 0.13 ppm across the first
   batch update at 63/2 with three Doppler taps (`trk_sco_switch`), so the
   loss comes from the top-level path (most likely the fit error of
   pilots four symbols apart under Doppler). The `acc_sco_*` sweep has not
   been run.
5. The FFT misses 60 dB SQNR on a full-scale tone between two bins in 8K
   (55.8 dB, `fft_sqnr_offtone_8k`, known failure). Rounding the exact
   spectrum of those windows once to 16-bit mantissas with the best common
   exponent gives 58.5 dB, so no 16-bit output can pass this case, and the
   design is 2.7 dB below that bound. The 4K case passes with 60.1 dB
   against a bound of 61.8 dB.
6. The park placement test (`acc_park_race_2k`, accept, known failure)
   stops after its first write. A park placed in the clock of a boundary
   drained and raised the retune request, but a second request followed
   264 clocks after the first, and slot 0 was no longer valid when the
   test came to restore it. No `SCAN` write of the testbench lies in
   between, and the cause (testbench or design) has not been found. The
   restore placement test (`acc_restore_race_2k`, accept) has not been
   run.
7. The restart-commit placement test (`acc_commit_race_2k`, accept, known
   failure) places 8 commits that flip `MODE.AUTO`, each about two symbol
   periods after the branch reached tracking. Every commit is taken and
   the branch relocks each time, but after 2 of the 8 (access phase in the
   boundary clock and one clock after it) the three drained symbols come
   out at about −7 dB MER, the first with `GAP` and matching no
   transmitted symbol. They are the first data symbols after the cold
   start before. Whether the design or the model of the test is wrong for
   a drain that early in tracking has not been found.
8. `top_sleep_race_2k` places `CTRL.SLEEP` at each clock from 1 before a
   2K GI 1/32 boundary to 4 after it and from 4 before the window start to
   1 after it, 12 of the 898 clocks from the boundary to just past the
   window start. Every clock of that interval would need about 900 sleeps
   of about 7 symbol periods each. The sequencer decides on the registered
   window plan, which does not change between the two edges.
9. `cfg_unit` passes on its fixed seed, but with 6 of 22 other seeds it
   reads a `MAP` word that differs from its model (seed 9: 0x820 reads
   0x1786 where the model expects 0). Whether the bench or the map RAM is
   wrong has not been found.
10. The whole-symbol order proof of `erd_out` holds in a small build (7, 11
   and 15 carriers, a 16-word buffer). At the real carrier counts the
   bounded run sees no output, because a symbol leaves only once it is
   whole, so order there is checked in simulation. The proof assumes at
   most two symbols between their pass-2 start and their first beat. The
   assertion `a_out_upstream_bound` of `erd_top` checks that bound in every
   top-level test, and it is not proved.
11. `make pnr` has routed one piece so far. `make pnr-size` splits the
    2K-maximum build into 46 pieces of at most 40,000 generic gates (listed
    in `syn/README.rst`). `erd_out` is routed with no DRC violation and no
    unrouted net, +1,293.6 ps setup slack at WC and +12.8 ps hold slack at
    BC. Seven more can go through the flow today (`erd_sbm`, `erd_cfg`,
    `erd_eqz` and the four large `erd_rsmp` stages). `erd_cfg` reached
    global routing with +453 ps setup slack at WC, and its process was then
    killed from outside the flow, for a reason not found. The others must wait,
    because the flow sets no parameters on a piece below a split unit and
    cannot yet take child pieces as blocks for the 12 own-logic pieces. No
    top-level test runs on a netlist. `make gate` runs one 2K symbol through
    the `erd_out` netlist, and `make gate-top` checks reset, an APB read and
    power-up of the full-build netlist only.
12. The synthesis figures come from an older design. The split `erd_cfg`,
    the pilot grid sized for every pilot shift
    (three times the old grid), the wider FFT lanes, the delay unit for
    every spacing and the SCO error switch have not been synthesized.
13. Some pipeline stages multiply wider than 16 × 16 (up to 22 × 17 in the
    Farrow interpolator, 17 × 18 in the blind-detection decision and 16 × 19
    in the channel-delay weights). The last has not been timed.
14. The cover points have no bin for slips and stuffs by size, because
    neither the size nor the direction of a window shift is visible at the
    ports. No test raises `DRIFT`, `INT_FAIL` or `MODE_CHANGE`, so those
    three event bins are excluded with that reason in `cov/exclusions.txt`.
15. The acceptance run (`make accept`) has not been made on this design.
    The accept figures in the table above come from earlier designs or
    from the test runs named beside them.
16. `.ci/run` is above both time aims. Its one run on the final design
    before the last fixes (a clean clone on this 8-core machine, with a
    layout on two of the cores and other test runs alongside for part of
    it) took 60 minutes and 400 CPU-minutes: tests 290, simulator builds
    43, mutants 27, case generation 21, formal 8 and the rest 12. The run
    has not been made pinned to two cores, where that much work would take
    more than three hours. What was cut (the timing trials on the
    acquisition assembly, the shorter four-branch scan case, six output
    groups per simulator build, SciPy's Bessel function in the generator,
    module-level waits in the testbench) was more than taken up by the new
    SCO, pilot, slip and race tests. The largest items left are the
    top-level tests, whose profile shows Verilator's assertion control at
    about 15 % and the three twiddle ROMs of the FFT at about 7 % each.
17. The shortened four-branch scan case (`multi_scan_short_2k`, known
    failure) runs out of stimulus. The scanned channel locks 32.01 symbol
    periods after the retune, just past the test's bound of 32, the read
    that first sees `LOCK` shows `ACQ_STATE` 9 where the test expects 8, and
    the 56-symbol stream ends before the restore completes, so the watchdog
    expires. The other three branches stay bit-identical to the run without
    the scan. The 80-symbol case (`multi_scan_2k`, accept) passed on the
    design before the SCO and pilot changes and has not been run since.
