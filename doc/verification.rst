Verification of erd_top
=======================

The top-level testbench drives ``erd_top`` only through its ports and checks it against a
floating-point model written from the specification. A NumPy transmitter and channel model
(``dv/gen/erd_gen.py``) writes a front-end stream and its ground truth into a case folder under
``build/gen/``. The SystemVerilog testbench (``dv/top/``) programs the block over APB, streams the
samples in, collects the output symbols and compares every symbol with what was transmitted.
The FFT has its own testbench in ``dv/fft/`` and the other blocks have unit testbenches under
``dv/unit/``. They are not described here.

Stimulus
--------

Each case is a JSON file in ``dv/tests/cases/`` with a readable name and a readable seed name
(the seed is the CRC-32 of that name). The generator builds DVB-T/H-class symbols at twice the
elementary rate by a 2N-point IFFT, so the stream is band-limited by construction. Scattered
pilots sit on carriers with k mod 12 = 3 (l mod 4), continual pilots come from
``carrier_map.json``, and every pilot is transmitted as boost times 2 (1/2 - w_k) from the PRBS
rule. Data carriers are Gray QPSK, 16-QAM or 64-QAM at unit average power.

The channel is applied in this order:

#. multipath, either a single tap or an exponential power-delay profile (5.2 us RMS by default,
   taps on the T/2 grid, truncated at six times the RMS delay), quasi-static or with a
   sum-of-sinusoids Jakes Doppler at a given fmTU;
#. CFO, given in carriers of the first mode or in Hz;
#. the receiver sampling clock, by windowed-sinc interpolation (64 taps, Kaiser) at
   2/T (1 + SCO), so a negative SCO is a slow receiver;
#. AWGN, where the SNR is Es/N0 of a unit-power data carrier;
#. scaling to the front-end level (-12 dBFS RMS by default) and 12-bit rounding, with clipped
   rails counted;
#. dropouts, given in 1x samples, which remove samples from the stream.

The carrier map was drawn once with a fixed seed: carriers 0 and K-1 plus 43, 87 and 175 further
positions for 2K, 4K and 8K, uniform without replacement. The rule is stored in the file, and
``erd_gen.py --write-carrier-map`` reproduces it. Firmware loads the three lists at map
addresses 0, 64 and 192 and sets CP_COUNT to 45, 89 and 177.

Genie receiver
--------------

The genie receiver is what the 1 dB MER target is measured against. It is a floating-point
receiver with the true timing, CFO and SCO, which still has to estimate the channel from the
pilots as the specification describes. ``dv/gen/genie.py`` interpolates the 12-bit stream back
onto the transmitter's T/2 grid, removes the CFO and takes a 2N-point FFT over the useful part
of each symbol, which gives the received carriers Y. The channel estimate then follows three
steps:

#. an LS estimate Y · sign(ref) / boost at every scattered pilot;
#. for every grid position k = 3m, linear interpolation in time between the two latest pilots
   four symbols apart, with weight 0, 1/4, 1/2 or 3/4 on the older one for a data symbol 0, 1,
   2 or 3 symbols before the newer one, and the latest pilot alone until two exist;
#. the polyphase frequency FIR of the interface specification with the coefficient set that
   firmware programs, carrier 3j + p from positions 3(j - 3 + tap), edge positions clamped to
   the band.

Each data carrier is then divided by its estimate. For a flat channel ``genie.py`` also predicts
this MER: zero forcing adds noise/|H|^2, and the estimate adds that times its own noise gain
(the sum of squared time and FIR weights) over boost^2. The receiver with the true channel
(perfect CSI) is kept as a second figure. It is about 1.5 dB better in AWGN and is not a pass
criterion.

The testbench does not take the genie MER from ``genie.py``. Its reference model repeats the
three steps in SystemVerilog on the genie's Y, with the pilot history starting at the first
output symbol after a start or a gap, because that is where the design's own history starts.
From the eighth symbol of a history on, both implementations see the same pilots, and the model
checks its equalized carriers against the NumPy output to 1e-3.

Frequency interpolator
^^^^^^^^^^^^^^^^^^^^^^

Firmware loads a windowed-sinc set into FIR set 1 and selects it with ``CHE.FIR_SET`` = 1 in
its first commit. For phase p and tap t the grid position lies d = t - 3 - p/3 steps from the
carrier, and

