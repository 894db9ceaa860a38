Verification of erd_top
=======================

The top-level testbench drives ``erd_top`` only through its ports and checks it against a
floating-point model written from the specification. A NumPy transmitter and channel model
(``dv/gen/erd_gen.py``) writes a front-end stream and its ground truth into a case folder under
``build/gen/``. The SystemVerilog testbench (``dv/top/``) programs the block over APB, streams the
samples in, collects the output symbols and compares every symbol with what was transmitted.
The FFT and the tracking unit have their own testbenches in ``dv/fft/`` and ``dv/trk/``, each
with a README, and the other blocks have unit testbenches under ``dv/unit/``. ``dv/multi/``
runs four 2K branches on one transmission through four independent Rayleigh channels and
combines their outputs by CSI (``multi_mrc_2k``). Those benches are not described here.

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
#. fades, given in 1x samples of the receiver with a depth in dB, which scale the signal but
   not the noise (the true channel of each symbol carries the mean gain over its samples);
#. silences, given in 1x samples of the receiver like fades, where the input carries noise
   alone, as before a tuner has settled or while a transmitter is off the air. A symbol that
   touches a silence is left out of the ground truth, so an output symbol taken from one
   matches nothing;
#. AWGN, where the SNR is Es/N0 of a unit-power data carrier;
#. scaling to the front-end level (-12 dBFS RMS by default) and 12-bit rounding, with clipped
   rails counted;
#. dropouts, given in 1x samples, which remove samples from the stream.

A segment can also step the timing, in whole 1x samples and only later. The first symbol of
the segment takes the extra samples as a longer cyclic prefix, so every symbol stays a clean OFDM
symbol. A ``late`` step moves the transmitter's own timing, and the ground truth follows it. A
``delay`` step, at most one guard interval, is a channel delay. The truth then stays on the
transmitter's grid and the true channel carries the delay as a phase ramp, so the genie's window
lies that many samples early inside the prefix and its pilots see the same step as the design's.
A later segment can bring the delay back by up to one guard interval, and its first symbol then
loses those samples from its prefix (``warm_step_2k`` steps by +4 samples and then by -4).
Symbols whose time interpolation mixes pilots from both sides of a delay step are poor in the
genie as well. In ``delay_step_2k`` (48 samples) the NumPy genie gives 11.5, -15.1 and -8.7 dB on
the three symbols before the step.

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
   2 or 3 symbols before the newer one, and the latest pilot alone until two exist and for a
   drained symbol that comes after it;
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
The first start after reset is the exception. It has no batch-driven SCO word, so its output
waits for the SCO release, at least nine data symbols into tracking, while pass 1 keeps
collecting pilots. There the history starts four symbols before the first output symbol,
which gives every pilot position its two latest values as in the design. Without this the
model took the first 8K output symbol with single pilots and its CSI correlated only 0.74 with
the design's (``big_cold_8k_ci``, ``acc_scan_park_stop_8k``). The restore tests of a held
cold start also keep the history from reaching back before the first data window after the
verify, which the test places where ``ACQ_STATE`` leaves 9, because the design captured nothing
of that channel before it.
From the eighth symbol of a history on, both implementations see the same pilots, and the model
checks its equalized carriers against the NumPy output to 1e-3.

The history of a drained symbol ends with the last symbol captured before the drain, because a
drain may use only the pilots already held. The restart, bandwidth and mode-change sequences
set that limit from the boundary at which the restart commit was taken. The sleep sequence and
every accepted park of the scan sequences set it from the last guard that starts before the
request reaches the block, or from the last window captured whole when the input stops first.
The race sequences and ``top_commit_sweep`` do not set it. Without
it the model of ``top_mode_change`` took the pilots of the first GI 1/8 symbols for the
symbols drained at GI 1/32. Their receiver-view windows back off 32 samples instead of 8, so
the model mixed pilots whose phase ramps differ by 2π·24k/2048 and its CSI rippled with a
period of 85 carriers.

The expected CSI comes from a second estimate, made by the same three steps from the carriers
as the receiver takes them. ``genie.py`` writes these next to Y, with the window Ng/8 samples
(at least 8) before the end of the guard and the samples interpolated by a cubic Lagrange
interpolator, as in the receiver. Both matter in 8K at guard 1/4 and 200 ppm. The earlier
window (256 samples) holds partly other noise samples. In AWGN the CSI spread is all
estimation noise, and the first output symbol, estimated from a single pilot per grid
position, spreads the most and is the one the per-carrier check judges. The
cubic interpolator, whose fractional position runs through about four cycles per symbol at
200 ppm, lowers the estimate's power by up to 7 % towards the band edges. With the estimate
from the genie's own Y, the CSI of that symbol in ``acc_sco_start_8k_p200`` and ``_m200``
correlated 0.868 and 0.871 with the model.

Frequency interpolator
^^^^^^^^^^^^^^^^^^^^^^

Firmware loads a windowed-sinc set into FIR set 1 and selects it with ``CHE.FIR_SET`` = 1 in
its first commit. For phase p and tap t the grid position lies d = t - 3 - p/S steps from the
carrier, where S is the case's ``SP_SHIFT`` (3 unless the case sets another pattern), and

.. math::

   c_{p,t} = \operatorname{sinc}(d) \cdot \frac{I_0\left(4\sqrt{1 - (d/4)^2}\right)}{I_0(4)},

scaled per phase to a sum of 1.0, rounded to Q1.14, with the rounding residue added to the
largest tap. Phases from S on are zero. Phase 0 is then the identity (tap 3 = 16384). A case
with ``"fir": "linear"`` keeps the reset set 0, which the model takes as linear interpolation for
the shift of each symbol. The set passes delays up to N/6 on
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

SCO loop model
--------------

The SCO loop of the interface document ("SCO batches and gears") was fixed on a
floating-point model, ``dv/gen/sco_loop_model.py``, before any RTL figure was taken. It works
in the carrier domain. Each channel is drawn with the generator's own delay profile and Doppler
classes, after the same transmitter draws, and every symbol's response at the scattered pilot
positions is evaluated as ``erd_gen.py`` writes it into ``symbols.txt``. The pilots are that
truth plus noise at Es/N0 over the pilot boost. On a 12-symbol ``sco_2k_jakes`` folder (seed
``sco_2k_jakes_m50``) the two agree to 1.9e-6 rad in phase over all 569 positions
(``--check DIR dv/tests/cases/sco_2k_jakes.json --set symbols=12 --set sco_ppm=-50 --set
seed=sco_2k_jakes_m50``). The model leaves out inter-carrier interference from Doppler and
SCO, fixed-point widths, slips and delay steps. The window drifts by (N + Ng)·(SCO − word)
per symbol, and an update reaches the ratio two data symbols after the last symbol of its
batch.

Each case runs eight draws at 25 dB in the 5.2 µs exponential profile, quasi-static or at
fmTU = 0.015, with 2K and 8K at GI 1/4 and F/M = 63/2, and AWGN in 2K GI 1/32 at 1/30. Four
batch statistics run open loop at the true timing, so the window drifts with the whole SCO.
They are the SCO paper's section IV estimator exactly (a four-apart fit for every α̂(i, j), β̂(i)
the LS slope over j, histogram mode with 4 ppm bins), the mean of the batch's four-apart fits,
neighbour products summed over the batch without a per-position RAM, and the loop's
per-position sums. The loop then runs closed from a word of 0 (the seed off), through the
pull-in, gear 1 and the steady gear, and is judged over its window. The table is the output of
``python3 dv/gen/sco_loop_model.py`` (about 5 CPU-minutes). The error per batch is an RMS over
every batch and draw, the window RMS is that of the worst draw with the best in parentheses,
and the pull-in column is the largest |word − truth| from tracking symbol 60.

.. list-table::
   :header-rows: 1
   :widths: 22 9 9 9 9 14 9 9

   * - Case
     - Paper (ppm)
     - Fit mean (ppm)
     - No RAM (ppm)
     - Loop statistic (ppm)
     - Window RMS (ppm)
     - Pull-in (ppm)
     - Batches discarded
   * - 2K Jakes 63/2, +10 ppm
     - 56.89
     - 22.96
     - 26.98
     - 1.23
     - 1.02 (0.26)
     - 5.82
     - 0/144
   * - 2K Jakes 63/2, −10 ppm
     - 58.60
     - 22.12
     - 26.21
     - 0.99
     - 1.43 (0.24)
     - 5.67
     - 1/144
   * - 2K Jakes 63/2, +50 ppm
     - 51.49
     - 23.39
     - 30.07
     - 1.27
     - 1.56 (0.34)
     - 3.07
     - 0/144
   * - 2K Jakes 63/2, −50 ppm
     - 47.93
     - 22.65
     - 28.86
     - 1.11
     - 1.16 (0.29)
     - 2.98
     - 0/144
   * - 2K Jakes 63/2, +200 ppm
     - 56.67
     - 18.11
     - 22.93
     - 1.06
     - 1.01 (0.14)
     - 6.50
     - 0/144
   * - 2K Jakes 63/2, −200 ppm
     - 34.16
     - 21.56
     - 28.02
     - 1.08
     - 1.43 (0.28)
     - 3.73
     - 0/144
   * - 8K Jakes 63/2, +10 ppm
     - 18.64
     - 9.33
     - 9.61
     - 0.26
     - 0.26 (0.08)
     - 1.03
     - 0/144
   * - 8K Jakes 63/2, −10 ppm
     - 17.18
     - 7.50
     - 7.87
     - 0.27
     - 0.36 (0.07)
     - 1.44
     - 0/144
   * - 8K Jakes 63/2, +50 ppm
     - 21.49
     - 8.72
     - 9.74
     - 0.28
     - 0.25 (0.14)
     - 1.03
     - 1/144
   * - 8K Jakes 63/2, −50 ppm
     - 21.24
     - 8.22
     - 8.81
     - 0.27
     - 0.20 (0.08)
     - 0.44
     - 1/144
   * - 8K Jakes 63/2, +200 ppm
     - 22.70
     - 7.66
     - 8.14
     - 0.25
     - 0.22 (0.05)
     - 0.89
     - 1/144
   * - 8K Jakes 63/2, −200 ppm
     - 18.80
     - 7.62
     - 8.41
     - 0.26
     - 0.30 (0.07)
     - 1.06
     - 0/144
   * - 2K quasi-static 63/2, +10 ppm
     - 0.04
     - 0.04
     - 0.38
     - 0.14
     - 0.19 (0.02)
     - 0.61
     - 0/144
   * - 2K quasi-static 63/2, −10 ppm
     - 0.03
     - 0.02
     - 0.33
     - 0.04
     - 0.04 (0.01)
     - 0.32
     - 0/144
   * - 2K quasi-static 63/2, +50 ppm
     - 0.04
     - 0.04
     - 0.42
     - 0.08
     - 0.12 (0.01)
     - 0.55
     - 0/144
   * - 2K quasi-static 63/2, −50 ppm
     - 0.05
     - 0.06
     - 0.36
     - 0.17
     - 0.16 (0.02)
     - 0.49
     - 0/144
   * - 2K quasi-static 63/2, +200 ppm
     - 0.50
     - 0.04
     - 0.43
     - 0.09
     - 0.07 (0.02)
     - 0.66
     - 0/144
   * - 2K quasi-static 63/2, −200 ppm
     - 0.68
     - 0.07
     - 0.43
     - 0.16
     - 0.10 (0.04)
     - 1.15
     - 0/144
   * - 2K AWGN 1/30, +10 ppm
     - 0.00
     - 0.01
     - 0.05
     - 0.01
     - 0.02 (0.00)
     - 0.22
     - 0/144
   * - 2K AWGN 1/30, −10 ppm
     - 0.00
     - 0.00
     - 0.05
     - 0.00
     - 0.02 (0.00)
     - 0.18
     - 0/144
   * - 2K AWGN 1/30, +50 ppm
     - 0.00
     - 0.00
     - 0.05
     - 0.00
     - 0.03 (0.00)
     - 0.25
     - 0/144
   * - 2K AWGN 1/30, −50 ppm
     - 0.00
     - 0.00
     - 0.06
     - 0.00
     - 0.03 (0.00)
     - 0.28
     - 0/144
   * - 2K AWGN 1/30, +200 ppm
     - 0.00
     - 0.00
     - 0.05
     - 0.00
     - 0.03 (0.00)
     - 0.26
     - 0/144
   * - 2K AWGN 1/30, −200 ppm
     - 0.00
     - 0.00
     - 0.05
     - 0.00
     - 0.03 (0.00)
     - 0.23
     - 0/144

Every case meets the 2 ppm target on every draw, at worst 1.56 ppm (2K Jakes, +50 ppm), and
the pull-in bound of 10 ppm, at worst 6.50 ppm. A loop started 65 ppm off the truth, the size
of a Jakes seed error (``--seed-ppm 65``), gives window figures within 0.01 ppm of these
(0.02 ppm on the best draw) and pull-in figures within 0.12 ppm. A loop started 2 ppm off, as
a good seed leaves it in a static channel (``--seed-ppm 2``), gives them within 0.01 ppm and
0.10 ppm, at worst 1.56 ppm and 6.40 ppm. With a latency of 3 instead of 2
(``--latency 3 --quick --only Jakes``) the 2K Jakes cases read at most 1.56 ppm and 6.88 ppm.
Each of the few discarded batches cost one batch period, and none moved the window figure past the target.

The output of a cold start is released at the first pull-in update whose batch estimate lies
within an eighth of a sample of drift over four symbols, 1/(32·(N + Ng)), and at the latest at
the fourth pull-in update. That limit is 12.2 ppm in 2K GI 1/4, 14.8 ppm in 2K GI 1/32 and
3.05 ppm in 8K GI 1/4. The model applies this rule by default, and ``--fourth-update`` gives
the earlier rule, the fourth pull-in update alone. The rule only decides which symbols leave
the block, so the loop words are the same under both rules, and the runs with and without
``--fourth-update`` print the same window and pull-in figures on every row. The table covers
the six SCO values and eight draws of each case. It gives the first output symbol of the
worst draw and of the median draw (the later of the two middle draws, as a range over the
six SCO values), and the largest error of the word against the truth from the first output
symbol on, for the new rule and for the fourth update alone.

.. list-table::
   :header-rows: 1
   :widths: 22 14 12 12 20 20

   * - Case
     - Loop start
     - First output, worst
     - First output, median
     - Largest error from the release (ppm)
     - Same, fourth update alone (ppm)
   * - 2K Jakes 63/2
     - Word 0
     - 36
     - 9 to 36
     - 7.84
     - 6.50
   * - 2K quasi-static 63/2
     - Word 0
     - 36
     - 9 to 36
     - 3.46
     - 2.23
   * - 2K AWGN 1/30
     - Word 0
     - 36
     - 9 to 36
     - 3.27
     - 1.61
   * - 8K Jakes 63/2
     - Word 0
     - 36
     - 18 to 36
     - 2.39
     - 2.39
   * - 2K Jakes 63/2
     - 65 ppm off
     - 27
     - 27
     - 10.25
     - 6.42
   * - 2K quasi-static 63/2
     - 65 ppm off
     - 27
     - 27
     - 1.59
     - 1.27
   * - 2K AWGN 1/30
     - 65 ppm off
     - 27
     - 27
     - 1.27
     - 0.50
   * - 8K Jakes 63/2
     - 65 ppm off
     - 36
     - 36
     - 1.69
     - 1.69
   * - 2K Jakes 63/2
     - 2 ppm off
     - 9
     - 9
     - 6.40
     - 6.40
   * - 2K quasi-static 63/2
     - 2 ppm off
     - 9
     - 9
     - 1.33
     - 1.25
   * - 2K AWGN 1/30
     - 2 ppm off
     - 9
     - 9
     - 0.72
     - 0.27
   * - 8K Jakes 63/2
     - 2 ppm off
     - 9
     - 9
     - 1.92
     - 1.62

