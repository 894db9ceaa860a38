# Erding-OFDM receiver branch

`erd_top` is one antenna branch of a DVB-T/H-class OFDM inner receiver, written
in SystemVerilog for a single 320 MHz clock on ASAP7. It takes 12-bit I/Q from
the digital front end at twice the elementary rate, acquires symbol timing and
carrier frequency on its own, and delivers every OFDM symbol as a header beat
and its equalized carriers with channel state information. The chip carries
four instances, one per antenna.

```
               +------+  1x   +-----------------+ window+tag +---------+
 i_s_axis ---->| rsmp |------>| acq (cpc inside)|----------->|   fft   |
               +------+       +-----------------+            | 3 bufs  |
                  ^ freq, ratio                               +---------+
                  |                                  pass 1 |      | pass 2
               +------+   cpe    +-----+  pilots  +-----+   |   +-----+
               | trk  |<---------| plt |<---------+ che |   |   | sbm | 3-symbol delay
               +------+          +-----+--------->+-----+   |   +-----+
                                    ^  int, phase,   | H        | Y
                                    |  lock -> acq   v          v
                                    |              +-----+   +-----+
                                    +------------- | eqz |-->| out |--> o_m_axis
                                                   +-----+   +-----+
  cfg: APB4 registers, shadow and committed banks, carrier map, epochs, counters, o_irq
```

## Features

| Feature | State |
| --- | --- |
| DC removal, cubic Farrow resampler with NCO (two outputs per input slot), half-band 2:1, derotator, slip/stuff | built, unit-tested |
| Cyclic-prefix ML timing metric with recursive sums, fine timing over L symbols, fractional CFO by CORDIC | built |
| Cold acquisition: timing, fractional, integer (±32 carriers, continual-pilot correlation), pilot phase, fractional again, then tracking and lock | built, runs at the top level in 2K |
| Memory-based 2K/4K/8K FFT, radix-4 with a final radix-2 stage, block floating point, three rotating buffers | built, own testbench |
| Pilot extraction, PRBS reference, CPE with window-shift ramp, sub-band continual-pilot correlation | built |
| CFO PI loop, gear 0 | built |
| LS channel estimate, time interpolation over four symbols, polyphase frequency FIR with run-time sets | built |
| Zero forcing by Newton-Raphson reciprocal, 8-bit CSI | built |
| Three-symbol parity-banked delay, SRAM power-up sequencing | built |
| Output framing, one-symbol buffer, whole-symbol drop with flag | built |
| APB4 registers, shadow and committed banks, double-banked carrier map, epochs, W1C interrupts, counters | built |

The known-issues list below names what is not built yet.

## Running

The test command is `.ci/run`. It installs NumPy and SciPy with pip and runs
these targets:

```
make lint       # Verilator -Wall and slang, full and 2K-maximum builds
make elab       # Yosys reads the whole design, no latch, loop, undriven or multiply driven net
make test       # unit, FFT and top-level tests, assertions on
make formal     # SymbiYosys proofs and Verilator runs of the same properties
make mutants    # the 30 deliberate one-line faults of dv/mutants/mutants.tsv
make coverage   # line and branch coverage of rtl/ over every simulator test
```

`make synth` (outside CI) synthesizes the full build with the OpenROAD flow
and reports timing at the slow corner.
Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Python 3 and GNU make
must be on the path. Tests listed in `dv/known_failures.txt` are reported as
known failures and do not fail the run. `make test TESTS="name ..."` runs a
subset.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `rtl/erd_top.f` lists the whole design |
| `dv/` | testbenches: `fft/` (FFT), `top/` (block), `unit/` (units), `gen/` (NumPy generator and genie receiver), `tests/cases/` |
| `doc/` | `interface.rst` (ports and registers), `architecture.rst`, `verification.rst`, `design_review.rst` |
| `sw/erd_regs.h` | register header for firmware |
| `syn/` | elaboration check, synthesis configuration, constraints and timing scripts |
| `formal/`, `cov/` | proofs, coverage scripts and exclusions |

## Measured results

Figures from `make test` (test name in brackets), `make coverage`,
`make formal`, `make mutants` and `make synth`. The targets are the
customer's requirements.