.. math::

   c_{p,t} = \operatorname{sinc}(d) \cdot \frac{I_0\left(4\sqrt{1 - (d/4)^2}\right)}{I_0(4)},

scaled per phase to a sum of 1.0, rounded to Q1.14, with the rounding residue added to the
largest tap. Phase 0 is then the identity (tap 3 = 16384). The set passes delays up to N/6 on
either side of the window start, and on the 5.2 us exponential profile in 2K its bias is 44 dB
below the channel power, where the linear set 0 gives 25 dB. Its noise gain is 0.92 against
0.70 for set 0, so in AWGN the genie with set 1 is about 0.3 dB below the genie with set 0 (23.56 dB
against 23.91 dB on ``cold_2k_16qam``).

.. list-table:: Set 1 as loaded (Q1.14)
   :header-rows: 1

   * - Phase
     - Taps 0 to 7
   * - 0
     - 0, 0, 0, 16384, 0, 0, 0, 0
   * - 1
     - -319, 1029, -2795, 13446, 6484, -1994, 724, -191
   * - 2
     - -191, 724, -1994, 6484, 13446, -2795, 1029, -319

A case can ask for the linear set instead with ``"fir": "linear"``, in which case firmware
leaves set 0 selected.

Testbench
---------

The testbench is a plain class structure in ``dv/top/erd_tb_pkg.sv`` with the DUT, the port
assertions and the cover groups in ``dv/top/erd_tb_top.sv``. One simulator is built per build
(``NMAX`` = 2048 and 8192), and each test is a run of it with plusargs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Role
   * - ``erd_case``
     - Reads a case folder: parameters, samples, dropouts, carrier map, interpolator set,
       transmitted carriers, true channel and genie output.
   * - ``erd_apb``
     - APB4 master. Every access has a setup and an access phase, with a random PPROT.
   * - ``erd_firmware``
     - Programs the shadow registers, loads the map and the interpolator set, commits and
       enables. It records the configuration of every epoch it commits.
   * - ``erd_power_model``
     - Follows each power request with an acknowledge after a random delay of up to 60 ns,
       off the clock edge, and checks that the groups come up in order.
   * - ``erd_input_driver``
     - One sample every 8 clocks, or 8 plus a random extra, with pauses for dropouts. The
       driver starts only after PWR_READY.
   * - ``erd_out_monitor``
     - Applies backpressure (a ready percentage and an optional stall window) and assembles
       header and carrier beats into symbols.
   * - ``erd_ref_model``
     - Predicts each symbol's header from the epoch table, finds the transmitted symbol it
       carries and equalizes that symbol as the genie receiver does.
   * - ``erd_scoreboard``
     - Checks headers exactly and carriers by error vector, and accumulates MER and CSI
       figures.

The reference model cannot know the absolute symbol index, because the design only acquires it
modulo 4. The first output symbol, and the first after a gap, is therefore searched among the
transmitted symbols of the same pilot phase and mode, and the one with the best MER is taken if
it is above 3 dB. Every later symbol must then be the transmitted symbol at the same index
distance. A wrong pilot phase or a skipped index shows up as a symbol near 0 dB.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Rule
   * - Header fields
     - Mode and guard equal the configuration committed under the header's epoch, the epoch
       was committed, epochs never decrease, reserved bits are 0.
   * - Symbol sequence
     - The index increases by 1 modulo 2**20, or by more with GAP or DROP set. The first
       symbol after a start and the first symbol of a restart epoch carry GAP. A gain-only
       commit continues the sequence with no flag and no jump.
   * - Carrier beats
     - Exactly K carrier beats after every header, carrier indices 0 to K-1 in order, TLAST on
       the last carrier only, reserved bits 0, no partial symbol.
   * - Equalized carriers
     - MER of the design against the transmitted data carriers (output divided by 512) is at
       most 1 dB below the genie MER with pilot-based estimation over the same symbols.
   * - CSI
     - Per symbol, the sum of the design's CSI over carriers where the model gives 4 to 250 is
       within a factor of 2 of the model, CSI_GAIN times |8 N H|^2 / 2**36.
   * - Drops
     - No drop flag without a stall. After a stall, OUT_DROP counts exactly the indices missing
       before drop-flagged headers.
   * - AXI output
     - TVALID, once high, stays high with stable TDATA, TUSER and TLAST until accepted.
   * - Reset
     - From the second cycle of reset every output is idle (no TVALID, IRQ, PREADY, power
       request or retune request).
   * - APB
     - PREADY in every access phase, PSLVERR never X.
   * - Power
     - A request changes only when its acknowledge equals it, state 3 is never requested, and
       groups leave OFF in order.
   * - Tuner
     - ``o_retune_req`` stays 0.
   * - Watchdog
     - Every test has a cycle limit (MAX_KCYCLES) and fails when it expires.