Under the earlier rule every draw of every case released at symbol 36. With the word starting
at 0 the release follows the true SCO. At ±10 ppm the first 2K batch reads under the limit on
most draws and the output starts at symbol 9 (18 on the worst Jakes draws), at ±50 ppm it
starts at 18 or 27, and at ±200 ppm the first three batches read far above it (the first
update is clamped to 100 ppm), so the output still starts at 36. A loop started 65 ppm off in 2K needs three updates to come under the
limit, and in 8K, where the limit is four times tighter, it needs all four. A loop started
2 ppm off releases at symbol 9 on every draw in every case, 8K included.

The price is a larger error on the first symbols out. With KP = 0.75 a releasing update can
leave the word at about a quarter of the limit, so with the word started at 0 the largest
error from the release on in the static and AWGN cases is 3.46 ppm, where the fourth update
left 2.23 ppm. In 2K Jakes an 8-symbol pull-in batch reads several ppm off, so a batch can
come in under the limit while the word is further out. The worst draw (2K Jakes, +200 ppm, started
65 ppm low) read 10.0 ppm on its second batch against a true residual of 17.75 ppm, released
at symbol 18 and left the word 10.25 ppm off on that symbol, above the 10 ppm that the pull-in
bound allows from symbol 60. No target applies before symbol 60, and the pull-in bound from
symbol 60 and every window figure are unchanged.

The paper's estimator and the mean of fits read 17 to 59 ppm per batch in Jakes, because with
M = 2 each β̂ is a difference of two single fits and their wander does not average out. The
per-position sums weight every pilot by its channel power, and the symmetric Doppler spectrum
leaves their phase on the drift line, so a 71-symbol batch reads about 1 ppm in 2K and
0.26 ppm in 8K.

``--explain`` shows what limits the slope of the sums. A lag of 64 positions for the coarse line
in 8K reads 8-symbol batches at 300 ppm to 0.69 ppm RMS, where a lag of 16 reads 13.1 ppm (up
to 44 ppm) and 128 wraps. Weighting the LS by |S| reads 1.17 ppm against 0.97 ppm unweighted.

The earlier summed model read 6.2 to 9.0 ppm RMS on the −50 ppm Jakes case against 0.21 to
1.68 ppm at ±200 ppm. The SCO value had no part in that. Every case of the sweep is its own
channel draw, because ``dv/top/test.mk`` names the generator seed after the case, and in the
carrier domain the loop sees only SCO − word. Rerun on the very draw of the −50 ppm case, the
earlier model reads 7.81 ppm at each of the six SCO values, and on the six draws of the sweep
it reads 14.0 to 14.7 (−10), 7.8 to 10.8 (−50), 1.3 to 1.4 (+10), 0.6 (+50), 0.18 to 0.35
(+200) and 1.45 to 1.68 ppm (−200) for tracking starts 6 to 14. The two bad draws are those on
which the earlier slope, a line per pilot phase from neighbours 12 carriers apart anchored at
the strongest pilot, loses turns on one phase at a deep notch. Its largest batch error on
those draws is 27.8 and 14.4 ppm, where the loop's slope reads 2.3 and 1.6 ppm on the same
sums. One draw per case and a window of 1.4 batches then let one spoiled batch set the figure.

Testbench
---------

The testbench is a plain class structure. The classes live in the package
``dv/top/erd_tb_pkg.sv`` and the module ``dv/top/erd_tb_top.sv`` holds the DUT, the port
assertions, the cover groups and the test sequences. Both are split into included files by job.
One simulator is built per build (``NMAX`` = 2048 and 8192), and each test is a run of it with
plusargs.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Contents
   * - ``erd_tb_stimulus.svh``
     - ``erd_tx_symbol`` and ``erd_case``
   * - ``erd_tb_driver.svh``
     - ``erd_apb``, ``erd_config``, ``erd_firmware``, ``erd_power_model`` and
       ``erd_input_driver``
   * - ``erd_tb_monitor.svh``
     - ``erd_symbol`` and ``erd_out_monitor``
   * - ``erd_tb_model.svh``
     - ``erd_expectation`` and ``erd_ref_model``
   * - ``erd_tb_scoreboard.svh``
     - ``erd_result`` and ``erd_scoreboard``
   * - ``erd_tb_port_checks.svh``
     - Port assertions
   * - ``erd_tb_cover.svh``
     - Cover groups and the code that samples them
   * - ``erd_tb_env.svh``
     - Helpers shared by the sequences (plusargs, waits, counters, warm-start figure)
   * - ``erd_tb_seq_*.svh``, ``erd_tb_scan.svh``, ``erd_tb_reconfig.svh``, ``erd_tb_sco_*.svh``
     - Test sequences, one task per test
   * - ``erd_tb_pwr_sync.svh``
     - The power controller of ``+PWR_SYNC`` and the sleep test behind it

The full-top builds also bind ``erd_tb_sco_trace.sv`` into ``erd_trk``. With ``+SCO_TRACE`` it
prints the drift of every fit, the loop word and fit flags of every data symbol, every batch
estimate and every SCO loop update, and the SCO tests print every read of ``SCO_EST`` against
the truth.

With ``+CSI_DUMP=file`` the scoreboard appends every checked symbol to the file, as a line
``S`` with the output index, the transmitted index and the epoch, followed by one line per
carrier with the carrier, the block's CSI and the model's. ``dv/gen/csi_drain.py`` reads such a
dump next to its case folder and forms the expected CSI of chosen symbols in NumPy from the
receiver-view pilots up to a given symbol and up to s + 3, with the time weights of the genie
(``stated``) and with the line in time extended past the latest pilot (``extrap``), as the
model did before. For example, for the drain of ``top_mode_change``::

    dv/gen/csi_drain.py build/gen/mode_change_2k csi.txt 29 27 28 29 --first 23