| Figure | Measured | Target |
| --- | --- | --- |
| Equalized MER, 2K, 25 dB AWGN, 16-QAM, 20-sample offset, CFO 2.45 carriers (`top_cold_2k`) | 23.53 dB, genie-synchronized reference 23.65 dB | within 1 dB of the reference |
| Equalized MER, 4K GI 1/8, 25 dB, CFO 1.3 carriers (`big_cold_4k`) | 23.65 dB, reference 23.65 dB | within 1 dB |
| Equalized MER, 8K GI 1/16, 25 dB, CFO −2.45 carriers (`big_cold_8k`) | 23.62 dB, reference 23.63 dB | within 1 dB |
| Equalized MER, 2K, 30 dB, 64-QAM, random backpressure (`top_backpressure`) | 28.52 dB, reference 28.70 dB | within 1 dB |
| Integer CFO −32 to +32 carriers (`top_int_offset_*`) and all four pilot phases (`top_sp_phase_*`) | all acquired, MER within 0.4 dB of the reference | acquired, MER within 1 dB |
| Timing acquisition, 4K, 10 dB, 16-QAM, 20-sample offset, 100 trials (`top_acq_4k_guard0/1/2`) | 94 % (GI 1/32), 97 % (GI 1/16), 97 % (GI 1/8) | at least 90 % |
| Frequency tracking from 100 Hz at 10 dB, 2K, KP,KI = 1/16,1/32 (`top_track_2k`) | 0.88 Hz after 100 symbols | 2 Hz or less |
| FFT SQNR against NumPy, 16-QAM OFDM, worst of 20 windows (`fft_sqnr_2k/4k/8k`) | 68.5, 67.7, 67.8 dB | 60 dB or better |
| FFT SQNR, bin-centred tone and impulse (`fft_sqnr_tone_*`) | 73.1, 71.4, 73.7 dB | 60 dB or better |
| FFT SQNR, tone between bins (`fft_sqnr_offtone_*`) | 60.4, 59.2, 55.0 dB | 60 dB or better (4K and 8K missed) |
| FFT clocks from last sample to result, 2K/4K/8K (`fft_stream_*`) | 3,155, 6,227, 14,432 | within one symbol |
| Resampler outputs over one 8K symbol at ±200 ppm (`rsmp_count_plus/minus`) | 10,240, ideal 10,240.05 and 10,239.95 | within one sample |
| Line and branch coverage of `rtl/` over the passing tests | 98.3 % and 97.4 % | 90 % |
| Formal proofs | commit atomicity and power handshake unbounded, output stream unbounded, output order bounded at 16 clocks | all pass |
| Mutants | 28 of 30 killed, 2 waived as equivalent | every survivor explained |
| Synthesis, full build, slow corner before placement | 358,116 cells, 142 macros, worst setup slack +922 ps at 3.125 ns | no negative slack |

The MER reference is a floating-point receiver with the true timing, CFO
and SCO that estimates the channel from the pilots as the block does.

## Known issues

Tests of missing features stay in the suite and are listed in
`dv/known_failures.txt`.

1. The sampling-clock loop, gear 1 of the CFO loop, window drift management
   and the channel delay estimate are not built. The resampler runs at the
   nominal ratio, so the SCO tracking target and the MER target at 200 ppm
   are not met, and `top_slip_200ppm_slow` and `top_slip_200ppm_fast` fail.
2. Blind mode and guard detection, the tracking monitor and re-acquisition
   on a transmitter mode change are not built. Mode and guard come from
   `MODE`.
3. Sleep, wake and warm start, drain passes, SRAM retention and power-down,
   scan contexts and the tuner handshake are not built. Only the power-up
   sequence exists and `o_retune_req` stays low. The bounded context-restore
   proof is not run.
4. Input dropout detection and recovery, and recovery from drift past the
   guard, are not built (`top_dropout` fails). The `DROPOUT`, `DRIFT`,
   `MODE_CHANGE`, `SLIP` and `RETUNE_TIMEOUT` events are never raised.
5. The FFT misses 60 dB SQNR on a full-scale tone between two bins in 4K
   (59.2 dB) and 8K (55.0 dB) (`fft_sqnr_offtone_4k/8k`). Rounding the exact
   8K spectrum of that tone once to 16-bit mantissas with one exponent
   already gives only 58.5 dB, so the 16-bit output format limits this case.
6. With two sub-bands in 2K, the noise-only lock metric reaches 0.372 of the
   energy at its 99th percentile, above the 0.35 that `plt_margins` asks
   for (the lock threshold is 0.5). `plt_modes` fails one of 5,015 checks,
   an 8K noise-only CPE 13.6 LSB away from the model where 4 LSB is allowed.
   With untracked drift in 2K the two-sub-band CPE can be biased by several
   degrees.
7. A change from 8K to 2K drops one window if the 8K result is not released
   within about 2,000 clocks of its completion.
8. The output-order proof is bounded at 16 clocks and never sees a whole
   symbol, and the power proof uses a 16-clock acknowledge timeout instead
   of 4,096. Order, whole symbols and drops over many symbols are checked
   in simulation only.
9. Mutants m25 and m29 survive and are waived as equivalent, by argument
   rather than by an eqy proof.
10. A commit in the boundary clock is tested directly in the unit tests of
    `erd_acq` and `erd_cfg`, but only by chance at the top level, because
    the boundary is not visible at the ports.
11. `make pnr` has not been run. The synthesis timing uses ideal wires and
    the full design is far above 40,000 cells, so layout will use the
    2K-maximum build.
12. Some pipeline stages multiply wider than 16 × 16 (up to 22 × 17 in the
    Farrow interpolator). Synthesis meets timing with them.
13. The CSI reads 0.98 to 0.99 of the model because `erd_eqz` truncates it.
14. `erd_plt.sv` holds about 730 lines of logic, past the 600-line guide.
15. No test applies a front-end DC offset, so the settling of DC removal at
    the default pole of 2^−15 is not tested.
16. `.ci/run` took 37 and 40 minutes in two runs on this 8-core machine,
    each while a synthesis run shared it, against a half-hour aim. The 300 acquisition trials, the
    mutants and the coverage rerun take most of it.
17. Several proved properties live only in the property modules under
    `formal/`, which their Verilator runs check, and not yet as assertions
    inside `erd_cfg`, `erd_sbm_pwr` and `erd_out`.
18. Three units carry their own rotation CORDIC (`erd_rsmp_rot`,
    `erd_plt_rot`, `erd_che_rot`) where one shared module would do.