Tests
-----

Every test writes ``build/results/<test>.result``. Run one with
``make test TESTS=top_cold_2k``. The 4K acquisition trials run in blocks of ten as separate
make targets, so ``make -j8`` spreads them over the cores. The status is that of the last run
of the whole list. A failing test that is listed in ``dv/known_failures.txt`` is reported as
KNOWN-FAIL and does not fail the run. Review items DR-01 to DR-15 are from the architecture
review and SR-1 to SR-6 from the second review (see the design review document).

.. list-table::
   :header-rows: 1
   :widths: 22 40 18 20

   * - Test
     - What it checks
     - Covers
     - Status
   * - ``gen_genie_awgn``
     - Genie MER of a 25 dB AWGN 2K case within 0.5 dB of its prediction, for the pilot-based
       and the true-channel receiver, pilot positions and values against an independent PRBS
       recurrence, received pilot signs.
     - Generator self-test
     - Passes
   * - ``gen_genie_impaired``
     - True-channel genie MER within 0.5 dB of the zero-forcing prediction with multipath,
       2.45 carriers CFO and -200 ppm SCO. The pilot-based MER is reported.
     - Generator self-test
     - Passes
   * - ``top_regs``, ``top_regs_full``
     - Reset value of every register, FIR defaults, unmapped addresses, read-only registers,
       partial PSTRB, every refused value and the legal edges (TRK F and M, CP_COUNT maxima),
       FIR set in use, map window, counter clear, W1C and the interrupt, restart and
       gain-only commits, map bank kept on a gain-only commit.
     - Register map, DR-08, DR-12
     - Passes
   * - ``top_cold_2k``, ``top_cold_2k_full``
     - Cold start, 2K GI 1/32, 16-QAM, 25 dB, 20-sample offset, CFO 2.45 carriers. MER, CSI,
       CFO_EST within 0.05 carriers and INT_EST.
     - Fractional CFO near half a carrier, DR-01, both builds
     - Passes
   * - ``big_cold_4k``
     - Cold start on the full build, 4K GI 1/8, 16-QAM, 25 dB, 20-sample offset, CFO 1.3
       carriers. MER, CSI, CFO_EST and INT_EST as in ``top_cold_2k``.
     - 4K end to end
     - Passes
   * - ``big_cold_8k``
     - Cold start on the full build, 8K GI 1/16, 16-QAM, 25 dB, 137-sample offset, CFO -2.45
       carriers. MER, CSI, CFO_EST and INT_EST as in ``top_cold_2k``.
     - 8K end to end, fractional CFO near half a carrier in 8K
     - Passes
   * - ``top_first_symbols_2k``
     - The first four output symbols after a cold start each within 1 dB of the genie, whose
       history starts at the same symbol.
     - DR-05
     - Passes
   * - ``top_spacing_random``
     - Cold start with input spacing 8 to 14 clocks.
     - Input rate
     - Passes
   * - ``top_int_offset_m32`` ... ``_p32``
     - Cold start at integer CFO -32, -1, 0, +1 and +32 carriers, INT_EST and CFO_EST.
     - DR-01
     - Pass
   * - ``top_sp_phase_0`` ... ``_3``
     - Cold start on streams whose first symbol has each scattered-pilot phase.
     - DR-11
     - Pass
   * - ``top_track_2k``
     - 100 Hz CFO at 10 dB in 2K with KP, KI = 1/16, 1/32. The residual is CFO_EST, the total
       derotator word, 100 symbol periods after tracking starts, converted to Hz with the 8 MHz
       2K carrier spacing (4464 Hz), and must be 2 Hz or less.
     - Frequency tracking target, DR-13
     - Passes
   * - ``top_backpressure``
     - 64-QAM stream with TREADY high 55% of the time at random, no drop allowed.
     - DR-14
     - Passes
   * - ``top_stall_drop``
     - Output stalled for four symbol periods, whole-symbol drops, drop flag and OUT_DROP.
     - Stall longer than the output buffer
     - Passes
   * - ``top_reset_traffic``
     - Reset in the middle of traffic with input running, then an APB read and an input
       sample in the first cycle after reset, reset values, and a second cold start to output.
     - Reset under traffic
     - Passes
   * - ``top_commit_sweep``
     - Gain-only commits at random times in tracking, alternating CSI_GAIN 0x20 and 0x80, at
       least six of them. Each symbol's CSI must match the gain of its own epoch, and a shadow
       write while the commit is pending must be refused.
     - DR-07, DR-08, SR-6, commit atomicity
     - Passes
   * - ``top_commit_pending``
     - Four shadow writes (CSI) that meet a pending commit in tracking must get PSLVERR and
       leave the shadow value, a MAP write then is refused too, an immediate register is still
       written, and the shadow write after the commit is accepted.
     - SR-6
     - Passes
   * - ``top_commit_no_timing``
     - Six commits while enabled with no input, then six more on a stream that is noise only
       (signal 40 dB under the noise). A commit must be taken within 64 clocks unless
       TIMING_VALID is seen set, and EPOCH must advance by one each time. Every third commit
       changes the guard, so restart commits are included.
     - SR-4
     - Passes
   * - ``top_mode_change``
     - Transmitter switches from GI 1/32 to GI 1/8, firmware commits the new guard. Symbols of
       each epoch carry that epoch's guard, the output ends in the new epoch.
     - Mode change mid-stream, DR-07
     - Passes
   * - ``top_dropout``
     - Input dropout of 1.5 symbol periods in the middle of a window.
     - DR-10, DR-11
     - Fails and listed (dropout recovery not built)
   * - ``top_slip_200ppm_slow``, ``_fast``
     - 2K GI 1/4 at -200 and +200 ppm for 120 symbols, so the window slips several times. MER
       over every output symbol.
     - MER target at 200 ppm, slip during drift, DR-02, DR-04
     - Fails and listed (drift management and SCO loop not built)
   * - ``top_acq_4k_guard0`` ... ``guard2``
     - 100 seeded trials each at GI 1/32, 1/16 and 1/8, 4K, 16-QAM, 10 dB, 20-sample offset,
       on the full build. A trial succeeds when TIMING_EST is less than one sample from the
       true boundary.
     - Timing acquisition target
     - Passes

