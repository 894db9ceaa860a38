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
| Two scan context slots, park and restore, tuner handshake with timeout | built, top-level and four-branch tests (see known issues) |
| Memory-based 2K/4K/8K FFT, radix-4 with a final radix-2 stage, block floating point, three rotating buffers, 2K window deferral after a size change | built, own testbench |
| Pilot extraction, PRBS reference, CPE with window-shift ramp, sub-band continual-pilot correlation | built |
| Least-squares pilot-phase fits, SCO estimator with programmable F and M and histogram mode, CFO and SCO PI loops with two gears, window drift management | built, own testbench |
| LS channel estimate, time interpolation over four symbols, polyphase frequency FIR with run-time sets, channel delay estimate | built |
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

Outside CI, `make accept` runs the long acceptance cases (8K tracking, the
SCO sweep, 8K MER at 200 ppm, blind starts of all twelve pairs, 8K mode
changes, sleep and dropout), and `make synth` synthesizes the full build with
the OpenROAD flow and reports timing at the slow corner. `make pnr` lays out
the 2K-maximum build unit by unit (see `syn/README.rst`), and `make gate` and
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
| Equalized MER at 25 dB with 200 ppm SCO, after 80 symbols of tracking (`top_slip_200ppm_slow`, `top_slip_200ppm_fast`) | −200 ppm 23.58 dB, +200 ppm 23.56 dB, reference 23.74 and 23.70 dB | within 1 dB |
| Integer CFO −32 to +32 carriers (`top_int_offset_*`) and all four pilot phases (`top_sp_phase_*`) | all acquired, MER within 0.39 dB of the reference | acquired, MER within 1 dB |
| Timing acquisition, 4K, 10 dB, 16-QAM, 20-sample offset, 100 trials (`top_acq_4k_guard0/1/2`) | 94 % (GI 1/32), 97 % (GI 1/16), 97 % (GI 1/8) | at least 90 % |
| Frequency tracking from 100 Hz at 10 dB (`top_track_2k`, `top_track_4k`) | 0.14 Hz after 100 symbols (2K), 0.41 Hz after 50 (4K). 8K (`top_track_8k`, accept) not run on the final design | 2 Hz or less |
| SCO residual at 25 dB, 2K GI 1/4, F/M = 8/2 (`top_sco_2k_awgn_p200`, `_m200`, `top_sco_2k_static_m200`) | +200 ppm 0.114, −200 ppm 0.050, quasi-static −200 ppm 0.104 ppm RMS. The 10 and 50 ppm and Jakes cases (`acc_sco_*`, accept) not run on the final design | 2 ppm RMS or less |
| Warm start, symbol periods from input resuming to the first data window (`top_sleep_ret_2k`, `top_sleep_off_2k`, `top_dropout`) | 2.60 after sleep with retention or power-off, 2.16 after a dropout | 4 or less |
| Wake with drift beyond the guard (`top_wake_drift_2k`) | two failed verifications, `WARM_FAIL`, cold start locked again, MER 23.38 dB against 23.61 dB | recovered without firmware |
| 8K drain at sleep with a sink taking one beat per 8 clocks (`top_drain_slow_8k`) | 4 symbols drained, none dropped | no drop |
| Blind detection, 2K build, four guards (`top_blind_2k_g0` to `g3`), full build pairs in the correlator's unit test (`cpc_blind_*`) | all detected, MER within 0.12 dB of the reference | detected |
| Front-end DC offset of 5 % of full scale (`top_dc_offset`) | every symbol within 1 dB of the reference from input sample 97,192, MER 23.59 dB against 23.70 dB from sample 163,840 | settles |
| Four branches, Rayleigh channels with the 5.2 µs profile, maximum-ratio combining (`multi_mrc_2k`) | combined 27.40 dB, combined reference 27.97 dB, best branch 14.35 dB | at least 6 dB over the best branch, within 1 dB of the combined reference |
| FFT SQNR against NumPy, 16-QAM OFDM, worst of 20 windows (`fft_sqnr_2k/4k/8k`) | 68.5, 67.7, 67.8 dB | 60 dB or better |
| FFT SQNR, bin-centred tone and impulse (`fft_sqnr_tone_*`) | 73.1, 71.4, 73.7 dB | 60 dB or better |
| FFT SQNR, tone between bins (`fft_sqnr_offtone_*`) | 60.4, 59.3, 55.5 dB | 60 dB or better (4K and 8K missed) |
| FFT clocks from last sample to result, 2K/4K/8K (`fft_stream_*`) | 3,155, 6,227, 14,432 | within one symbol |
| Resampler outputs over one 8K symbol at ±200 ppm (`rsmp_count_plus/minus`) | 10,240, ideal 10,240.05 and 10,239.95 | within one sample |
| Derotator (`rsmp_derot`) | spurious-free range 109.8 dB, worst error 1.01 LSB | 32-bit phase, 16-bit sine and cosine |
| Line and branch coverage of `rtl/` over the passing tests (`make cov-report`) | 98.1 % and 97.4 % | 90 % |
| Formal proofs (`make formal`) | 12 of 12 pass: commit atomicity (k-induction, depth 4), power handshake with sleep at the 4,096-clock timeout (k-induction, depth 12), output stream (k-induction, depth 6) and context restore (pdr) unbounded, output order bounded at 16 clocks, and the six Verilator runs of the same properties | all pass |
| Mutants (`make mutants`) | 28 of 30 killed, 2 waived as equivalent (m25, m29). Five rows whose lines the rewritten units no longer hold left the table, and five more were drawn with a second seed | every survivor explained |
| Synthesis, full build, slow corner before placement (`make synth`) | 563,591 cells, 198 macros, worst setup slack +818 ps at 3.125 ns | no negative slack |
| `.ci/run` on this 8-core machine | the test stage took 48 minutes, of which half an hour went to a coverage build of the four-branch bench that is now built without coverage, formal 2 minutes and mutants 15 minutes. About an hour in all | half an hour |

