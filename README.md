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
| Cyclic-prefix ML timing metric with recursive sums, fine timing over L symbols, fractional CFO by CORDIC | built |
| Blind detection of all twelve mode and guard pairs (four in the 2K build), tracking monitor | built |
| Cold acquisition: timing, fractional, integer (±32 carriers, continual-pilot correlation), pilot phase, fractional again, then tracking and lock | built |
| Symbol timer, warm verify, input dropout recovery, drift past the guard, loss of lock and mode change recovery | built |
| Sleep and wake with drain passes, SRAM retention or power-off in pipeline order | built |
| Two scan context slots, park and restore, tuner handshake with timeout | built, unit-tested only |
| Memory-based 2K/4K/8K FFT, radix-4 with a final radix-2 stage, block floating point, three rotating buffers, 2K window deferral after a size change | built, own testbench |
| Pilot extraction, PRBS reference, CPE with window-shift ramp, sub-band continual-pilot correlation | built |
| Least-squares pilot-phase fits, SCO estimator with programmable F and M and histogram mode, CFO and SCO PI loops with two gears, window drift management | built, own testbench |
| LS channel estimate, time interpolation over four symbols, polyphase frequency FIR with run-time sets, channel delay estimate | built |
| Zero forcing by Newton-Raphson reciprocal, rounded 8-bit CSI | built |
| Three-symbol parity-banked delay, output framing, one-symbol buffer, whole-symbol drop with flag | built |
| APB4 registers, shadow and committed banks, double-banked carrier map, epochs, W1C interrupts, twelve event counters | built |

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
the OpenROAD flow and reports timing at the slow corner.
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
| `syn/` | elaboration check, synthesis configuration, constraints and timing scripts |
| `formal/`, `cov/` | proofs, coverage scripts and exclusions |

## Measured results

Figures from `make test` (test name in brackets), `make accept` (marked
accept), `make formal`, `make mutants`, `make coverage` and `make synth`. The
targets are the customer's requirements.

FIGURES_TABLE

The MER reference is a floating-point receiver with the true timing, CFO
and SCO that estimates the channel from the pilots as the block does. The SCO
residual is the RMS of `SCO_EST` against the true ratio, read once per symbol
over 32 symbols after 80 symbols of tracking, with F = 8 and M = 2 for AWGN.

## Known issues

Tests that fail stay in the suite and are listed in `dv/known_failures.txt`.

KNOWN_ISSUES