Acceptance targets
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Test
     - Status
   * - Timing acquisition 90% or more, 4K, 10 dB, GI 1/8, 1/16, 1/32
     - ``top_acq_4k_guard*``
     - Met, 94, 97 and 97 of 100 at GI 1/32, 1/16 and 1/8
   * - Frequency residual 2 Hz or less after 100 symbols, 2K
     - ``top_track_2k``
     - Met, 0.88 Hz
   * - Frequency residual after 50 and 25 symbols in 4K and 8K
     - none yet
     - Not yet run, there is no 4K or 8K tracking test
   * - SCO residual 2 ppm RMS, 10 to 200 ppm, quasi-static and fmTU 0.015
     - none yet (case ``fading_8k_200ppm`` is written)
     - Not yet run, SCO loop not built
   * - MER within 1 dB of the genie at 25 dB with 200 ppm SCO
     - ``top_slip_200ppm_*``
     - Fails and listed, SCO loop not built. Without SCO the design is 0.12 dB below the
       genie (``top_cold_2k``)
   * - Warm restart back in tracking within 4 symbols
     - none yet
     - Not yet run, sleep and wake not built

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Test
     - Status
   * - Fractional CFO near half a carrier (2.45 carriers)
     - ``top_cold_2k``, ``big_cold_8k`` (-2.45 carriers)
     - Passes
   * - A slip during 200 ppm drift
     - ``top_slip_200ppm_slow``, ``_fast``
     - Fails and listed (drift management not built)
   * - A commit on the boundary cycle
     - ``top_commit_sweep`` (random placement only)
     - Passes, boundary cycle hit only by chance
   * - A mode change mid-stream
     - ``top_mode_change``
     - Passes
   * - A stall longer than the output buffer
     - ``top_stall_drop``
     - Passes
   * - A wake with drift beyond the guard
     - none
     - Not yet run, there is no sleep control at the ports