The MER reference is a floating-point receiver with the true timing, CFO
and SCO that estimates the channel from the pilots as the block does. The SCO
residual is the RMS of `SCO_EST` against the true ratio, read once per symbol
over 32 symbols after 80 symbols of tracking, with F = 8 and M = 2 for AWGN.

## Known issues

Tests that fail stay in the suite and are listed in `dv/known_failures.txt`.

1. Scan contexts, the tuner handshake and the `SCAN` register are built and
   tested in the synchronizer's unit tests (`acq_2k_scan_restore`,
   `acq_2k_scan_warm_fail`, `acq_2k_scan_timeout`) and by the `erd_acq_ctx`
   proof, but no top-level test parks and restores a context. The
   four-branch bench has no scan case, so the other branches' outputs are
   not yet shown to be unaffected by a scan. After a restore `INT_EST` still
   shows the scanned channel's integer offset, and a restore written while
   asleep is ignored instead of refused.
2. Live reconfiguration is tested only as before: no top-level bandwidth
   change 8, 7, 6 MHz under traffic, no directed commit in the boundary clock
   (it is hit by chance at the top level and directed in `cfg_unit` and the
   `erd_acq` unit tests), and no restart commit of the map or the pilot
   pattern mid-stream. A restart commit flushes the held symbols instead of
   draining them under the old banks.
3. Cold start at 200 ppm: until the SCO loop's first update (four data
   symbols into tracking) the uncorrected drift turns the pilots that the
   time interpolation combines by more than a radian at the band edges, so
   the first five or six output symbols match no transmitted symbol. The
   200 ppm tests measure MER and the SCO residual after 80 symbols of
   tracking. In `top_slip_200ppm_fast` one slip during the pull-in is
   1.1 dB further below the genie than the symbols four away, against a
   1 dB allowance (known failure).
4. In automatic mode a transmitter guard change is caught by the lock test
   before the monitor, and the symbol whose pass 2 started two clocks before
   the lock-loss flush is still output under the old guard
   (`top_auto_guard_2k`, known failure). The three held symbols before the
   detection go out at low MER. When the change comes before lock
   (`top_auto_guard_early_2k`, known failure) acquisition restarts without
   any event, because loss of lock is only counted from the locked state.
5. With F = 5 to 8 and M > 2 the tracking unit also fits the first two
   symbols of a batch against the last two of the previous batch, which the
   specification does not provide (`trk_loops`, known failure).
6. 8K guard 1/4 at +200 ppm and 10 dB from cold start: the integer-CFO
   search fails four times and tracking is never reached
   (`top_track_8k_g4_200ppm`, accept, known failure). The SCO sweep with
   Jakes fading, the 8K MER at 200 ppm, the full-build blind starts and the
   8K mode changes of `make accept` were not run on the final design.
7. The FFT misses 60 dB SQNR on a full-scale tone between two bins in 4K
   (59.3 dB) and 8K (55.5 dB) (`fft_sqnr_offtone_4k/8k`, known failures). A
   single rounding of the exact 8K spectrum to 16-bit mantissas with one
   exponent already gives only 58.5 dB.
8. With two sub-bands in 2K the noise-only lock metric reaches 0.372 of the
   energy at its 99th percentile, above the 0.35 that `plt_margins` asks for
   (the lock threshold is 0.5). `plt_modes` fails one of 5,015 checks, an 8K
   noise-only CPE 13.6 LSB from the model where 4 LSB is allowed.
9. `erd_plt` has no flush input. After a flush it can still release an FFT
   buffer a clock late, which `erd_fft` now ignores in the clock after a
   flush. A flush that meets `erd_plt` in the middle of a job was not seen in
   any test but is not guarded against.
10. The architecture changes of this release (the per-symbol SCO error in
    gear 0, the 2K window deferral in the FFT, the estimator clear held to
    the end of a request) have not had a review of their own.
11. `erd_acq_seq.sv` (860 lines of logic) and `erd_acq.sv` (670) are past
    the 600-line guide.
12. The output-order proof is bounded at 16 clocks and never sees a whole
    symbol. Order, whole symbols and drops over many symbols are checked in
    simulation only. Several proved properties live only in the property
    modules under `formal/` and not as assertions inside the units.
13. `make pnr` has not been run. The synthesis timing uses ideal wires, and
    the full design is far above 40,000 cells, so layout will use the
    2K-maximum build.
14. Some pipeline stages multiply wider than 16 × 16 (up to 22 × 17 in the
    Farrow interpolator and 17 × 18 in the blind-detection decision).
    Synthesis meets timing with them.
15. `.ci/run` takes about an hour on this 8-core machine, against the
    half-hour aim. The 300 acquisition trials, the 200 ppm tests
    (about 6 million clocks each) and the mutants take most of it.