A new test is a task in one of the sequence files and one line in the dispatch at the end of
``erd_tb_top.sv``, which maps the ``TEST`` plusarg to the task. A new sequence file is included
next to the others, and every ``dv/top/*.svh`` is a dependency of the simulator build.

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
     - Follows each power request with an acknowledge after a random delay (60 ns by default,
       longer with a plusarg), off the clock edge, and checks the order of the groups in
       power-up, sleep and wake. Each request bit reaches the model after its own delay, and the
       model acts on every value it sees, so a request that changes two bits at once outside
       reset shows a state that is neither the old nor the new one and fails the test.
   * - ``erd_input_driver``
     - One sample every 8 clocks, or 8 plus a random extra, with pauses for dropouts and burst
       gaps. The driver starts only after PWR_READY.
   * - ``erd_out_monitor``
     - Applies backpressure (a ready percentage and an optional stall window) and assembles
       header and carrier beats into symbols.
   * - ``erd_ref_model``
     - Predicts each symbol's header from the epoch table, finds the transmitted symbol it
       carries and equalizes that symbol as the genie receiver does.
   * - ``erd_scoreboard``
     - Checks headers exactly and carriers by error vector, and accumulates MER and CSI
       figures.

With ``+PWR_SYNC`` a power controller in a clock domain of its own (4.7 ns period) answers the
requests instead of ``erd_power_model``. Each request bit passes a two-flop synchronizer of its
own and, when it changes, waits one more controller clock at random, as a metastable first flop
can make it. The controller acts on every new value it samples and acknowledges it one to four
of its clocks later. Every value it samples must be the state that the block drives or the one
it drove before, which a request whose two bits change in one edge breaks about half the time.
The order check of ``erd_power_model`` keeps running.

The reference model cannot know the absolute symbol index, because the design only acquires it
modulo 4. The first output symbol, and the first after a gap, is therefore searched among the
transmitted symbols of the same pilot phase and mode, and the one with the best MER is taken if
it is above 3 dB. Every later symbol must then be the transmitted symbol at the same index
distance. A wrong pilot phase or a skipped index shows up as a symbol near 0 dB.
The warm-start step tests keep the index distance at the GAP of a warm start instead of
searching again, because a warm start counts every transmitter symbol of its gap. Their first
symbol can have an estimate that spans a delay step, and such a symbol reads below the 3 dB
of the search even in a correct receiver (-3.3 to -0.8 dB in ``top_warm_step_late_2k``, where
the genie reads -13.0 to -8.5 dB). A wrong index
still shows up on the symbols after the step, which are judged against 1 dB.
A cold start does not count the symbols of its gap, so ``top_noise_step_2k`` has to search,
and its first four symbols have estimates that span a delay step. There the model lists every
symbol that stays below 3 dB by its output index and searches again at the next one. Once a
symbol matches, the test places the listed symbols by the index distance found and fails
unless each of them is one of the six whose estimates span the step.

Simulation speed
^^^^^^^^^^^^^^^^

In Verilator an event control inside a class method, such as ``@(posedge vif.clk)`` on a
virtual interface, is checked again on every pass of the scheduler, which is several times per
clock. The same wait written in ``erd_tb_top`` on ``clk`` or on ``tb_if`` is a static trigger
and costs one resume per edge, and a timed delay costs nothing until it expires. Long waits are
written in one of these two forms. The input driver covers the gap between two samples with one
delay to the middle of the cycle before the next sample and then waits for that edge, and the
power order check sleeps in ``erd_tb_top`` until a request or the reset changes.

Every random choice of the testbench comes from the one ``$urandom`` generator, and the draws
within one clock edge happen in the order in which the waiting processes resume. The output
monitor therefore draws its TREADY value on every edge, even at 100 % ready. A change that
moves a process which draws to another kind of wait can reorder the draws, and then the power
acknowledge delays and the input filler data change although every check stays the same. Such a
change must be compared against the old testbench by its logs, which give the cycle of every
output symbol.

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
     - Per symbol, the mean CSI of the design is within 2 + 10 % of the mean the model computes
       from its estimate of the receiver's view with the formula of the interface specification,
       unrounded and clipped at 255. The cold-start and commit sequences also require the ratio
       of the two symbol means to stay within 0.5 to 2 over the run.
   * - CSI per carrier
     - In every symbol whose model CSI has a standard deviation over the carriers of 8 or more,
       the correlation over the carriers between the design's CSI and the model's is at least
       0.95, and no shift of the model by 1 to 3 carriers either way correlates better. In a
       multipath case at least one symbol must be judged. Each test prints the lowest and the
       mean correlation, and the highest one with the model shifted.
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
     - A request changes only when its acknowledge equals it, only states of ``pwr_state_e``
       are requested, and groups go up and down in the order 0 to 4, a group moving only
       towards the state the group before it has acknowledged.
   * - Automatic mode
     - With ``MODE.AUTO`` the header's mode and guard equal those of the transmitted symbol.
   * - Tuner
     - ``o_retune_req`` stays 0, because no top-level test parks a context yet.
   * - Watchdog
     - Every test has a cycle limit (MAX_KCYCLES) and fails when it expires.

Tests
-----

Every test writes ``build/results/<test>.result``. Run one with
``make test TESTS=top_cold_2k``. Tests marked (accept) run in ``make accept`` and not in CI
(see the next section). The 4K acquisition trials run in blocks of ten as separate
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
     - Fail on DETECT, which reads 0x09 after reset on both builds
   * - ``top_cold_2k``, ``top_cold_2k_full`` (accept)
     - Cold start, 2K GI 1/32, 16-QAM, 25 dB, 20-sample offset, CFO 2.45 carriers. MER, CSI,
       CFO_EST within 0.05 carriers and INT_EST. ``top_cold_2k`` also checks the first four
       output symbols one by one, as ``top_first_symbols_2k`` does.
     - Fractional CFO near half a carrier, DR-01, both builds
     - Passes
   * - ``big_cold_4k``
     - Cold start on the full build, 4K GI 1/8, 16-QAM, 25 dB, 20-sample offset, CFO 1.3
       carriers. MER, CSI, CFO_EST and INT_EST as in ``top_cold_2k``.
     - 4K end to end
     - Passes
   * - ``big_cold_8k`` (accept), ``big_cold_8k_ci``
     - Cold start on the full build, 8K GI 1/16, 16-QAM, 25 dB, 137-sample offset, CFO -2.45
       carriers. MER, CSI, CFO_EST and INT_EST as in ``top_cold_2k``. The CI case sends 32
       symbols of the same case instead of 40 and needs four output symbols.
     - 8K end to end, fractional CFO near half a carrier in 8K
     - Passes
   * - ``top_first_symbols_2k`` (accept)
     - The first four output symbols after a cold start each within 1 dB of the genie, whose
       history starts at the same symbol.
     - DR-05
     - Passes
   * - ``top_sco_start_2k_p200``, ``_m200`` (accept)
     - Cold start in 2K GI 1/32 at +200 and -200 ppm, 25 dB AWGN, with the reset loop settings
       (F = 1, M = 30, SCO gains 3/4 and 1/16 in gear 0) and the seed on. Every output symbol
       must match its transmitted symbol, the first must carry GAP, and the MER over all of them
       from the first must be within 1 dB of the genie. Each of the first eight output symbols
       is also checked on its own. The seed and the word at the start of tracking are reported.
     - Output after a cold start, SCO seed
     - Passes
   * - ``top_sco_start_static_2k_p200``, ``_m200`` (accept), ``top_sco_start_static_2k_ci``
     - The same checks in 2K GI 1/4 through the quasi-static 5.2 us exponential channel, 84
       symbols. The CSI of every output symbol must also follow the model across the carriers
       (correlation 0.95 or more, best at no shift), as in every multipath case. The CI case
       runs -200 ppm on a channel of its own draw with 40 symbols.
     - SCO seed in a frequency-selective channel
     - Passes
   * - ``acc_sco_start_8k_p200``, ``_m200`` (accept)
     - The same checks on the full build in 8K GI 1/4 (2.05 samples of drift per symbol), 36
       symbols.
     - SCO seed in 8K
     - Passes. Every output symbol matched, the first eight at worst 0.15 and 0.32 dB from
       the genie, CSI correlation at least 0.987 and 0.975 over the two judged symbols
   * - ``top_spacing_random`` (accept)
     - Cold start with input spacing 8 to 14 clocks.
     - Input rate
     - Passes
   * - ``top_int_offset_m32`` ... ``_p32`` (accept)
     - Cold start at integer CFO -32, -1, 0, +1 and +32 carriers, INT_EST and CFO_EST.
     - DR-01
     - Pass
   * - ``top_sp_phase_0`` ... ``_3`` (accept)
     - Cold start on streams whose first symbol has each scattered-pilot phase.
     - DR-11
     - Pass
   * - ``top_track_2k`` (accept)
     - 100 Hz CFO at 10 dB in 2K with KP, KI = 1/16, 1/32. The residual is CFO_EST, the total
       derotator word, 100 symbol periods after tracking starts, converted to Hz with the 8 MHz
       2K carrier spacing (4464 Hz), and must be 2 Hz or less.
     - Frequency tracking target, DR-13
     - Passes
   * - ``top_backpressure`` (accept)
     - 64-QAM stream with TREADY high 55% of the time at random, no drop allowed.
     - DR-14
     - Passes
   * - ``top_stall_drop``
     - Output stalled for four symbol periods, whole-symbol drops, drop flag and OUT_DROP.
     - Stall longer than the output buffer
     - Passes
   * - ``top_reset_traffic``
     - Reset in the middle of traffic with input running, then an APB read and an input
       sample in the first cycle after reset, reset values, and a second cold start to output
       (``traffic_2k_64qam`` run for 88 symbols, because that start is held for the SCO loop).
     - Reset under traffic
     - Passes
   * - ``top_reset_pulse`` (accept)
     - The same with a reset of exactly one clock (``+RESET_CLOCKS=1``), taken with every power
       group requested and acknowledged on, so every assertion that looks one clock back sees
       the reset.
     - Reset of one clock
     - Passes
   * - ``top_commit_sweep`` (accept)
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
   * - ``top_mode_change`` (accept)
     - Transmitter switches from GI 1/32 to GI 1/8, firmware commits the new guard at the
       switch. Symbols of each epoch carry that epoch's guard, the symbol in pass 2 at the
       commit and the three held ones leave under the old epoch and none after them, the CSI
       average of each drained symbol is checked against the model with the pilots held at the
       commit, and the output ends in the new epoch.
     - Mode change mid-stream, DR-07
     - Passes
   * - ``top_track_4k`` (accept)
     - As ``top_track_2k`` on the full build in 4K with KP, KI = 1/8, 1/16, residual after 50
       symbols.
     - Frequency tracking target
     - See results
   * - ``acc_sco_2k_awgn_*``, ``acc_sco_2k_static_*``, ``acc_sco_2k_jakes_*`` (accept)
     - The SCO sweep in 2K, one draw per case: +-10, +-50 and +-200 ppm at 25 dB, in AWGN at
       GI 1/32 with the reset ``TRK`` (F/M = 1/30), and through the 5.2 us exponential profile
       at GI 1/4, quasi-static and with Jakes Doppler at fmTU = 0.015, with F/M = 63/2. The
       reset SCO gains are used. ``SCO_EST`` is read twice per symbol period from the start of
       tracking. The residual is the RMS of ``SCO_EST`` against the true ratio over the
       residual window of the specification (symbols 206 to 935 of tracking at 63/2, 306 to
       1535 at 1/30) and must be 2 ppm or less. Every read from symbol 60 on must be within the
       10 ppm pull-in bound. The window must hold at least one batch update (``SCO_BATCH``
       [31:16] counted at both ends of it), ``DETECT.SCO_BATCH`` must be set at its end, and a
       run whose stimulus ends inside the window fails. Every output symbol must match its
       transmitted symbol and lie within 1 dB of the genie on its own, or within 3 dB in Jakes,
       where the block and the genie differ by up to about 2.3 dB on single symbols in either
       direction. The MER over the run keeps its 1 dB in every channel. At the rate of the CI
       case (about 80,000 clocks per CPU-second) a fading run simulates for about 8 CPU-minutes
       and an AWGN run for about 11, and each case takes about 7 CPU-minutes to generate.
     - SCO tracking target, DR-02, DC-R14, DC-R15, DC-R18
     - Residual 0.500 (Jakes +200), 1.496 (Jakes −200), 0.654 (Jakes −50), 0.397 (Jakes +10), 0.030
       (quasi-static −200) and 0.004 ppm RMS (AWGN +200), pull-in at most 4.66 ppm. The
       fading cases but Jakes −200 fail on single symbols below the genie (5 to 41 of 924),
       while their MER over the run is 1.2 to 2.3 dB above the genie's. The others have not
       run
   * - ``top_sco_2k_awgn_p200``, ``_m200``, ``top_sco_2k_static_m200``,
       ``top_sco_2k_jakes_p200``, ``_m200`` (accept)
     - The same runs as the sweep cases of the same channel and SCO, kept under their
       earlier names.
     - SCO tracking target in fading, DC-6
     - Not yet run on the new loop
   * - ``acc_sco_8k_jakes_m200`` (accept)
     - The sweep checks on the full build in 8K GI 1/4, Jakes, -200 ppm, F/M = 63/2, over the
       same window in symbols. The case holds 980 symbols, and the run takes about 157,000
       kcycles, about 46 CPU-minutes at the 57,000 clocks per CPU-second of a short 8K run. The
       case takes an estimated 16 CPU-minutes to generate, and its ground truth about 1 GB of
       testbench memory.
     - SCO tracking target in 8K
     - Not yet run on the new loop
   * - ``acc_sco_start_jakes_2k_*``, ``acc_sco_start_jakes_noseed_2k_*`` (accept)
     - Cold starts in 2K GI 1/4 Jakes at +-10, +-50 and +-200 ppm, F/M = 63/2, with
       ``TRK.SEED`` at 1 and at 0 on the same draw, 240 symbols. Every output symbol must match
       its transmitted symbol and lie within 1 dB of the genie, and every ``SCO_EST`` read
       from symbol 60 of tracking to the end must be within the 10 ppm pull-in bound. The
       run must also hold a batch update and end with ``DETECT.SCO_BATCH`` set. About
       2 CPU-minutes of simulation each, and 2 to generate each draw.
     - Pull-in and output release in a moving channel, DC-R16
     - −200 ppm with the seed passed (pull-in 1.47 ppm). +200 ppm without it failed on 15
       symbols more than 3 dB below the genie, with the pull-in at 1.65 ppm. The others have
       not run
   * - ``acc_sco_keep_lock_lost_2k``, ``acc_sco_keep_guard_2k`` (accept)
     - A converged loop word across loss of lock and across a guard change, 2K Jakes at +200 ppm,
       F/M = 63/2. In the first case a 40 dB fade of the signal alone (six symbol periods from
       stream symbol 290) makes the lock test fail, and in the second the transmitter moves from GI
       1/4 to 1/8 after 290 symbols while the block runs in automatic mode. About 140 symbols follow
       the event. Before the event the word must be batch-driven, in the steady gear and within the
       pull-in bound. From the moment tracking is left until it is reached again ``SCO_EST`` is read
       16 times a period and must not move, and ``DETECT.SCO_BATCH`` must stay set. Tracking must
       resume in the steady gear, a batch update must follow, and every read from the event on must
       be within the pull-in bound. Every output symbol except those sent from four periods before
       the event to one after it is judged against the genie. About 4 CPU-minutes of simulation
       and 3 of generation each.
     - Survival of the loop word, DC-R17
     - ``SCO_EST`` moved by 0.0000 ppm through both acquisitions and stayed batch-driven, 0.46
       and 1.07 ppm from the truth. Both fail on 12 and 6 symbols more than 3 dB below the genie
   * - ``top_sco_jakes_ci``
     - CI case of the pull-in: 2K GI 1/4 Jakes at -200 ppm, F/M = 63/2, 175 symbols. The
       first batch update must come within 140 symbol periods of the start of tracking, and
       every ``SCO_EST`` read from symbol 60 to two periods after that update must be within
       the pull-in bound. Every output symbol is judged against the genie. The run took 80
       CPU-seconds and the case 74 CPU-seconds to generate.
     - Pull-in bound and the first batch update
     - Known failure. The first batch update came 125.3 periods into tracking and the bound
       held (2.66 ppm at worst from symbol 60), but 18 of the 88 output symbols were 1.0 to
       2.27 dB below the genie on their own, 14 of them after symbol 60, while the MER over
       all of them was 13.66 dB against the genie's 12.31 dB
   * - ``top_slip_200ppm_slow``, ``_fast`` (accept)
     - 2K GI 1/4 at -200 and +200 ppm with ``TRK.SEED`` = 0. Every output symbol must match
       its transmitted symbol, the first carries ``GAP`` and each of the first eight is within
       1 dB of the genie. MER within 1 dB of the genie (given the true SCO) over the symbols
       after 80 of tracking, and at least two slips counted. The unseeded loop pulls in before
       the first output symbol, so every slip comes while the output is held, and the check
       of the symbols around a slip (worst of three no more than 1 dB further below the genie
       than the symbols 4 to 8 away) is off (``+SLIP_OUTPUT_AROUND=0``). ``top_delay_step_2k``
       keeps a slip with output on both sides in CI.
     - MER target at 200 ppm, slip during drift, DR-04
     - See results
   * - ``top_slip_200ppm_ci``
     - The checks of ``top_slip_200ppm_slow`` on a 76-symbol stream at -200 ppm, with the MER
       taken after 14 symbols of tracking and at least 8 symbols.
     - Slip during drift
     - See results
   * - ``top_slip_pilot_8_2_2k``, ``top_slip_pilot_16_4_2k`` (accept)
     - The checks of ``top_slip_200ppm_slow`` and ``_fast`` with scattered pilots at spacing 8
       (shift 2) and 16 (shift 4).
     - Slip during drift with every scattered-pilot pattern
     - See results
   * - ``top_dropout``
     - Input dropout of 1.5 symbol periods in the middle of a window, after 42 symbols, once
       the SCO hold of the cold start has released the output. At least 24 symbols out,
       DROPOUT counted, warm-start figure of 4 symbol periods or less.
     - DR-10, DR-11
     - See results
   * - ``top_dropout_acq``
     - A dropout during cold acquisition, then acquisition to output.
     - DR-10
     - See results
   * - ``top_dc_offset`` (accept)
     - A front-end DC offset of 5 % of full scale on both rails. MER from input sample 163,840,
       five time constants of the default DC pole.
     - DC removal
     - See results
   * - ``top_sleep_ret_2k``, ``top_sleep_off_2k`` (accept)
     - Sleep in tracking with retention, and with power-off, a burst gap with no input, and a
       wake. Drain, power order, ASLEEP, warm-start figure of 4 symbol periods or less, index
       through the gap, GAP flag, MER after the wake.
     - Time slicing, DR-05, DR-10
     - See results
   * - ``top_sleep_burst_end_2k``, ``top_sleep_burst_end_off_2k`` (accept)
     - A warm sleep with retention written in the clock the burst ends, and one with power-off
       written 3 clocks later. The bench finds the last sent symbol whose window lies whole
       before the gap from the stimulus alone (window start Ng/8 before the end of the guard,
       no window end within Ng/4 of the gap). Every sent symbol from the first output up to
       that one must leave the block and none after it, at least 3 are drained, and each
       drained symbol is within the MER margin of the genie. ASLEEP within 13,500 clocks
       (the 1,024-clock dropout time, three drain passes and read-outs of 3,411 clocks, five
       acknowledges of at most 320 clocks, pipeline latency and polling), every group in
       retention or off, no DROPOUT and no output drop. After the wake the warm-start figure,
       index, GAP flag and MER are checked as in ``top_sleep_ret_2k``.
     - Time slicing, DR-05, DR-10
     - See results
   * - ``top_wake_drift_2k`` (accept)
     - As ``top_sleep_ret_2k`` with the receiver clock 768 samples (3 Ng) off during the gap.
       Both verifications fail, WARM_FAIL is counted, cold acquisition locks again.
     - A wake with drift beyond the guard
     - See results
   * - ``top_drain_stall_2k``, ``top_drain_slow_8k`` (accept)
     - Sleep with the sink stalled, right after a whole symbol, for three drain timeouts and
       two symbol periods. The next symbol waits at its header, so the three drained symbols
       find no room and are dropped at their drain timeouts, with the DROP flag after the wake.
       The waiting symbol must leave whole once the stall ends, and group 4 must then be down
       with ``OUT_HELD`` clear. If the output group's own wait ended first, the sleep must
       have completed with ``OUT_HELD`` set and group 4 on. An 8K sleep with
       ``PWR_OFF`` and a sink that takes one beat per 8 clocks (no drop). In the 8K case every
       drained symbol must have left whole before group 4 is asked to leave on, and no beat may
       leave after that request. ``acc_drain_slow_ret_8k`` (accept) is the same with retention.
     - SR-3, DC-R3
     - See results
   * - ``top_sleep_stop_2k``
     - Sleep with ``PWR_OFF`` requested in the middle of a window, so that window is the last one
       captured. The sink stops right after the symbol before it, so the last one waits at its
       header. At ``ASLEEP`` groups 0 to 3 must be off, group 4 on and ``OUT_HELD`` set, and no
       symbol may have been dropped. Once the sink takes again exactly the 1,706 beats of the
       held symbol must leave, that symbol whole, and group 4 must then be off with
       ``OUT_HELD`` clear. After the wake only later symbols may leave, the first with GAP and
       without DROP. Warm start and MER as in ``top_sleep_off_2k``.
     - Output group held, DC-R3, DC-R7
     - See results
   * - ``top_sleep_stop_mid_2k`` (accept)
     - As ``top_sleep_stop_2k``, on ``traffic_2k_64qam`` (2K GI 1/16, no burst gap, so the
       longer drain does not run into one), with the sink stopped after the 700th carrier of
       the symbol before the last window. The last window then finds no room, so it must be
       dropped and
       counted, and no earlier than 2^17 clocks after the stop. The held symbol must then
       leave its other 1,005 carriers whole, and the first symbol after the wake must carry
       GAP and DROP.
     - Output group held inside a symbol, DC-R7
     - See results
   * - ``top_sleep_stop_wake_2k`` (accept)
     - As ``top_sleep_stop_2k``, with the wake while group 4 is still held. At ``PWR_READY``
       the header must still wait on the stream with ``OUT_HELD`` clear. The sink takes again
       a symbol period later, and exactly the 1,706 beats of the held symbol must leave before
       the new burst, whose first symbol carries GAP and no DROP.
     - Wake with the output group held, DC-R7
     - See results
   * - ``top_sleep_race_2k`` (accept)
     - 12 sleeps on a continuous 2K GI 1/32 stream, each ``CTRL.SLEEP`` write placed at a
       chosen clock from a boundary: every clock from 1 before the boundary to 4 after it and
       every clock from 4 before the window start planned at that boundary to 1 after it.
       ``RACE_WRITES`` above 12 adds writes at random clocks in between. Each sleep must reach
       ASLEEP and track again after the wake, every output symbol is checked, and the
       assertions of the design (among them ``a_no_window_start_asleep``) must stay silent. The
       offset of each write is measured from the access phase to the boundary that came.
     - Time slicing
     - See results
   * - ``acc_park_race_2k``, ``acc_restore_race_2k``, ``acc_commit_race_2k`` (accept)
     - The same placement for ``SCAN.PARK``, ``SCAN.RESTORE`` and a restart commit (``MODE.AUTO``
       flipped), 8 writes each at the clocks 1 before to 2 after the boundary and 2 before to
       1 after the window start. The tuner model answers without changing the input, so the
       scanned channel is the live one. A restore is placed against the boundaries of the
       scanned channel once it tracks. Every park must raise exactly one retune request and
       leave its slot valid. From the second write on, each write comes about three symbol
       periods after the branch tracks again, before the fourth data symbol has been captured
       in some of them, so those drains must drop the held symbols.
     - Background scan, restart commit
     - See results
   * - ``top_commit_race_boundary_2k`` (accept), ``top_park_race_boundary_2k``
     - Short cases of the two placements above. The commit case writes two restart commits,
       the second with its access phase in the boundary clock about three symbol periods
       after the relock, where only three data symbols are held. The park case writes one
       park in the boundary clock and restores it. Each fails unless its last write lands
       in the boundary clock (``RACE_LANDED``).
     - Background scan, restart commit
     - See results
   * - ``top_restore_race_start_2k`` (accept)
     - One park and one restore, the restore with its access phase one clock before a window
       start of the scanned channel (``RACE_LANDED_START`` = −1). There the restore stops the
       branch in the clock of the window's first sample, which the window unit must hold
       back, so ``a_window_with_timing`` must stay silent and the live channel must track
       again.
     - Background scan
     - See results
   * - ``top_restart_race_sample_2k`` (accept), ``top_sleep_race_sample_2k``
     - A cold restart (``CTRL.ENABLE`` cleared while tracking, then set) and a cold sleep
       (``CTRL.SLEEP`` in cold acquisition, states 3 to 6), each placed so that the
       synchronizer sees the write in the clock of a window sample. The testbench first
       measures the clocks from a ``CTRL`` write to the synchronizer with an enable toggle
       before any input, then times the write from the spacing of the last two samples of the
       window being captured. A try counts only if the window unit's output gate held a sample
       back, and up to four tries are made. No window sample may leave without timing (counted
       in the testbench and by ``a_window_with_timing``), the sleep must be cold, and after the
       enable or the wake the branch must track again and output four symbols, each within 1 dB
       of the genie. A restart commit cannot land there, because it is taken at a boundary or
       without timing, and a window ends Ng/8 samples (at least 8) before the next boundary.
     - Cold restart and cold sleep on a window sample
     - See results
   * - ``top_power_handshake``
     - Power-up with acknowledges up to 2 us late, handshake rules.
     - Power handshake
     - See results
   * - ``top_blind_2k_g0`` ... ``g3`` (accept)
     - Cold start with ``MODE.AUTO`` on the 2K build at each guard. DETECT, header mode and
       guard, MER.
     - Blind detection
     - See results
   * - ``top_auto_guard_2k`` (accept), ``top_auto_guard_early_2k``
     - In automatic mode the transmitter switches from GI 1/32 to GI 1/8, after the first output
       and early. MODE_CHANGE or LOCK_LOST counted, GAP, output in the new guard, no symbol
       output under the wrong guard. DETECT is read twice per symbol period, and MODE_CHANGE
       must count once, with its status bit set, for every change of the detected pair.
     - A mode change mid-stream, without firmware
     - See results
   * - ``top_scan_2k``, ``top_scan_late_ack_2k`` (accept)
     - Park after six output symbols, drain before the retune request, cold acquisition of the
       scanned channel (CFO_EST within 0.05 carriers, INT_EST exact, TIMING_EST within 1.5
       samples, SCO_EST within 4 ppm, DETECT), restore, GAP with an index that counts the gap,
       the first four symbols within 1 dB of the genie, INT_EST of the live channel again. The
       second test acknowledges the restore 147,456 clocks late and checks that nothing of the
       scanned channel is output after the restore is written.
     - Background scan, SR-2
     - See results
   * - ``top_scan_auto_2k`` (accept)
     - As ``top_scan_2k`` in automatic mode, with the scanned channel at GI 1/4 and the live
       one at GI 1/8.
     - Scan with blind detection
     - See results
   * - ``top_scan_refuse_2k``, ``top_scan_park_early_2k`` (accept), ``top_scan_timeout_2k``
     - Every refused ``SCAN`` write gets PSLVERR (disabled, no input, both bits, empty slots,
       a busy slot, a park while the scanned channel acquires, a restore around sleep, a park
       before the symbol rate is measured). An acknowledge that never comes raises
       RETUNE_TIMEOUT, the interrupt and error status, and the branch stays parked.
     - Scan refusals, tuner handshake
     - See results
   * - ``top_scan_park_stop_2k``, ``top_scan_park_stop_late_2k`` (accept), ``acc_scan_park_stop_8k``
       (accept)
     - As ``top_scan_2k``, with the front end silent until the tuner has moved, from the park
       write (``STOP_AT_PARK``) or from halfway through the next window, after the first
       boundary of the park's wait (``STOP_LATE``). The park itself is written halfway
       through a window, and the testbench counts the boundaries between the write and the
       stop (0 and 1). At least three symbols must drain before the retune request, which must
       rise within ``REQUEST_LIMIT`` clocks of the stop (15,000 in 2K, 58,000 in 8K) without
       a ``DROPOUT``. Every symbol whose window lay whole before the first missing input line
       must have left the block by then, no later one may, none may carry DROP, and the
       drained ones must each be within 1 dB of the genie. The restore must find the live
       channel where the slot timer predicts it (no WARM_FAIL, an index that counts the gap,
       the first four symbols within 1 dB of the genie). The 8K case runs at GI 1/32 and
       restores as soon as the park's handshake has ended (``SCAN_SYMBOLS`` = 0).
     - Park as the input stops
     - See results
   * - ``top_scan_park_disable_2k`` (accept)
     - ``CTRL.ENABLE`` cleared half a symbol period after a park, while it waits for its
       boundaries, and then 6,000 clocks after a park written as the input stops, while it
       waits for the FFT or its drain (the testbench reads the unit's state). ``SCAN.BUSY``
       must fall within 2 clocks of the write's access phase, ``SCAN`` must read idle with no
       slot valid and ``ACQ_STATE`` idle two symbol periods later, and no retune request may
       rise at any time. Once enabled again the branch must output six live symbols within 52
       symbol periods, none unmatched, the first with GAP and the first four within 1 dB of
       the genie. The live case runs 150 symbols, because each cold start takes about 37
       symbol periods to its first output.
     - Disable during a park
     - See results
   * - ``top_scan_sleep_2k``
     - ``CTRL.SLEEP`` written just after a park, with a tuner that never acknowledges. At
       least three symbols drain, ASLEEP must follow within 4,400 clocks of the retune request
       with the request still high and ``SCAN`` reading busy with slot 0 valid. After the wake
       a cold start on the live channel must output four symbols, the first with GAP and each
       within 1 dB of the genie, RETUNE_TIMEOUT must count once and a new park is refused.
     - Sleep during a park
     - See results
   * - ``top_scan_sleep_restore_2k`` (accept)
     - ``CTRL.SLEEP`` written while a restore waits for the tuner, which acknowledges 20,000
       clocks after the request, once the block is asleep. The restore must load nothing, so
       the block stays asleep with ``SCAN`` idle and slot 0 still valid. After the wake a
       cold start on the live channel must output four symbols, the first with GAP and each
       within 1 dB of the genie, without WARM_FAIL.
     - Sleep during a restore
     - See results
   * - ``top_bandwidth_2k`` (accept)
     - The transmitter goes from 8 to 7 to 6 MHz under traffic with the front end at the 8 MHz
       rate. Firmware follows with restart commits. Each epoch locks and outputs, the held
       symbols drain under the old epoch, every symbol's bandwidth matches its epoch.
     - Live reconfiguration, DR-07
     - See results
   * - ``top_commit_boundary_2k``
     - Gain-only commits whose access phase is in the boundary clock, one clock before and one
       clock after it, timed from the internal boundary strobe.
     - A commit on the boundary cycle
     - See results
   * - ``top_restart_map_2k``, ``top_restart_boost_2k``, ``top_restart_pilot_2k`` (accept)
     - Restart commits of the carrier map, the boost and the scattered-pilot pattern
       mid-stream: drain under the old bank, MAP_BUSY and a refused MAP write during the drain,
       GAP, relock and output under the new bank, then a gain-only commit that keeps the new
       map.
     - DR-07, DR-08
     - See results
   * - ``top_pilot_dense_2k``, ``top_pilot_8_2_2k``, ``top_pilot_16_4_2k`` (accept),
       ``acc_pilot_dense_8k`` (accept)
     - Cold starts with the scattered-pilot patterns 4/1, 8/2 and 16/4 in 2K, 16/4 on the reset
       FIR set 0, and 4/1 in 8K. At least 8 output symbols, with an MER within 1 dB of the
       reference model's.
     - Every scattered-pilot pattern
     - See results
   * - ``che_unit_2k_shift1``, ``_shift2``, ``_shift4``, ``che_unit_8k_shift1``, ``_shift2``,
       ``_shift4``
     - The estimator unit bench of ``che_unit_2k`` and ``che_unit_8k`` with pilots of the
       given shift and coefficient sets of as many phases, against its model. The delay is
       checked on every pilot with shifts 2 and 4 and on every third pilot with shift 1, and
       against the true delay of single paths in every guard.
     - Every scattered-pilot pattern, 8K grid depth
     - See results
   * - ``top_commit_nogap_2k`` (accept)
     - Four commits of FIR set, loop gains and CSI gain under traffic. No GAP or DROP after the
       first symbol, every symbol checked against its epoch's set and gain.
     - Commits with no break
     - See results
   * - ``top_drift_2k``
     - The transmitter's timing steps 80 samples late (2.5 guards) after 42 symbols of a 2K
       GI 1/32 stream. DRIFT counted once and its status bit set, the first symbol out after the
       event with GAP, nothing sent before the event out after it, at least four symbols after
       it. MER within 1 dB of the model over the symbols before the step and over those after
       the event, and for each of the first four after it. The symbols in between see part of the
       previous symbol in their window, so their MER is only reported and their CSI is not
       judged. The branch may come back by a warm verify or, after WARM_FAIL, by a cold start.
     - Drift past the guard
     - See results
   * - ``top_delay_step_2k``
     - The channel delay steps by 48 samples (3/4 of the guard) after 70 symbols of a 2K GI 1/32
       stream, which keeps every window inside the cyclic prefix. No LOCK_LOST, slips counted,
       DELAY_EST back within 1.5 samples of 0 at the end, and MER within 1 dB of the model over
       the symbols whose model estimate uses pilots from one side of the step only. The CSI of
       the other symbols is not judged.
     - Window following a delay step
     - See results
   * - ``top_delay_step_small_2k`` (accept), ``top_delay_step_small_late_2k`` (accept)
     - The channel delay steps by 4 samples, under the hold limit of 6.76 samples, in a 2K GI 1/32
       stream at 25 dB with the receiver clock 100 ppm fast, the reset loop settings and the seed
       on. The step comes after 70 symbols, about 47 symbol periods into tracking (the first
       segment was 30 symbols before the SCO pull-in held the output of a cold start for 36
       symbols), and in the accept case after 34, about 11 periods in. Both cases share their
       seed, so only the step moves. SCO_EST is read once per symbol period from symbol 40 of
       tracking, after the pull-in, to the end of the stream, and every read must lie within
       2 ppm of the true ratio, at least 4 of them
       before the step and 16 after it. CFO_EST is read with it, and its largest distance from
       the true offset on each side of the step is reported but not judged. Slips must follow the step, DELAY_EST must end within
       1.5 samples of 0, and neither DRIFT nor LOCK_LOST may count. Every output symbol must
       match its transmitted symbol and none may fall more than 3 dB below the model. The MER
       on each side of the step must be within 1 dB of the model. The three symbols before the
       step and the three from it are only reported, because their channel estimates mix pilots
       from both sides of the step, as the model's do (-9 dB and below on four of them).
     - A delay step below the hold limit, slips kept out of the SCO error
     - Pass. After the step SCO_EST stays within 0.23 ppm (after 30 symbols) and 0.49 ppm
       (after 34), CFO_EST within 0.0002 carriers, and no symbol falls more than 3 dB below
       the model. The MER after the step is 23.59 dB against the model's 23.72 dB in both
   * - ``top_delay_step_alias_2k`` (accept)
     - The same checks as the small delay steps on a 2K GI 1/4 stream whose channel delay
       steps by 171 samples after 30 symbols. The pair pilots lie 12 carriers apart, so the
       step is N/12 plus 0.3 samples and the fits read only the 0.3 samples.
     - A delay step that the pair products alias
     - Known failure. SCO_EST is 24.28 ppm off 5 periods after the step, CFO_EST 0.035
       carriers, and 7 symbols fall 3.3 to 5.3 dB below the model. Two checks fail for other
       reasons. SCO_EST is 2.87 ppm off before the step, and no slip comes because the
       delay measurement aliases the step as well
   * - ``top_warm_step_2k``
     - Two dropouts in a 2K GI 1/32 stream at 25 dB, -6 ppm, with the reset registers, 1.5 symbol
       periods and 80 samples long, each while output flows. The channel delay steps by +4
       samples at data symbol 3 of the first warm start and by -4 at data symbol 5 of the second,
       counted from the first data window after the verify (``STEP_DATA_SYMBOLS``). The test
       fails when a warm start puts the step on another data symbol. ``CFO_EST`` is read at the
       middle of every window, and across the step symbol and the next one the word may move by
       at most 4,000 (0.0019 carriers, derived in ``dv/top/test.mk`` from the gear-0 gains and the
       CPE noise), as may every other pair of updates in the warm start. ``SCO_EST`` must stay
       within 10 ppm of the truth from the first data symbol. Every output symbol must match its
       sent symbol, and each one outside the six whose estimates span the step must be within
       1 dB of the genie, at least 8 of them after the step. DROPOUT counts 2, with no
       WARM_FAIL, LOCK_LOST or DRIFT.
     - A delay step in the first data symbols of a warm start after a dropout
     - Passes. The CFO word did not move across either step (largest move over two other
       symbols 555), ``SCO_EST`` within 0.30 ppm, and the symbols after the steps read 23.74 dB
       against the genie's 23.78 and 23.76 dB, the worst 0.11 dB below it
   * - ``top_warm_step_sco_2k`` (accept)
     - A dropout of 1.5 periods in a 2K GI 1/16 stream with the receiver clock 25 ppm fast
       (``SCO_EST`` -25 ppm), while the SCO loop is still in its pull-in gear (``DETECT`` checked at
       the dropout), and a +3-sample delay step at data symbol 5 of the warm start.
       ``CTRL.SLEEP`` follows in the middle of the window five symbols after the step, and at
       least 3 symbols must drain. The checks of ``top_warm_step_2k``, with the drained symbols
       judged against 1 dB.
     - A delay step in the pull-in gear after a warm start, the drain behind it
     - Passes. The CFO word did not move across the step, ``SCO_EST`` stayed within 0.22 ppm,
       4 symbols drained, and the three after the step read 23.20 dB against the genie's
       23.33 dB
   * - ``acc_wake_step_2k`` (accept)
     - A sleep 2.5 periods before a burst gap of 12 periods in a 2K GI 1/32 stream at 8 ppm, a
       wake one period before the input resumes, and a +4-sample delay step at data symbol 5
       after the wake. The checks of ``top_warm_step_2k``, with at least 12 symbols after the
       step.
     - A delay step early in a wake
     - Passes. The CFO word did not move across the step, ``SCO_EST`` stayed within 0.33 ppm,
       and the 14 symbols after the step read 23.61 dB against the genie's 23.72 dB
   * - ``acc_steps_wake_step_2k`` (accept)
     - Three sleeps and wakes across burst gaps of 8 periods in a 2K GI 1/32 stream at 12 ppm,
       with delay steps that raise the delay test's mean change: -7 samples in the cold start,
       -6 in the first gap, +12 at output symbol 7 of the first wake, and -7 and +14 at output
       symbols 7 and 9 of the second, which sleeps two symbols later. The third wake steps by
       +4 at data symbol 5. Every step is placed as the test expects (``STEP_DATA_SYMBOLS``),
       the CFO word may move by at most 4,000 over any two updates, ``SCO_EST`` must stay within
       10 ppm of the truth, and every symbol outside the spans of the steps must be within 1 dB
       of the genie, at least 14 of them after the last step.
     - A delay step early in a wake after a run of earlier steps
     - Passes. The CFO word did not move over any step, ``SCO_EST`` stayed within 0.40 ppm and
       the 16 symbols after the last step read 23.69 dB against the genie's 23.77 dB
   * - ``top_warm_step_late_2k`` (accept)
     - The first dropout of ``top_warm_step_2k`` with its +4-sample step at data symbol 12, where
       the fits before the step give the step mark its reference. The same checks.
     - Control of the warm-start step tests
     - Passes. The CFO word did not move on the step symbol or the three after it, the largest
       move over two other symbols was 950, ``SCO_EST`` stayed within 0.08 ppm of the truth and
       the 17 judged symbols within 0.13 dB of the genie
   * - ``top_noise_step_2k`` (accept), ``top_noise_step_minus_2k`` (accept)
     - 2K GI 1/8, 25 dB AWGN, CFO 1.197 carriers, -42.6 ppm, ``TRK`` F/M 1/2 and ``ACQ.N_LOSS`` 2.
       Once ``DETECT.SCO_BATCH`` is set (checked) the input carries noise alone for 4 periods
       and LOCK_LOST must count. The cold start keeps the SCO word, so it outputs from its first
       data symbol, and the channel delay steps by +4 samples (-4 in the accept case) at its
       data symbol 3. The checks of ``top_warm_step_2k`` apply from that data symbol on, with
       at least 16 symbols judged after the step. The symbols sent in the four periods before
       the noise are not judged, and of the first symbols after it only those whose estimates
       span the step may match nothing.
     - A delay step that only the channel delay can mark, after a stretch of noise
     - Pass. The CFO word did not move on the step symbol or the three after it, and the 16
       symbols after the step read 23.32 to 23.77 dB (23.42 to 23.78 dB for -4) against the
       genie's 23.7 dB
   * - ``top_step_warm_noise_2k`` (accept), ``acc_step_warm_noise_short_2k`` (accept)
     - 2K GI 1/32, 25 dB AWGN. Four periods of noise alone over sent symbols 45 to 48 with
       ``ACQ.N_LOSS`` 6, so lock is kept, then a dropout of 1.5 periods and a +4-sample step at
       data symbol 3 of the warm start. The accept case runs one period of noise with
       ``N_LOSS`` 3. The checks of ``top_warm_step_2k``
     - A delay step at a warm start after noise that the lock tests ride out
     - Pass. The CFO word did not move across the step (largest other move 790), ``SCO_EST``
       within 0.15 ppm, worst symbol 0.13 dB below the genie
   * - ``top_step_hold_end_2k``, ``acc_step_hold_end_tracking_2k`` (accept)
     - A +7-sample step before a dropout, then +16 at data symbol 3 of the warm start and +4 at
       data symbol 7, the first after its hold, where the fits have no reference. The accept
       control runs the hold end in steady tracking after a cold start, with the CFO loop in
       gear 1. The checks of ``top_warm_step_2k``
     - A delay step at the end of a hold
     - Pass. The CFO word did not move across either step, ``SCO_EST`` within 0.61 ppm, worst
       symbol 0.27 dB below the genie
   * - ``acc_step_restore_2k`` (accept)
     - Steps of +7, +6, +7 and +7 samples five symbols apart on the live 2K GI 1/8 channel, a
       park one symbol into the hold of the last, a restore, and +4 at data symbol 3 of the
       restored channel. The checks of ``top_warm_step_2k``
     - A delay step after a restore that follows earlier steps
     - Passes. The CFO word did not move across the step, ``SCO_EST`` within 0.01 ppm, worst
       symbol 0.16 dB below the genie
   * - ``top_int_fail_2k``
     - Firmware loads an evenly spaced continual-pilot list that the transmitter does not use.
       INT_FAIL must count four times within 40 symbol periods, with its status bit set, while
       LOCK stays clear, tracking is never reached and no symbol is output. The retry rule is
       checked on the synchronizer's own boundaries: the four failures must come exactly three
       boundaries apart with no cold launch between them, and the fourth must launch cold
       acquisition in the clock of its event. A restart commit of the right map then leads to
       six output symbols within 50 symbol periods, with INT_EST exact and MER within 1 dB of
       the model.
     - Integer search failure
     - See results
   * - ``top_int_fail_4k``, ``top_int_fail_8k`` (accept)
     - The same failures in 4K and 8K GI 1/32, whose period is the shortest against the
       transform and the search, with lists of the mode's length (89 and 177 entries) that the
       transmitter does not use. INT_FAIL must count four times within 30 symbol periods,
       three boundaries apart, with the fourth launching cold acquisition in its clock. The test
       reports the clocks from the boundary before each failure. The recovery after the right
       map is left to the 2K case (``+INT_RECOVER=0``).
     - Retry spacing in 4K and 8K
     - Pass. Four failures in 23.3 periods, 3 boundaries apart, each 11,776 clocks (4K) and
       25,445 clocks (8K) after the boundary before it, against periods of 67,584 and 135,168
   * - ``top_sleep_guard_stop_2k`` (accept)
     - As ``top_sleep_burst_end_2k`` on 2K GI 1/4 (``sleep_guard_2k``), with the input stopping
       and ``CTRL.SLEEP`` written 696 input samples into the guard of sent symbol 50, 200
       samples before its window opens. That window never opens, so the wait must end on the
       dropout time and symbols 47 to 49 must drain and leave the block, with the same limits
       and checks.
     - Sleep before the planned window opens
     - Passes. Asleep 11,522 clocks after the request, 4 symbols drained, warm start 3.04
   * - ``top_scan_park_guard_2k`` (accept)
     - As ``top_scan_park_stop_2k``, with the park written and the input stopped 200 input
       samples before a window opens (``STOP_BEFORE_WINDOW``). The retune request must rise
       within 17,800 clocks of the stop (the interface's bound for a stop in a guard).
     - Park before the planned window opens
     - Passes. Retune request 15,607 clocks after the stop
   * - ``top_sleep_slow_drain_2k`` (accept), ``acc_sleep_slow_drain_8k`` (accept)
     - As ``top_sleep_ret_2k`` on 2K GI 1/32 with a sink that takes one beat in 16 clocks,
       and on 8K GI 1/4 with one beat in 24 clocks. The sleep is written 2.3 symbol periods
       before the burst gap (``SLEEP_LEAD``), so the input stops after the sleep's second
       boundary while the drain runs. The wake must be warm (no WARM_FAIL, first window within
       4 symbol periods of the input) with the index counting through the gap.
     - Symbol timer coasting through a long drain
     - Pass. Warm start 2.57 symbol periods in 2K and 3.67 in 8K
   * - ``top_scan_restore_held_2k`` (accept), ``top_scan_restore_batch_2k`` (accept)
     - As ``top_scan_2k``, with the restore written two symbol periods after the scanned
       channel reads ``LOCK`` with ``ACQ_STATE`` 8, while its output is still held for the SCO
       loop (no scanned symbol may be out yet). The first restored window must come within 4
       symbol periods of the tuner's acknowledge (``RESTORE_LIMIT``), followed by six live
       symbols. The second test runs the live channel at F/M 1/2 and parks only once
       ``DETECT.SCO_BATCH`` is set.
     - Restore while the scanned output is held
     - Pass. The first restored window 3.93 symbol periods after input resumed in both
   * - ``top_scan_restore_mer_2k`` (accept)
     - As ``top_scan_2k`` on 2K GI 1/32, with the live channel 3.2777 carriers off and the
       scanned one at -3.3 carriers and 12 ppm (``scan_live_g32_2k``, ``scan_other_g32_2k``).
       Each of the first eight restored symbols must be within 1 dB of the genie
       (``FIRST_SYMBOLS``).
     - MER right after a restore
     - Passes
   * - ``top_sleep_verify_2k`` (accept)
     - A 1.5-period dropout on 2K GI 1/8, then ``CTRL.SLEEP`` a quarter period after
       ``ACQ_STATE`` first reads 9 on the resumed input, and a burst gap about one period
       later (``sleep_verify_2k``). After the wake the start must be warm, within 4 symbol
       periods with GAP and the index counting through the gap. DROPOUT must count once,
       every output symbol must match a sent one, and the first four and the whole run must be
       within 1 dB of the genie. At the end ``CFO_EST`` must be within 0.05 carriers of the
       true offset and ``INT_EST`` exact.
     - Sleep during a warm verify
     - Passes. Warm start 2.66, CFO_EST 0.400 carriers (true 0.400)
   * - ``top_restart_sweep_2k`` (accept)
     - Restart commits (``TRK.GEAR`` toggled) on ``race_2k`` while tracking, each written once
       three symbols of its epoch are out (``RESTART_OUTPUTS``), at four placements spread over
       the symbol period (``RESTART_WRITES``, ``RESTART_PHASE``). The SCO loop is then still in
       its pull-in batches. Each restart must drain under the old epoch, and the next epoch
       must lock and output with GAP. RESTART must count once per commit and every output
       symbol must match a sent one. ``RESTART_STEP`` moves each further restart one output
       symbol later, and with ``RESTART_HELD`` each restart comes two periods after the epoch
       tracks, while its output is still held.
     - Restart commit while tracking
     - Passes. 4 restart commits, 28.52 dB against 28.48 dB
   * - ``top_scan_restore_pull_2k``, ``acc_scan_restore_pull_full`` (accept),
       ``acc_scan_restore_pull_p150_g1``, ``_m170_g2``, ``_p199_g3``, ``_m145_g0`` (accept),
       ``acc_scan_restore_released_2k`` (accept)
     - A cold start with ``TRK.SEED`` = 0 at 145 to 199 ppm, 2K at 25 dB AWGN
       (``scan_pull_2k``, +170 ppm at GI 1/32, and one draw per guard), is parked 9 to 12 symbol
       periods after LOCK (``PARK_AFTER_LOCK``), while nothing is out yet and SCO_EST sits at
       the 100 ppm pull-in clamp. The scanned channel (-3.3 carriers, -12 ppm, same guard)
       locks, and the restore follows 1 to 4 periods later (``RESTORE_AFTER_LOCK``). From the
       acknowledge the test reads SCO_EST and STATUS eight times a period. A pull-in update
       moves SCO_EST by KP times its batch estimate, so the test reads the estimate back from
       the step and finds the update that releases the output: the first whose estimate lies
       within 2^25/(N + Ng), or the fourth of the start, counted with or without the update
       before the park. The first restored header must come after that update, the window of
       the first restored symbol must open under its word, and the output must not be held
       past it. SCO_EST must read the parked word once the slot is loaded, and every restored
       symbol must match a sent one and lie within 1 dB of the genie. The control parks once
       four symbols are out, before the word is batch-driven, and its first restored window
       must open within 4.05 periods of the tuner coming back (4 periods to the boundary, the
       verify's correction of Ng/2 and the window start Ng - 8 samples after the boundary in
       GI 1/32), with an index that counts the gap.
     - Restore of a channel whose output was still held
     - The held cases fail on this design, in all six runs on both builds. The restored
       channel leaves from its first data window after the verify, 7.20 to 7.36 periods after
       the tuner came back and before any pull-in update of its own, and its first symbol
       reads 3.04 to 10.74 dB against the genie's 23.12 to 23.30 dB (6.66 dB in the CI case).
       The control passes, with its first window 3.75 periods after the tuner came back and
       22.99 dB against 23.14 dB
   * - ``top_sleep_sink_gap_2k`` (accept), ``acc_sleep_sink_gap_g0_2k_ret`` ...
       ``acc_sleep_sink_gap_g3_full_off`` (accept)
     - A 2K stream at 25 dB AWGN with a burst gap of 4 symbol periods (``sleep_sink_gap_2k``
       and one case per guard). The sink stops between symbols, so that the output buffer (one
       2K symbol in the 2K build, four in the full build) is full when ``CTRL.SLEEP`` is
       written. The input stops ``SLEEP_LEAD`` periods after the write while the drain waits
       for room, the sink takes again ``SINK_RESUME`` periods after the stop, and the wake
       comes a period before the input resumes. The block must be asleep by then with every
       group in its sleep state and OUT_HELD never set, and the three held symbols must have
       left. DROPOUT and WARM_FAIL must not count, the first window of the new burst must
       open within 4 periods of the input with GAP and an index that counts the gap, and every
       output symbol must match and lie within 1 dB of the genie. Symbols that reach the full
       buffer ahead of the drain are dropped at admission and flagged, as the output buffer
       rules say. The CI case stops the input 0.9 periods after the write and the sink takes
       again 1.55 periods after the stop. The 16 accept cases run every guard with retention
       and with ``PWR_OFF`` on both builds, over writes 0.9, 1.45 and 2.0 periods before the
       stop and sinks taking again 0.65, 1.1 and 1.55 periods after it.
     - Sleep drain that waits for room across the input stop
     - Pass, all 17. Asleep 0.94 to 1.91 periods after the input stopped, one or two symbols
       dropped at admission before the drain, DROPOUT and WARM_FAIL 0, warm start 2.54 to
       2.68 periods
   * - ``top_acq_4k_guard0`` ... ``guard2`` (accept)
     - 100 seeded trials each at GI 1/32, 1/16 and 1/8, 4K, 16-QAM, 10 dB, 20-sample offset,
       on the acquisition assembly of the full build (see below). A trial succeeds when
       TIMING_EST is less than one sample from the true boundary.
     - Timing acquisition target
     - Passes
   * - ``top_reset_values_seed1`` ... ``seed4``, ``top_reset_values_full_seed1``, ``_seed2``
     - Every register of the map against its reset value, as ``top_regs`` reads them, right
       after the first reset and under four draws of the random initial state
       (``+verilator+seed``). DETECT, SCO_BATCH and SCAN are read whole.
     - Reset values of state that only a start sets
     - Pass
   * - ``top_mer_2k_g4``, ``acc_mer_8k_g4`` (accept)
     - Cold start in 2K and 8K GI 1/4, 16-QAM, 25 dB AWGN, CFO 0.3 carriers, no SCO, with the
       reset FIR set 0 and the reset loop settings. MER over every output symbol within 1 dB of
       the genie, at least 8 symbols.
     - MER target at the longest guard
     - Pass. 24.01 dB against the genie's 24.09 dB in 2K and 23.99 dB against 24.07 dB over
       9 symbols in 8K
   * - ``top_lock_lost_noise_2k``, ``top_lock_lost_noise_short_2k``,
       ``top_lock_lost_noise_long_2k`` (accept)
     - 2K GI 1/8, 25 dB AWGN, CFO -3.153 carriers, -42.6 ppm, ``ACQ.N_LOSS`` 2. After 60
       symbol periods the input carries noise alone for 4 periods (3.5 and 6 in the accept
       draws), then the same transmitter again. At least four symbols must leave before the
       silence and LOCK_LOST must count by its end. Output symbols that leave during the
       silence may match nothing. From the signal's return the first symbol, with GAP, must leave within 84
       symbol periods and eight must follow. Every output symbol must match a sent one and lie
       within 1 dB of the genie on its own, except those sent in the four periods before the
       silence, whose pilots reach into it.

       The 84 periods come from the interface's acquisition times. An acquisition that began
       on noise may run to its fourth INT_FAIL before it starts again, 23.3 periods from its
       start in the interface's example. Its first integer answer came 14.3 periods after the
       start (the failures are three boundaries apart), and the two pilot-phase windows with
       their answer take three more, so a clean cold start reaches tracking after about 17.3
       periods. The SCO hold may then keep the output to tracking symbol 36, which leaves after
       three more data symbols and its pass, about 41 periods. That gives 81.6 periods, and the
       test allows 84.
     - Loss of lock and a cold start that begins on noise
     - Pass. LOCK_LOST counts once, the first symbol leaves 35.2 to 35.7 periods after the
       signal returns, and none is more than 1 dB below the genie
   * - ``top_signal_late_2k``, ``top_signal_late_5_2k`` (accept)
     - 2K GI 1/4, 25 dB AWGN, CFO 0.3 carriers. The block is enabled on noise alone and the
       transmitter appears 7 symbol periods later (5 in the accept case), as after a tuner
       settles. No output symbol may leave before it, and then the checks of
       ``top_lock_lost_noise_2k`` apply.
     - Acquisition that begins on noise
     - Pass, with the first symbol 35.2 periods after the signal appears
   * - ``top_blind_ldet1_2k``, ``top_blind_ldet2_2k`` (accept), ``acc_blind_ldet1``,
       ``acc_blind_ldet2`` (accept)
     - ``top_blind_2k_g2`` with ``CPC.L_DET`` 1 and 2, on both builds: DETECT, the mode and
       guard of the first header and MER after a blind cold start on 2K GI 1/8. DETECT is
       also read four times a period from the enable, and the first pair it shows as detected
       must be the sent one, because on a clean signal the sent pair has the largest stable
       peak.
     - Blind detection with the shortest rounds
     - Pass. The first pair detected is 2K GI 1/8 on both builds at ``L_DET`` 1 and 2
   * - ``acc_sco_start_8k_g0_m180``, ``_m125``, ``_p170`` (accept)
     - The checks of ``acc_sco_start_8k_p200`` on the full build in 8K GI 1/32 at -180, -125
       and +170 ppm, 25 dB AWGN, 60 symbols, with the reset ``TRK`` (seed on) and
       ``CPC.L_FINE`` 1. LOCK_LOST must not count. About 3 CPU-minutes each.
     - Cold start at large SCO in 8K
     - Pass. No LOCK_LOST, the first symbol 13.2 periods after tracking started, MER 23.56,
       23.51 and 23.49 dB against 23.72 dB
   * - ``top_sleep_sync_2k``
     - ``top_sleep_ret_2k`` behind the synchronizing power controller (``+PWR_SYNC``, see
       `Testbench`_). Every value the controller samples must be the old or the new state of
       the request, and every group must be sampled in retention and back on. The warm start
       and the output after it are checked as in ``top_sleep_ret_2k``.
     - SRAM power requests that cross into another clock domain
     - Passes. Every group sampled 4 values, each the old or the new request

CI and acceptance runs
----------------------

``.ci/run`` lints and elaborates both builds, runs ``make test``, ``make formal`` and
``make mutants`` in one make with ``BUILD=build/cov COVERAGE=1``, and ends with
``make cov-report`` and the CPU table of ``dv/cpu_report.py``. CI may run on a two-core
machine and a run longer than two hours does not land, so the whole run has a budget of 150
CPU-minutes, counted from the CPU log of every make target (lint, elaboration, simulator
builds, case generation, tests, proofs, mutants and the coverage report). The run prints its
total against that budget and fails when the total passes 200 CPU-minutes. A new top-level
case costs about 30 CPU-seconds for every million clocks it simulates on the 2K build with
line coverage, and a cold start takes about 27 symbol periods before its first output symbol,
so even a short 2K case costs most of a minute.

CI runs every unit test, the FFT and ``erd_trk`` testbenches, the generator self-tests, the
proofs and the mutants. At the top level it runs one short case for each feature and error
case, and further placements and draws of a function run in ``make accept``. The timing
trials run only there too, because every cold start in CI acquires timing and the trials
measure a rate, which needs the assembly build and the 100 trials per guard. A case is only
generated when a CI test uses it.

Where a CI test needs fewer symbols after its event than its case holds, it runs a shorter draw
of the same case, made by ``gen_variant`` with a seed of its own. The accept tests keep the full
cases.

.. list-table::
   :header-rows: 1
   :widths: 26 24 25 25

   * - CI case
     - Drawn from
     - Length
     - CI tests
   * - ``traffic_2k_ci``
     - ``traffic_2k_64qam``
     - 48 symbols instead of 64
     - ``top_stall_drop``
   * - ``sleep_2k_ci``
     - ``sleep_2k``
     - 66 symbols instead of 78, which leaves six output symbols after the wake
     - ``top_sleep_ret_2k``, ``top_sleep_stop_2k``, ``top_sleep_burst_end_2k``
   * - ``auto_guard_early_2k_ci``
     - ``auto_guard_early_2k``
     - 66 symbols at GI 1/8 instead of 60, for the SCO hold of the second cold start
     - ``top_auto_guard_early_2k``

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Function
     - CI test
   * - Register map, refused values, both builds
     - ``top_regs``, ``top_regs_full``
   * - Cold start in 2K, 4K and 8K
     - ``top_cold_2k``, ``big_cold_4k``, ``big_cold_8k_ci``
   * - Slip at 200 ppm
     - ``top_slip_200ppm_ci``
   * - Commit in the boundary clock, commit refused while pending, commits without timing
     - ``top_commit_boundary_2k``, ``top_commit_pending``, ``top_commit_no_timing``
   * - Sleep and wake, a stalled drain, the power handshake
     - ``top_sleep_ret_2k``, ``top_drain_stall_2k``, ``top_power_handshake``
   * - Background scan with restore, refused scan writes, retune timeout
     - ``top_scan_2k``, ``top_scan_refuse_2k``, ``top_scan_timeout_2k``
   * - Park whose input stops at the write, sleep behind a park whose tuner never answers
     - ``top_scan_park_stop_2k``, ``top_scan_sleep_2k``
   * - Dropout in tracking and in acquisition, output overflow, reset under traffic
     - ``top_dropout``, ``top_dropout_acq``, ``top_stall_drop``, ``top_reset_traffic``
   * - Guard change in automatic mode, with ``MODE_CHANGE``
     - ``top_auto_guard_early_2k``
   * - Drift past the guard, a channel delay step above the hold limit, a failed integer
       search
     - ``top_drift_2k``, ``top_delay_step_2k``, ``top_int_fail_2k``, ``top_int_fail_4k``
   * - Channel delay steps in the first data symbols of a warm start after a dropout, and at
       the end of a hold
     - ``top_warm_step_2k``, ``top_step_hold_end_2k``
   * - Cold start at 200 ppm in a quasi-static multipath channel
     - ``top_sco_start_static_2k_ci``
   * - SCO pull-in in Jakes fading up to the first batch update
     - ``top_sco_jakes_ci``
   * - Sleep with a sink that stops, sleep written as the input stops
     - ``top_sleep_stop_2k``, ``top_sleep_burst_end_2k``
   * - Park in the boundary clock
     - ``top_park_race_boundary_2k``
   * - Cold sleep in the clock of a window sample
     - ``top_sleep_race_sample_2k``
   * - The restore of a parked channel whose own output was held
     - ``top_scan_restore_pull_2k``
   * - Register unit with random stimulus
     - ``cfg_unit`` and seeds 2, 9 and 39 (``cfg_unit_seed<n>``); seeds 1 to 22 run in
       ``make accept``
   * - Reset values under four draws of the random initial state
     - ``top_reset_values_seed1`` to ``seed4``, ``top_reset_values_full_seed1``, ``_seed2``
   * - MER at GI 1/4 in AWGN
     - ``top_mer_2k_g4``
   * - Acquisition that begins on noise, at enable and after a loss of lock
     - ``top_signal_late_2k``, ``top_lock_lost_noise_2k``
   * - Blind detection with ``CPC.L_DET`` 1
     - ``top_blind_ldet1_2k``
   * - Power requests sampled by a controller in another clock domain
     - ``top_sleep_sync_2k``

``make accept`` runs everything else: every test that left CI, under its old name, the 100
timing trials per guard on the assembly and on the full top, the SCO sweep, every 8K and
four-branch case and the placement sweeps. It prints the same summary as ``make test`` with
the CPU seconds of each test, reports a test listed in ``dv/known_failures.txt`` as KNOWN-FAIL
and fails on any other failure. ``ACCEPT_JOBS`` sets how many tests run at once (3 by
default). Where a test that left CI measures a figure of the README, the figure still comes
from that test, and CI checks the function with a shorter or another case:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Accept test, which keeps the figure
     - CI test of the same function
   * - ``top_slip_200ppm_slow``, ``_fast``, ``top_slip_pilot_8_2_2k``, ``_16_4_2k``
     - ``top_slip_200ppm_ci``
   * - ``big_cold_8k``
     - ``big_cold_8k_ci``
   * - ``top_sco_start_static_2k_p200``, ``_m200``
     - ``top_sco_start_static_2k_ci``
   * - ``acc_sco_start_jakes_2k_*``, ``acc_sco_start_jakes_noseed_2k_*``, the pull-in bound
       of the SCO sweep
     - ``top_sco_jakes_ci``
   * - ``top_first_symbols_2k``
     - ``top_cold_2k``
   * - ``top_sleep_off_2k``, ``top_drain_slow_8k``
     - ``top_sleep_ret_2k``, ``top_drain_stall_2k``
   * - ``top_auto_guard_2k``, ``top_blind_2k_g0`` to ``g3``
     - ``top_auto_guard_early_2k``
   * - ``top_scan_late_ack_2k``, ``top_scan_auto_2k``, ``top_scan_park_early_2k``
     - ``top_scan_2k``, ``top_scan_refuse_2k``
   * - ``acc_mer_8k_g4``
     - ``top_mer_2k_g4``
   * - ``top_signal_late_5_2k``, ``top_lock_lost_noise_short_2k``, ``_long_2k``
     - ``top_signal_late_2k``, ``top_lock_lost_noise_2k``
   * - ``top_blind_ldet2_2k``, ``acc_blind_ldet1``, ``acc_blind_ldet2``
     - ``top_blind_ldet1_2k``
   * - ``acc_wake_step_2k``, ``top_warm_step_late_2k``, ``acc_steps_wake_step_2k``,
       ``acc_step_restore_2k``
     - ``top_warm_step_2k``, ``top_step_hold_end_2k``
   * - ``top_warm_step_sco_2k``, ``top_noise_step_2k``, ``top_noise_step_minus_2k``,
       ``top_step_warm_noise_2k``, ``acc_step_warm_noise_short_2k``,
       ``acc_step_hold_end_tracking_2k``
     - ``top_warm_step_2k``, ``top_step_hold_end_2k``
   * - ``top_delay_step_small_2k``
     - ``top_delay_step_2k``
   * - ``top_scan_park_stop_late_2k``, ``top_scan_park_guard_2k``, ``top_scan_park_disable_2k``
     - ``top_scan_park_stop_2k``, ``top_scan_sleep_2k``
   * - ``top_sleep_stop_mid_2k``, ``top_sleep_stop_wake_2k``, ``top_sleep_guard_stop_2k``,
       ``top_sleep_slow_drain_2k``, ``top_sleep_verify_2k``, ``top_sleep_sink_gap_2k``
     - ``top_sleep_stop_2k``, ``top_sleep_burst_end_2k``, ``top_drain_stall_2k``
   * - ``top_scan_restore_held_2k``, ``top_scan_restore_batch_2k``, ``top_scan_restore_mer_2k``
     - ``top_scan_restore_pull_2k``, ``top_scan_2k``
   * - ``top_commit_race_boundary_2k``, ``top_restore_race_start_2k``,
       ``top_restart_race_sample_2k``, ``top_restart_sweep_2k``
     - ``top_commit_boundary_2k``, ``top_park_race_boundary_2k``, ``top_sleep_race_sample_2k``
   * - ``top_reset_pulse``
     - ``top_reset_traffic``
   * - ``acc_sco_start_8k_g0_m180``, ``_m125``, ``_p170``
     - No CI case. The first output symbol left at sent symbol 23 to 42 in these runs, and a
       32-symbol draw at -180 ppm output nothing before its end, so a case that shows the
       function needs about 50 symbols, close to 3 CPU-minutes.
   * - ``multi_mrc_2k``
     - No CI case. The four-branch simulator took 20.5 CPU-minutes to build in a CI run, a
       seventh of the budget, for this one case.
   * - ``top_track_2k``, ``top_track_4k``, ``top_sco_2k_*``, ``top_int_offset_*``,
       ``top_sp_phase_*``, ``top_backpressure``, ``top_dc_offset``, ``top_wake_drift_2k``,
       ``top_sleep_race_2k``, ``top_bandwidth_2k``, ``top_restart_*``, ``top_pilot_*``,
       ``top_sco_start_2k_*``
     - No top-level case. In CI these functions are left to the unit benches and the proofs:
       the loops to ``erd_trk`` (``trk_*``), the SCO seed to the pilot bench (``plt_pass1``,
       ``plt_modes``, ``plt_seed_off``, ``plt_seed_stale``), DC removal and the 6 MHz ratio
       to the resampler bench (``rsmp_*``), the pilot shifts to the estimator bench
       (``che_unit_*_shift*``), a failed warm start to the acquisition bench
       (``acq_2k_g4_warm_fail``) and to ``top_drift_2k``, and a sleep at every clock to the
       ``erd_acq_sleep`` proof.

The other tests that left CI (``top_cold_2k_full``, ``top_spacing_random``,
``top_commit_sweep``, ``top_mode_change``, ``top_commit_nogap_2k``,
``multi_scan_short_2k``) measure no figure of the README.

``make cov-report`` reports the coverage of the CI run, and the 90 % line and branch target
applies to it. The cover bins that only accept tests reach are excluded in
``cov/exclusions.txt``, each with the test that reaches it:

* ``cg_header.x_mode_guard`` for 4K at GI 1/32, 1/16 and 1/4 and 8K at GI 1/32, 1/8 and 1/4
  (``mode[1]_x_auto_0``, ``_1``, ``_3``, ``mode[2]_x_auto_0``, ``_2``, ``_3``), the blind
  starts ``acc_blind_m1_*`` and ``acc_blind_m2_*``, ``acc_auto_guard_8k`` and ``top_track_4k``;
* ``cg_input.cp_spacing.near``, ``top_spacing_random``;
* ``cg_break.cp_break.sleep_off``, ``top_sleep_off_2k`` and ``top_drain_slow_8k``;
* ``cg_break.cp_break.warm_failure`` and ``cg_event.cp_event.warm_fail``,
  ``top_wake_drift_2k``;
* ``cg_scan.cp_outcome.late_ack``, ``top_scan_late_ack_2k``;
* ``cg_config.cp_bandwidth.mhz_7`` and ``mhz_6``, ``top_bandwidth_2k``.

An accept run made with ``make accept BUILD=build/acc COVERAGE=1`` can be reported on its own
with ``make accept-cov-report ACCEPT_BUILD=build/acc``. That report gives the figures and the
bins of the accept set and fails only on a failed test, missing data or a broken exclusion.

Acceptance results across runs
------------------------------

The whole acceptance list takes many CPU-hours, so it runs in parts (``make accept
ACCEPT_TESTS="..."``) on different days and machines. Each finished part is recorded in
``dv/results/accept.tsv``, which is committed, and a release needs a current row for every
test of ``ACCEPT_TESTS``. A part is recorded from the tree that ran it:

.. code-block:: text

   make accept BUILD=build/acc ACCEPT_TESTS="top_sleep_off_2k top_mode_change"
   make accept-record BUILD=build/acc
   git add dv/results/accept.tsv && git commit -m "Record the sleep acceptance tests"
   make accept-summary

``make accept-record`` takes every test of ``ACCEPT_TESTS`` that has a result file in
``$(BUILD)/results`` and writes its row, replacing an older row of the same test. Tests
without a result are listed and left alone. The commit of a row is the ``HEAD`` of the git
tree that holds the build folder, so the build folder must lie inside the tree that ran. A
run in a second checkout can be recorded from the first with ``BUILD`` pointing into it.
The target refuses to record anything when a test's sources have uncommitted or untracked
changes in that tree. It also leaves out, and fails on, a result file that is older than the
last commit or file change of its sources, because that result was made from other sources.
The recording targets never write into the build folder they read.

Make does not run a test again when only its fragment changed, because the fragments are not
prerequisites of the result files. Such a result is rejected as older than its sources, and
it must be deleted before the part runs again. A commit made in the tree while a part runs
in it cannot be seen in this way for the results written after it, so no commit should be
made in a tree that is running a part.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Contents
   * - ``test``
     - test name
   * - ``verdict``
     - ``PASS`` or ``FAIL``, the first word of the result file
   * - ``figure``
     - the second line of the result file, the key figures of the test
   * - ``cpu_s``
     - user and system seconds of the test's targets in ``$(BUILD)/cpu.log``, ``-`` where
       none were logged. The simulator builds and case generation are not counted, and a test
       run twice in one build folder counts both runs.
   * - ``commit``
     - the commit the test ran on
   * - ``part``
     - host and build folder of the run, or ``PART`` if given
   * - ``finished``
     - modification time of the result file, UTC

A row is current when its sources are the same on the tree's ``HEAD`` as on its commit
(``git diff --quiet <commit> HEAD -- <sources>``) and have no uncommitted change. The
sources are set by test name in ``dv/results/test.mk``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Tests
     - Sources
   * - ``cfg_unit_*``
     - ``rtl/common``, ``rtl/cfg``, ``dv/unit/cfg``, ``Makefile``, ``cov/coverage.mk``
   * - ``multi_*``
     - ``rtl``, ``dv/top``, ``dv/multi``, ``dv/gen``, ``dv/tests/cases``, ``Makefile``,
       ``cov/coverage.mk``
   * - every other test
     - ``rtl``, ``dv/top``, ``dv/gen``, ``dv/tests/cases``, ``dv/unit/big/test.mk``,
       ``Makefile``, ``cov/coverage.mk``

These sets are coarse, so an edit of any RTL file makes every top-level row stale. The
record and summary targets live in ``dv/results/test.mk`` rather than in the ``Makefile``, so
that changing them leaves the rows current. The tool versions (Verilator, Python and NumPy)
are not part of any set.

``make accept-summary`` reads every row and fails on a test of ``ACCEPT_TESTS`` without a
row, on a failed test, on a row that does not parse and on a row that is not current. A
failed test listed in ``dv/known_failures.txt`` is reported as KNOWN-FAIL and does not fail
the summary, as in ``make accept``. A known failure still needs a current row. The summary
lists each of these rows with its reason, for example ``NOT CURRENT <test>: sources differ
from <commit>:`` and the first changed files. It then prints the totals and a table of the
parts with their rows, CPU-hours of the tests, commits and finishing times. With only the
first acceptance part recorded it began like this:

.. code-block:: text

   KNOWN-FAIL top_mode_change (4 checker errors)
   FAIL acc_sco_2k_jakes_p10 (no result, simulator exit status 1)
   FAIL acc_sco_2k_jakes_m10 (SCO residual 11.011 ppm RMS, limit 2.0)
   FAIL acc_sco_2k_jakes_p50 (SCO residual 89.017 ppm RMS, limit 2.0)
   FAIL acc_sco_2k_jakes_m50 (SCO residual 2.779 ppm RMS, limit 2.0)
   MISSING multi_mrc_2k
   ...
   132 tests: 6 passed, 1 known failures, 4 failed, 121 missing, 0 unparsed, 0 not current on c03682533d

Gate-level runs
---------------

Four targets simulate netlists from the flow's synthesis. They take the ASAP7 cell models of
the platform and our own models of the fake macros (``syn/models/``), and the netlists have no
delays. None of them is part of CI or ``make accept``, because each needs a synthesis run that
takes from minutes (``erd_out``) to one or two hours (``erd_top``).

.. list-table::
   :header-rows: 1
   :widths: 18 22 14 46

   * - Target
     - Netlist
     - Simulator
     - Checks
   * - ``make gate``
     - ``erd_out``, 2K-maximum
     - Icarus
     - Control outputs known from reset, out of an all-X start, and one 2K symbol through the
       buffer with the right count of beats, headers and last beats
   * - ``make gate-lockstep``
     - ``erd_out``, 2K-maximum
     - Verilator
     - Every output against the RTL on every clock over 400,000 clocks of random 2K traffic,
       with stalls that fill the buffer and drop symbols
   * - ``make gate-top``
     - ``erd_top``, full build from ``make synth``
     - Icarus
     - Reset from X, ID and CTRL reads, power-up of every SRAM group
   * - ``make gate-top2k``
     - ``erd_top``, 2K-maximum
     - Icarus and Verilator
     - ``gate_reset_2k``, the ``make gate-top`` check on this netlist, and ``gate_cold_2k``,
       the case and checks of ``top_cold_2k`` in the top-level testbench

``make gate-top2k`` synthesizes ``erd_top`` at ``NMAX`` = 2048 into ``$(PNR_WORK)/flow`` when
the netlist is missing or older than the RTL (``GATE_2K_WORK`` points it at another flow
folder). The cold start builds the testbench of ``dv/top/`` against the netlist with
``ERD_TB_GATE`` defined. That define takes out everything that reads RTL signals: the
``cg_slip`` cover group bound into ``erd_rsmp_slip``, the ``dut.boundary`` and
``dut.u_acq`` probes and the ``NMAX`` parameter of the instance, which the flat netlist no
longer has. The placement tests that time their writes from those probes
(``commit_boundary``, ``sleep_race``, ``park_race``, ``restore_race``, ``commit_race``) fail
at once in this build. The assertions inside the RTL are gone as well, so the gate run checks
what the testbench sees at the ports: the scoreboard against the genie, ``CFO_EST`` and
``INT_EST``, the first four symbols each within 1 dB, and the port assertions.

In Verilator the flip-flops are the plain models of ``dv/gate/asap7_flops.v``, and every other
cell is the library's own model. The library's UDP flops simulate correctly in Verilator but ran
five times slower in the lockstep run. Verilator starts every flop at a random value, so it
cannot show X, and the reset check therefore runs in Icarus with the library models, where
every flop and macro word starts at X.

The 2K-maximum netlist of this release's RTL holds 644,759 standard cells, 56,596 of them
flip-flops, and 136 macros (24 ``fakeram7_128x64``, 1 ``fakeram7_2048x39``, 72
``fakeram7_256x32`` and 39 ``fakeregfile_128x64``). Its synthesis took 45 minutes on a shared
machine, 46 CPU-minutes, most of it in ABC.

For the Verilator build ``dv/gate/gate_flatten.py`` replaces each of the 588,163 combinational
cells (46 types) by an assign built from the library's own model of the cell, and leaves the
flip-flops and macros as instances. An Icarus bench compares every rewritten cell type with its
library model for every input value. The C++ is compiled at ``-O0`` with three jobs in 24
groups, because at ``-O1`` a single group of 7 MB took more than five CPU-minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Run
     - Result
     - Time
   * - ``gate-lockstep``
     - Passes. No mismatch in 400,000 clocks, 106,585 beats out, 90 symbols dropped. With one
       ``AND2`` of the read-word mux changed to ``OR2`` in a copy of the netlist, 322,022 of
       the clocks mismatch.
     - Build 104 s, run 8 s
   * - ``gate_reset_2k``
     - Passes. The control outputs are X before the first clock and all 15 bits are known at
       every one of the 212 clocks from the first reset clock on. ID, CTRL and power-up as in
       ``make gate-top``.
     - Icarus build and run 2 min, 117 CPU-seconds
   * - ``gate_cold_2k``
     - Fails at its cycle watchdog of 2.5 million clocks, which predates the cold start's
       output hold for the SCO pull-in (``top_cold_2k`` on the RTL allows 5.5 million). Up to
       the watchdog the netlist output sent symbols 32 to 69 in the same clocks and with the
       same MER as the RTL run, 23.39 to 23.91 dB, at most 0.33 dB below the genie. The
       netlist simulates at 243 clocks per CPU-second, so the whole case needs about 6.3
       CPU-hours and has not run.
     - Build 25.5 min (1,878 CPU-seconds on 3 jobs), run 10,271 CPU-seconds

Background scan and live reconfiguration
----------------------------------------

The scan tests replace the input driver by a tuner model (``dv/top/erd_tb_scan.svh``). It
fills one sample slot every 8 clocks from the live case or from the scanned case
(``+SCAN_CASE``). The live transmitter moves on by one sample in every slot, also while the
scanned channel is delivered, so when the tuner comes back the live symbols sit where the
parked slot timer predicts them. The tuner answers ``o_retune_req`` with the four-phase
handshake and raises the acknowledge a plusarg number of clocks after the request
(``PARK_ACK_CYCLES``, ``RESTORE_ACK_CYCLES``, negative for never), at a random point in the
clock period. The channel changes with that edge. Symbols whose header leaves before the
park's retune request are scored against the live case, later ones against the scanned case,
and from the RESTORE write on against the live case again. A scanned symbol output after the
restore therefore matches nothing and fails the test. Outside the scan tests
``o_retune_req`` must stay low.

For live reconfiguration a case can be split into segments, each with its own bandwidth,
continual-pilot list, pilot pattern, boost and channel delay. The front end keeps the rate of the case's
first bandwidth, so the generator resamples a 7 MHz segment by 8/7 and a 6 MHz segment by
4/3. Firmware follows the transmitter and asks for the restart commit 0.6 of a symbol before
the switch, so the commit is taken at the boundary of the first symbol of the new segment,
which we call B. If B − 5 went out under the old epoch, symbols B − 4 to B − 1 must follow
under that epoch, with the model using pilots up to B − 1 only, and no symbol from B on may
carry the old epoch.

The four-branch bench has a scan case of its own (``multi_scan_2k``, accept, and the shorter
``multi_scan_short_2k`` in CI, with 76 symbols). The branch parks about 31 symbol periods
into the stream, so the short case must be long enough for the drain, a lock of up to 32
periods, 3 periods parked and the restore. With 56 symbols the scanned stream ends about 22
periods after the retune, before that channel can lock, and the branch then sits in warm
verify after the dropout (``ACQ_STATE`` 9). Branch 1 parks into slot 1 while the other three run on. While it is away, every
read of ``STATUS`` must show ``ACQ_STATE`` between 1 and 8 and ``SCAN`` the valid bit of slot 1,
and the read that first sees ``LOCK`` must show ``ACQ_STATE`` = 8. Each branch has a tuner model
that answers
``o_retune_req`` with the four-phase handshake, the acknowledge rising 3000 clocks and falling
200 clocks after the request edge, and at the rising acknowledge it switches the branch between
the live transmission and a second one (AWGN, 25 dB, CFO −4.3 carriers, 1357-sample offset, own
seed). The air clock keeps running while the branch is away. The case runs twice with the same
seed, with and without the scan, and ``compare_beats.py`` requires the beats of branches 0, 2
and 3 to match cycle by cycle and those of branch 1 to differ. The scanned channel's estimates,
the first header after the restore, and the combined MER of all four branches and of the other
three during the scan are checked against the truth and the combiner model.

Proofs
------

``make formal`` runs the SymbiYosys proofs and the Verilator runs of the same properties (see
``formal/README.rst``). The order of ``erd_out`` is proved unbounded (k-induction at depth 1)
in a small build with 7, 11 and 15 carriers and a 16-word buffer, with ``i_flush`` and the
pass-2 start driven freely. Admitted symbols leave whole and in order, and nothing of a dropped,
skipped or taken-back symbol leaves. At the real carrier counts the bounded run (depth 16) sees
no output, because a symbol is read out only once it is whole, and checks admission, the free
count and the bank holds of the first symbol.

Sleep at any clock
^^^^^^^^^^^^^^^^^^

``top_sleep_race_2k`` places ``CTRL.SLEEP`` at 12 clocks around one boundary. The proof
``erd_acq_sleep`` covers every clock. It runs on a small build of the sequencing part of
``erd_acq``: ``erd_acq_seq`` with its flow, break, monitor and slip parts, ``erd_acq_sleep``
and ``erd_acq_win``, all read unchanged. The harness (``formal/erd_acq_sleep_formal.sv``)
changes the following:

* The symbol timer is a model with a period of 6 ticks (FFT size 4, guard 2). It follows
  ``erd_acq_timer`` for the tick, the coast, the boundary at the timing estimate and the
  verify jump. The position after a relaunch, the position of a jump, the measured rate and
  the dropout verdict are free. The timing estimate is free but fixed after reset.
* Correlator results, pilot answers, warm-verify results, slip requests, drift, ``ENABLE``,
  restart commits, FFT overruns and the bank fields are free inputs. The lock energy is tied
  to 1, so the free correlation and ``LOCK_FRAC`` decide each lock test.
* Park and restore are tied off. The scan context has its own proof.

The surroundings must keep these rules, which the Verilator run checks as assertions:

* while the timer runs, a tick (a sample, or a virtual sample while coasting) comes at least
  every 2 clocks, except that samples may stop for good while the free dropout verdict is
  held, which stands for an input that has stopped (virtual samples never stop);
* a lock report comes only for a data window that opened and was not flushed since, as the
  pilot unit reports one per symbol;
* a drain ends at most 4 clocks after it starts, and no drain ends that was not started;
* after a dropout verdict in the sleep wait the FFT reports idle within 4 clocks;
* the SRAM groups report asleep at most 4 clocks after the request, and ready at most 4
  clocks after the wake.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``a_sleep_woken``
     - A wake that is still running when ``CTRL.SLEEP`` is set again ends within 8 clocks
   * - ``a_sleep_taken``
     - A held request puts the sequencer into its sleep state within 30 clocks
   * - ``a_sleep_settled``
     - From there the block is asleep within 40 clocks
   * - ``a_sleep_forward``
     - A held request never goes back to an earlier of these three legs, and asleep stays
       asleep
   * - ``a_no_window_start_asleep``
     - No window opens while the sequencer is in the sleep state
   * - ``a_no_window_asleep``
     - No window sample leaves while ``STATUS.ASLEEP`` is set
   * - ``a_verify_with_input``
     - A warm verify never starts while the timer coasts or starts to coast
   * - ``a_gap_after_skip``
     - A window whose index does not follow the last one carries ``GAP`` (low four index
       bits compared)
   * - ``a_warm_sleep_no_flush``
     - No flush in a warm sleep after its first clock, so a dropout in the wait keeps the
       held symbols
   * - ``a_warm_sleep_drained``
     - A warm sleep asks for SRAM sleep only after a drain
   * - ``a_sleep_takes_dropout``
     - A dropout verdict that meets a warm sleep request raises no ``DROPOUT`` event, so the
       sleep, not the ordinary dropout path, takes it
   * - ``a_restart_drain_kept``
     - No flush while a restart commit waits to drain the held symbols of the old epoch

Together the first four give the bound. A sleep written at any clock, and held, is asleep
within 8 + 30 + 40 = 78 clocks. We prove the legs one by one because ``abc pdr`` had not
closed a single 60-clock count after 4.7 CPU-minutes, when we stopped it. The
Verilator run checks the whole count as ``a_sleep_completes``. The proof is unbounded
(``abc pdr``). ABC's ``scorr`` runs first and merges the registers that are equal in every
reachable state, which leaves PDR a smaller design (181 instead of 229 CPU-seconds). The
limits come from the worst case of each leg. Taking the sleep waits for a pending data window
to open, which can take a second period when a flush holds the start back. Settling waits for
two boundaries, the drain and the power-down.

The Verilator run ``sim_acq_sleep`` drives the same harness for 400,000 clocks with random
answers, about one sample per two clocks and the unit assertions on. Every sleep write is
placed at a random clock from 0 to 23 after a boundary while tracking, or at any clock, or a few
clocks after a wake. One in six of the writes while tracking stops the input in the same clock
and holds the dropout verdict until the block is asleep. It passes only with more than 200 warm
and 50 cold sleeps, 50 written while a window plan was pending, 5 in the clock of a boundary, 5
during a wake, all 24 offsets, 1,000 windows and 20 warm sleeps whose wait ended by a
dropout.

The proof and the Verilator run found three faults, now fixed in the RTL:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Fix and check
   * - In automatic mode a failed lock test flushes and keeps the window plan. A flush in
       the clock of the window start lost that window, while the sequencer took it as opened
       and cleared ``GAP``, so the next window skipped an index without ``GAP``.
     - ``erd_acq_win`` holds the start back during a flush. Found by ``a_no_start_on_abort``
       in the Verilator run, now checked by ``a_gap_after_skip``.
   * - A dropout in the clock of a failed verify started the verify retry while the timer
       began to coast, so a coasting verify could pass and plan windows without input.
     - The retry waits for the input. Found by ``a_no_plan_asleep`` in the Verilator run,
       checked by ``a_verify_with_input``.
   * - A dropout in the clock of drift past the guard left the verify start of the drift
       standing.
     - The dropout cancels it. Found by ``a_verify_with_input`` in the proof.

The run also showed that a cold sleep during a restart drain asks for SRAM sleep straight from
the wait for the drain. This is intended, since the cold sleep flushes the held symbols, and
``a_power_after_drain`` of ``erd_acq_sleep`` now allows it.

A warm sleep waits for two boundaries of real samples, because the timer coasts only from the
start of the drain or from a dropout verdict. The first harness gave a tick every 2 clocks, so it never let the input stop in
that wait, and a sleep written as a burst ended (input stopped in the same clock) waited for
ever. The sleep wait now keeps its own dropout watch (see the Sleep and wake section of the
interface specification). The harness lets the input stop under the dropout verdict, and with
the sleep watch removed from a copy of ``erd_acq_sleep`` both the proof and the Verilator run
fail ``a_sleep_settled``. After the verdict the unit waits for the FFT to be idle and then
drains, and ``a_warm_sleep_no_flush`` and ``a_warm_sleep_drained`` check that the held
symbols are not flushed on the way. The first clock of a warm sleep is left out of
``a_warm_sleep_no_flush``, because a drift, a dropout verdict of tracking or a failed AUTO
lock test decided in the clock of the sleep start flushes there, as it would without the
sleep.

One case lies outside the proof. A sleep written while a park waits for its drain or for the
tuner is held until the park has reached the scanned channel, so with a tuner that never
answers it never completes.

Pilot unit limits
-----------------

``plt_margins`` runs the sub-band rule in NumPy on the project's carrier map. In every mode it
draws 20,000 symbol pairs of noise alone and counts the pairs whose lock metric reaches the
default threshold of one half. That rate must stay within the false-lock bound of the Lock
section of the interface specification. We used to ask instead for the 99th percentile of the
noise-only metric to stay below 0.35 of the energy. With two sub-bands of about 22 pilots in 2K
that percentile is 0.358, so the old limit failed while not one pair reached the threshold.

``plt_modes`` compares every CPE of the unit with the model to 4 LSB (a full turn is 65,536
LSB). When both symbols hold noise alone, the de-ramped sub-band sums can nearly cancel, and
then the CPE moves by several LSB for every LSB of error in the slope. The model therefore
writes for every pair the gain g of the CPE against the slope (the derivative of the de-ramped
angle by the slope), and a noise-only pair is allowed 4·g LSB where g is above one. In the 8K
noise-only case g is 4.1 and the unit is 13.6 LSB from the model, inside the 16.4 LSB allowed.
Pairs with signal have g below 0.2 and keep the 4 LSB limit.

``plt_cpe_bound`` runs ``erd_plt_cpe`` and the vectoring CORDIC on their own. In every pair
of data symbols the second repeats the pilots of the first, either as they are or turned by
the window-shift ramp that the rotator takes out again, so the exact lock metric equals the
energy and Cauchy-Schwarz is tight. The pairs cover full scale in 2K, 4K and 8K (lock shift 4
to 6), four 2K energies within 1/256 of 2^32 with no lock shift, as in the Jakes case that
stopped on the old assertion, pilots of 1 to 300 LSB, and exponent differences of 1 to 12 and
of 20, beyond the alignment limit of 16. The bench aligns the pilots and forms the energy and
the exact sub-band sums itself. The lock energy must match exactly. The correlation may exceed
the exact Cauchy-Schwarz sum Σ|Y|·|X| by no more than the error budget below, and may fall
short of the exact metric by no more than the same budget and the rotator's angle error.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Largest error against the exact metric, in output LSB
   * - Exponent alignment, products, sub-band sums
     - None against the bound, because the energy is taken from the same aligned pilots
   * - Rotator and CORDIC gains after ``INV_GAIN``
     - (1.6467603 · 39797/2^16)² = 1 + 3.6·10⁻⁶ times the metric
   * - Rotator floors (15 stages with 2 fraction bits) and output rounding
     - 3.94 on every turned pilot, weighted by its partner |Y|
   * - Rotator angle (lower side only)
     - 8·10⁻⁵ rad on every product
   * - Magnitude CORDIC floors (15 stages, no fraction bits)
     - 21.3 on every sub-band magnitude, 12.93 after ``INV_GAIN``
   * - Halving and lock-shift floors
     - The energy reads up to 1 LSB low

All terms but the gain and the floors of the energy scale down by the lock shift L. The
assertion ``a_corr_bound`` of ``erd_plt_cpe`` applies the same budget to the outputs alone.
With e the lock energy and n the number of linked pilots, Σ|Y| is at most
√(2n(e + 1)·2^L), and the correlation must not exceed
(1 + 2⁻¹⁸)(e + 1) + 3.94·√(2n(e + 1)/2^L) + 12.93·SUB/2^L. The old margin e/256 + 4 was
summed in 32 bits and wrapped for every energy of 4,278,255,358 or more. It was also too small
at small scale. In the bench 45 repeated pilots of (−100, −4) read 455,224 against an energy
of 450,720, 1.0 % high, because the rotator reads that value about 1 LSB large at every
pilot, and pilots of 1 LSB read up to 1.13 of the energy. Real pilots leave the
block-floating-point FFT far larger (a mean |Y| of 8,882 in the Jakes case), where the
rotator adds at most 4.4·10⁻⁴ of the energy. The bench's figures include how many pairs the
old assertion would have failed.

``plt_pass1``, ``plt_modes`` and ``plt_flush`` also check the SCO seed of every reliable
integer search and the refinement of every pilot-phase pair that follows a seed. The model
forms both in floating point from the same sub-band sums and pilot centroids, and the unit
must agree within 0.2 % of the model's value plus 200 LSB (0.19 ppm). ``plt_modes`` ends with
a 2K seed at 0.512 samples of drift and a phase pair with 0.05 samples more, so the
refinement is checked away from zero. The unit was 0.036 ppm from the model at worst. The
model itself is up to 27 ppm from the true drift for a seed, because the bench uses a random
four-tap channel and in one case a second, weaker pattern at another offset, and 0.8 ppm for
the refinement step.

``plt_seed_off`` runs the ``plt_pass1`` case with ``TRK.SEED`` = 0 in both banks. Any seed or
refinement then fails the test, and at least one integer search must still be reliable, so
the check cannot pass on a case where no seed was due. The data symbols after those searches
must come back as held buffers with no pass 1, until the bench has given two pair fits in a
row under the settled limit. The fits are given between symbols, and one over the limit
between two settled ones restarts the count. The first symbol released must carry ``GAP``.

``plt_seed_stale`` covers what a seed may outlive. A seeded search is followed by a loop reset
and then by a pilot-phase pair, which must refine nothing. A second seed is followed by a
pair in bank 1 with ``TRK.SEED`` = 0, which must refine nothing either. The case then holds
the data of an unseeded search, releases it at a fit exactly one LSB under the 2K limit, and
ends with a held symbol whose hold a later seeded search clears. The restore cases follow.
A restore of a channel that was released at its park, with and without a batch-driven word,
passes its first data symbol while the scanned channel is still held. A channel parked while
held (the saved hold is read from the unit and checked) is restored after a scanned channel
that was released, and every data symbol after the load must come back as a held buffer
until a release of its own, the first released one with ``GAP``. A channel parked after its
release came but before the released symbol is saved as not held and restored with no hold,
and a held restore followed by a cold start holds up to that start's release. In copies of
the design, undoing the clear on loop reset or the bank gate of the refinement each fails the
test with an unexpected seed, a hold that never starts fails it and ``plt_seed_off``, and a
context load that clears the hold instead of loading the saved one fails it on the first
restored symbol.

Acceptance targets
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Target
     - Tests
   * - Timing acquisition 90 % or more, 4K, 10 dB, GI 1/8, 1/16, 1/32
     - ``top_acq_4k_guard0`` to ``guard2``
   * - Frequency residual 2 Hz or less after 100, 50 and 25 symbols in 2K, 4K and 8K
     - ``top_track_2k``, ``top_track_4k``, ``top_track_8k`` (accept)
   * - SCO residual 2 ppm RMS, 10 to 200 ppm, quasi-static and fmTU 0.015
     - The sweep ``acc_sco_2k_*`` over 10, 50 and 200 ppm of both signs in AWGN, quasi-static
       and Jakes channels, the same runs under the names ``top_sco_2k_awgn_p200``, ``_m200``,
       ``top_sco_2k_static_m200``, ``top_sco_2k_jakes_p200`` and ``_m200``, and
       ``acc_sco_8k_jakes_m200`` (accept; the fading cases use F = 63, M = 2, because the
       channel's own mean delay moves between symbols four apart)
   * - MER within 1 dB of the genie at 25 dB with 200 ppm SCO
     - ``top_slip_200ppm_slow``, ``_fast`` (2K), ``top_sco_start_2k_p200``, ``_m200`` (2K, from
       the first output symbol), ``acc_mer_8k_p200``, ``_m200``, ``acc_sco_start_8k_p200``,
       ``_m200`` (accept)
   * - Warm restart back in tracking within 4 symbols
     - ``top_sleep_ret_2k``, ``top_sleep_off_2k``, ``top_dropout``, ``acc_sleep_ret_8k``,
       ``acc_dropout_8k`` (accept)

The warm-start figure is the number of symbol periods from the first input sample after the
gap to the start of the first data window of the new burst, taken Ng/8 (at least 8) samples
before the end of its guard interval. The SCO residual is the RMS of ``SCO_EST`` against the
true ratio over the residual window that ``doc/interface.rst`` sets under Tracking, which starts
206 symbols into tracking and is ten batches long (730 symbols at F/M = 63/2, 1230 at 1/30). A
discarded batch leaves the word as it was and counts with that value. The slip
tests write ``TRK.SEED`` = 0, because a seeded loop starts within a few ppm of the true ratio
and the window then does not drift far enough to slip. The slip and 8K MER tests at 200 ppm
take their MER after 80 symbols, but like ``top_sco_start_2k_p200`` and ``_m200`` and the 8K
cold starts they tolerate no unmatched symbol and score every output symbol from the first.
Without the seed the block holds its output until the SCO loop has pulled in, so the slips
of these tests, which come while the loop pulls in, fall before the first output symbol.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Tests
   * - Fractional CFO near half a carrier (2.45 carriers)
     - ``top_cold_2k``, ``big_cold_8k`` (-2.45 carriers)
   * - A slip during 200 ppm drift
     - ``top_slip_200ppm_slow``, ``_fast``, ``top_slip_pilot_8_2_2k``, ``_16_4_2k``,
       ``che_unit_2k``, ``che_unit_8k``
   * - ``DELAY_EST`` origin in every mode, guard and pilot shift
     - ``che_unit_2k`` and its shift tests (2K), ``che_unit_8k`` and its shift
       tests (4K and 8K). Single paths behind a window Ng/8
       early, out to 120 samples or to 12 samples inside the range of the
       pilot spacing if that is less, must read within 1/32 sample of their
       delay from the end of the guard interval
   * - A commit on the boundary cycle
     - ``top_commit_boundary_2k`` (directed from the internal boundary strobe),
       ``top_commit_sweep`` (random placement), ``cfg_unit`` and ``acq_2k_g32_restart``
   * - A mode change mid-stream
     - ``top_mode_change`` (by firmware), ``top_auto_guard_2k``, ``top_auto_guard_early_2k``
       (automatic)
   * - A stall longer than the output buffer
     - ``top_stall_drop``, ``top_drain_stall_2k``
   * - A wake with drift beyond the guard
     - ``top_wake_drift_2k``
   * - A timing step past half the guard while tracking, and a channel delay step within it
     - ``top_drift_2k``, ``top_delay_step_2k``, ``top_delay_step_small_2k`` (below the hold
       limit)
   * - An integer search that fails its reliability test
     - ``top_int_fail_2k``, ``top_int_fail_4k``, ``top_int_fail_8k``

The interface specification does not say whether the Ng/2 limit of DRIFT applies to the
movement of the channel or to the smoothed delay after the slips, which is what DELAY_EST shows.
We assume the latter. Slips follow a 48-sample step in GI 1/32 before the smoothed delay reaches
32 samples, so ``top_delay_step_2k`` does not ask for DRIFT, and ``top_drift_2k`` uses an
80-sample step instead. A warm verify looks for the peak within Ng/2 of the predicted boundary,
which an 80-sample step leaves far behind, so that test accepts a cold start after two failed
verifications.

The boundary cycle cannot be seen at the ports. ``top_commit_sweep`` places its commits at
random and hits it only by chance, so ``top_commit_boundary_2k`` times its writes from the
strobe ``dut.boundary`` inside the design. It waits six boundaries after the last commit,
because until then the request would wait for the idle bank.

A gain-only commit waits until the idle bank is free, which in tracking is about four symbol
periods after the previous commit. ``top_commit_sweep`` therefore requests no commit in the last
eight symbols of its stream, where it could never be taken.

The 4K timing trials compare TIMING_EST with the true boundary modulo the symbol period, in
the design's own count of 1x samples as the interface specification defines it under "Timing
estimate". That count starts 11 1x samples before the first front-end sample, so the trials run
with the plusarg RSMP_LATENCY = -11 (the default is 0), and a stream whose first guard starts at
front-end sample 40 must read 31. In the latest run every failed trial read 32, one sample late.

Timing trials on the acquisition assembly
-----------------------------------------

The 300 trials run on ``erd_acq_path`` (``dv/top/erd_acq_path.sv``), which the top-level
testbench takes in place of ``erd_top`` when it is built with ``+define+ERD_TB_DUT=erd_acq_path``
(``build/top/sim_acq``). The assembly holds ``erd_cfg``, ``erd_rsmp``, ``erd_acq`` with its
correlator and ``erd_sbm_pwr`` of the full build, wired as in ``erd_top``. The FFT, the pilot
and estimation units, the delay, the equalizer and the output framer are left out. None of
them reaches the synchronizer before the timing decision, because the tracking loops hold
their reset outputs until tracking starts and the pilot results follow the FFT of the first
window. Firmware programs the same registers, and the trial ends when ``STATUS.TIMING_VALID``
is set and ``TIMING_EST`` has been read over APB, as on the full top. The trials on the full top
remain as accept cases (``acc_acq_4k_guard0`` to ``guard2``).

``make acq-agree`` runs the first ten seeds of GI 1/32 and 1/16 on both and compares the verdict
and the estimate of every trial. The last run gave these results.

.. list-table::
   :header-rows: 1
   :widths: 16 14 30 40

   * - Guard
     - Trials
     - Same verdict and estimate
     - Result on both
   * - 1/32
     - 10
     - 10
     - all acquired, TIMING_EST 31
   * - 1/16
     - 10
     - 10
     - all acquired, TIMING_EST 31
   * - 1/8
     - 1
     - 1
     - ``acq-4k-g2-004`` missed, TIMING_EST 32 (true 31)

All twenty trials of ``make acq-agree`` acquired, so they show that the two agree on a success
only. We therefore also ran ``acq-4k-g2-004``, the one miss among the first ten GI 1/8 trials on
the assembly, on the full top by hand, and it read 32 there as well. A block of ten trials took
121 to 126 CPU seconds on the assembly and 423 on the full top (built with line coverage), case
generation included, both at -O1 on a heavily loaded machine.

Cover points
------------

The cover groups in ``erd_tb_cover.svh`` are built with ``--coverage-user`` and each test writes
``build/top/coverage/<test>.dat``. The port groups sample the ports every clock. The others are
sampled where the testbench sees the event happen, as the table says.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Group
     - Points
     - Sampled
   * - ``cg_header``
     - Mode, guard and their cross, gap flag, drop flag, pilot phase of the index
     - Every header beat
   * - ``cg_stream``
     - Output idle, waiting on TREADY, ready early and transfer, interrupt level
     - Every clock
   * - ``cg_apb``
     - Read and write, PSLVERR, address region (control, FIR, map) and their cross
     - Every access phase
   * - ``cg_power``
     - Request state of each of the five groups
     - Every clock
   * - ``cg_input``
     - Input spacing at 8, 9 to 12 and above 12 clocks
     - Every input sample
   * - ``cg_event``
     - Each of the 12 counted events and COMMIT_DONE
     - At the end of a test, from the ``COUNT`` registers and ``IRQ_STATUS``
   * - ``cg_commit``
     - Gain-only and restart commits, a shadow write refused while a commit is pending, a
       ``COMMIT`` write whose access phase is in the boundary clock
     - When the firmware model sees the commit taken, when a sequence sees the refusal, and on
       the APB port
   * - ``cg_config``
     - Bandwidth, every pilot pattern ``PILOT`` accepts (spacing 4 to 16 with shift spacing/4),
       the four corners of F and M (1 and 2, 1 and 32, 4 and 32, 64 and 2)
     - When a commit is taken, from the configuration it brings in
   * - ``cg_break``
     - Dropout in acquisition and in tracking, sleep with retention and with power-off, warm
       start success and failure, gear shift up and down
     - A dropout when the input pauses while every group is on (in tracking once symbols have
       come out), sleep when all five groups acknowledge, warm starts when a sequence has
       checked them, gear shifts from two ``DETECT`` reads in a row
   * - ``cg_scan``
     - Restore, refused ``SCAN`` write, retune timeout, late acknowledge
     - When a scan sequence has checked the outcome
   * - ``cg_slip``
     - Slip and stuff commands by direction and size (1 to 4 samples) and their cross
     - Every command that reaches ``erd_rsmp_slip`` outside a clear, from inside the design

Note that ``top_regs`` commits every pilot pattern and every corner of F and M while the block
is idle, so those bins show that each configuration is accepted and taken. Every spacing also
runs with traffic (``top_pilot_dense_2k``, ``top_pilot_8_2_2k``, ``top_cold_2k``,
``top_pilot_16_4_2k``).

Neither the size nor the direction of a window shift is visible at the ports, so ``cg_slip``
lives in its own module (``dv/top/erd_tb_slip_cover.sv``), which is bound into every
``erd_rsmp_slip`` instance with ``bind``. The RTL stays as it is. In 2K at 200 ppm the
drift manager asks for a shift as soon as the smoothed window distance reaches one sample, and
the window moves about 0.42 samples a symbol, so every request is one sample. For example,
``top_slip_200ppm_fast`` and ``top_slip_pilot_16_4_2k`` slip three times and
``top_slip_200ppm_slow`` and ``top_slip_pilot_8_2_2k`` stuff three times, each by one sample. Sizes 2 to 4 need a move of 1.5 samples or more between two symbols, which
no CI test makes, so those bins are excluded with that reason.

``make cov-report`` prints every bin with its hits and the tests that hit it, from the data of a
``make test`` run with ``BUILD=build/cov COVERAGE=1``. When a ``make accept`` run has left data
in ``build/``, its hits are shown next to them but never fill a bin. The report fails on an
empty bin unless ``cov/exclusions.txt`` holds an entry for it with a reason:

.. code-block:: text

   cover:cg_header.x_mode_guard.<bin> Hit by acc_blind_m2_g3 in make accept only.

Results
-------

The figures of the last run of the whole list, and of the acceptance runs, are in the
README's table of measured results, each with the test that measured it. Tests that fail are
listed in ``dv/known_failures.txt`` and in the README's known issues with their reasons.