The boundary cycle cannot be seen at the ports, so ``top_commit_sweep`` places its commits at
random and only hits the boundary cycle by chance. A directed hit needs the boundary's timing
relative to the input samples, which the interface does not define yet. Sleep, wake, scan,
loss of lock and drift past the guard have no register or port that starts them, so their DR
checks (DR-05 after wake, DR-09, DR-10 for sleep and park) and SR-2 (scan restore) and SR-3
(drain at sleep) wait for that interface. SR-1 (8K continual pilots at 117 to 200 ppm) is
covered by ``plt_pass1`` alone, because ``big_cold_8k`` runs without SCO. SR-5 (gear-1
intercept wrap) has no test until gear 1 is built.

A gain-only commit waits until the idle bank is free, which in tracking is about four symbol
periods after the previous commit. ``top_commit_sweep`` therefore requests no commit in the last
eight symbols of its stream, where it could never be taken.

The 4K timing trials compare TIMING_EST with the true boundary modulo the symbol period, in
the design's own count of 1x samples as the interface specification defines it under "Timing
estimate". That count starts 11 1x samples before the first front-end sample, so the trials run
with the plusarg RSMP_LATENCY = -11 (the default is 0), and a stream whose first guard starts at
front-end sample 40 must read 31. In the latest run every failed trial read 32, one sample late.

Cover points
------------

The cover groups in ``erd_tb_top.sv`` are built with ``--coverage-user`` and each test writes
``build/top/coverage/<test>.dat``. Read them with ``verilator_coverage``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Points
   * - ``cg_header``
     - Mode, guard and their cross, gap flag, drop flag, pilot phase of the index.
   * - ``cg_stream``
     - Output idle, waiting on TREADY, ready early and transfer, interrupt level.
   * - ``cg_apb``
     - Read and write, PSLVERR, address region (control, FIR, map) and their cross.
   * - ``cg_power``
     - Request state of each of the five groups.
   * - ``cg_input``
     - Input spacing at 8, 9 to 12 and above 12 clocks.

Results
-------

The figures below are from one run of the whole list on the 2K build unless a test says
otherwise. MER is over the output symbols of the test, with the genie and the design seeing
the same symbols and the genie's pilot history starting where the design's does.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Result
     - Figures
   * - ``gen_genie_awgn``
     - PASS
     - Genie 23.29 dB (prediction 23.29 dB), true channel 25.06 dB (25.00 dB)
   * - ``gen_genie_impaired``
     - PASS
     - Genie 11.18 dB (noise-only prediction 12.34 dB), true channel 13.98 dB (14.04 dB)
   * - ``top_regs``, ``_full``
     - PASS
     - Register map checked with 0 failures, TIMING_EST included
   * - ``top_cold_2k``, ``_full``
     - PASS
     - MER 23.53 dB, genie 23.65 dB, true channel 24.99 dB, 14 symbols, worst symbol 0.26 dB
       below the genie, CSI 0.98 to 0.99 of the model. CFO_EST 2.450 carriers, INT_EST 2. Both
       builds give the same figures
   * - ``big_cold_4k``
     - PASS
     - Full build. MER 23.65 dB, genie 23.65 dB, true channel 24.98 dB, 15 symbols, worst
       symbol 0.13 dB below the genie, CSI 1.00 of the model. CFO_EST 1.300 carriers, INT_EST 1
   * - ``big_cold_8k``
     - PASS
     - Full build. MER 23.62 dB, genie 23.63 dB, true channel 25.03 dB, 15 symbols, worst
       symbol 0.09 dB below the genie, CSI 1.00 of the model. CFO_EST -2.450 carriers,
       INT_EST -2
   * - ``top_first_symbols_2k``
     - PASS
     - Same stream as ``top_cold_2k``, MER 23.53 dB against 23.65 dB, worst symbol 0.26 dB below
       the genie
   * - ``top_spacing_random``
     - PASS
     - MER 23.54 dB, genie 23.66 dB, 15 symbols, worst symbol 0.25 dB below the genie
   * - ``top_int_offset_*``
     - 5 of 5
     - MER 0.02 to 0.39 dB below the genie over 6 symbols (-1: 23.53 against 23.55, 0: 23.23
       against 23.62), worst symbol 1.00 dB below (offset 0). CFO_EST and INT_EST exact at
       every offset
   * - ``top_sp_phase_*``
     - 4 of 4
     - MER 23.50 to 23.56 dB against a genie of 23.48 to 23.52 dB over 7 symbols, worst symbol
       0.22 dB below the genie (phase 1)
   * - ``top_track_2k``
     - PASS
     - Residual 0.88 Hz after 100 symbols (CFO_EST 99.12 Hz), MER 8.48 dB, genie 8.51 dB over
       96 symbols
   * - ``top_backpressure``
     - PASS
     - MER 28.52 dB, genie 28.70 dB at 30 dB, 38 symbols, worst symbol 0.54 dB below the genie
   * - ``top_stall_drop``
     - PASS
     - 3 symbols dropped, 1 drop flag. MER 28.52 dB, genie 28.70 dB over 35 symbols
   * - ``top_reset_traffic``
     - PASS
     - 2 symbols before the reset. After the second cold start MER 28.41 dB, genie 28.54 dB
       over 11 symbols
   * - ``top_commit_sweep``
     - PASS
     - 8 gain-only commits (epoch 9), CSI 0.97 to 0.99 of each epoch's model, MER 28.52 dB
   * - ``top_commit_pending``
     - PASS
     - 4 refused shadow writes (epoch 5), MER 28.33 dB, genie 28.67 dB (not checked)
   * - ``top_commit_no_timing``
     - PASS
     - 12 commits taken at once (epoch 13), no output symbols from noise
   * - ``top_mode_change``
     - PASS
     - Epochs 1 to 2, 12 symbols, 2 gap flags, MER 23.24 dB
   * - ``top_dropout``
     - KNOWN-FAIL
     - MER -7.79 dB, genie 23.68 dB over 33 symbols. The design follows the genie up to the
       dropout and then falls to about -9 dB. Two symbols after it match no transmitted symbol,
       and CSI drops to 0.36 of the model
   * - ``top_slip_200ppm_*``
     - KNOWN-FAIL
     - 94 (slow) and 95 (fast) checker errors. Output symbols match no transmitted symbol from
       index 19 on
   * - ``top_acq_4k_guard0`` ... ``guard2``
     - PASS
     - Full build. 94, 97 and 97 of 100 trials at GI 1/32, 1/16 and 1/8. Every failed trial
       read TIMING_EST one sample late

Every top-level MER test now passes. In 2K the design is at most 0.39 dB below the genie at
25 dB (``top_int_offset_0``) and 0.13 to 0.34 dB below it at 30 dB. The earlier shortfall of
1.1 to 3.1 dB, which grew with SNR, came from the DC-removal high-pass and went away when the
default DC_SHIFT was raised to 15 (see the DC removal section of the architecture document).
The comparison of the windowed-sinc set with the linear set 0 on the design has not been
repeated since that change, because no test runs the linear set.

The unit tests all pass except four known failures. ``fft_sqnr_offtone_4k`` and
``fft_sqnr_offtone_8k`` miss the 60 dB off-bin-tone SQNR limit on their first window (59.32 dB
in 4K and 55.47 dB in 8K), while ``fft_sqnr_offtone_2k`` passes with a worst case of
60.44 dB. ``plt_modes`` fails 1 of 5015 checks and ``plt_margins`` reports a 2K noise p99 of
0.372. In the same run
``make formal`` passed every proof and every Verilator run in ``formal/README.rst``, including
``sim_cfg_reset`` (1294 commits). The context-restore proof was not run because the scan
contexts are not built.

The top-level tests other than the acquisition trials take about 31 minutes of CPU.
``top_slip_200ppm_*`` take about 3 minutes each, ``big_cold_8k`` 2.5 minutes, ``top_track_2k``
2.2 minutes, ``big_cold_4k`` 1.6 minutes and the 2K cold-start tests 40 to 70 seconds each. The
trials do not log their CPU time. In the latest run the whole ``make test`` at one job per core
took about 22 minutes from the first simulator build to the last result, and the 300 trials
ran for about 15 minutes of that.
