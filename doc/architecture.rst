Erding-OFDM receiver architecture
=================================

This is the design of ``erd_top`` for a new member of the team. What the
ports and registers show is in ``interface.rst``. The algorithms come from
two documents, cited by title and section:

* *Conception et Implémentation des Fonctionnalités de Synchronisation dans
  un Récepteur DVB-H*, a final-year project report on DVB-H
  synchronization, cited below as the synchronization thesis. Its section
  2.1 gives the cyclic-prefix timing and fractional-frequency estimator,
  section 2.2 the integer frequency estimate, and chapter 3 the tracking
  loop and the NCO-controlled interpolator.
* *Novel sampling clock offset estimation for DVB-T OFDM*, cited below as
  the SCO estimation paper.

The block is one antenna branch. The chip carries four of them, and nothing
is shared between branches. Everything runs on ``i_clk`` at 320 MHz with
one synchronous active-low reset. The elementary sample period T is 7/64 µs
at 8 MHz (35 clocks), 1/8 µs at 7 MHz (40 clocks) and 7/48 µs at 6 MHz
(46.7 clocks). Input arrives at about twice the elementary rate, and every
unit is sized to keep up with one input every 8 clocks, so the 1x stream
after the resampler carries at most one sample every 8 clocks.

Data path
---------

::

    i_s_axis --> rsmp --1x--> acq (cpc inside) --window + tag--> fft (3 buffers)
                   ^            |                                  |
                   |            |                       pass 1: plt --> che, trk, acq
                   +---- trk ---+                       pass 2: sbm (3-symbol delay)
                                                                   |
                                  che --H--> eqz <--Y--------------+
                                              |
                                             out --> o_m_axis
    cfg: APB4, shadow and committed banks, carrier map, epochs, counters, irq

``erd_rsmp`` removes DC, resamples with a cubic Farrow interpolator to
twice the elementary rate, decimates 2:1 with a half-band filter and
derotates at the 1x rate. Derotating after the interpolator, as the
synchronization thesis does, makes a frequency error of ε carriers a plain
phase step of ε/N turns per 1x sample. The derotator is a 32-bit phase
accumulator, a 16-bit sine and cosine generator and a complex multiply. The
generator reads a 256-entry quarter-wave table (``erd_sincos_rom``, written
by ``rtl/common/gen_sincos_rom.py``) and corrects it to first order with the
leftover angle, which keeps the error under 1.2 LSB. A frequency change only
changes the phase step, so a loop update or a gear shift never steps the
phase.

``erd_acq`` counts 1x samples and owns symbol timing. It contains the
cyclic-prefix correlator ``erd_cpc``. For every symbol it marks the N
samples of the FFT window and forms the symbol tag (``sym_tag_t``), which
travels with the symbol to the output. The tag carries the symbol index,
the register bank, the map bank, the epoch, mode and guard, what the
post-FFT units should do with the symbol (``kind``), the window shift since
the previous symbol, the block exponent that the FFT fills in, and the gap
and drop flags. Every later unit takes its configuration from the bank named
in the tag, never from whatever is current, so a commit can never split a
symbol between two configurations.

``erd_fft`` transforms each window in one of three rotating buffers. A
stage reads one buffer and writes another, and the third buffer captures the
next window, so input never waits. The result stays in its buffer and two
passes read it in place. Pass 1 is run by ``erd_plt`` in natural carrier
order. It extracts the pilots, sends the scattered pilots to ``erd_che``,
forms the common phase error from the continual pilots for ``erd_trk`` and
``erd_che``, and reports a lock metric to ``erd_acq``. Pass 2 is run by
``erd_sbm``. It reads the same buffer in natural order and writes symbol s
into the delay slot of symbol s − 3, reading s − 3 out of each address
first, so the three-symbol delay needs exactly 3 · K words. Symbol s − 3
then goes to ``erd_eqz`` together with its channel estimate from
``erd_che``, which by then holds pilots up to s. ``erd_out`` frames each
symbol as a header and K carrier beats.

The FFT of symbol s and both passes finish long before the window of s + 1
closes (see `Budgets`_).

Acquisition and tracking
------------------------

Cold acquisition follows the three-step frequency order of the SCO
estimation paper (section VI). With ``MODE.AUTO`` set it is preceded by
blind detection of the mode and guard (see `Blind detection`_).

1. Coarse timing. ``erd_cpc`` computes the maximum-likelihood metric
   |γ(m)| − ρ·Φ(m) of the synchronization thesis (section 2.1, equations
   2.10 to 2.14) with its recursive sums, once on the full band and once on
   the low-passed pairs of step 3, and takes the running argmax of each over
   one symbol period. The full-band peak is taken when |γ| ≥ ¾·ρ·Φ there,
   otherwise the low-pass peak when |γ| > ½·ρ·Φ there, and otherwise the
   period held no prefix (noise before the transmitter, for example) and the
   search runs again over the next one. The estimator assumes that the
   prefix and its copy are exactly N apart with correlation ρ. Under a
   sampling clock offset the copy sits N·ε samples further on, and at 1.5
   samples (8K at 180 ppm) the full-band correlation there is −0.17, so
   |γ| − ρ·Φ is negative everywhere and its argmax lands anywhere. The
   low-passed pairs still correlate at +0.7, and their peak lies within a few
   samples of the boundary.
2. Fine timing. The chosen metric is accumulated over ``L_FINE`` symbols for
   every position of the symbol period, in a window that starts N/2 before
   the coarse estimate, and the argmax of the sum is the start of a symbol's
   guard interval. It is accepted only with |γ| > ½·ρ·Φ there (ΣΦ is taken
   as ``L_FINE`` times Φ of the last pass), and otherwise coarse timing
   starts again. The window covers the whole period rather than the
   thesis's N + 1 positions, because the peak can move during the passes.
   For example, a dropout of 1.5 periods in 2K GI 1/8 moves it by N/2 + 128,
   just outside an N + 1 window, whose edge then lay 128 samples early.
3. Fractional CFO. The angle of a lag-N correlation summed over the guard
   window at that position over ``L_FINE`` symbols gives −2π·ε, and the
   derotator takes it from the next symbol boundary. Unlike γ, both samples
   of every pair first pass a 17-tap third-band low-pass
   (``erd_cpc_lowpass``, Q10 taps 342, 273, 123, 0, −39, −22, 0, 5, 1 from
   the centre out), and the products are labelled by their centre tap, so
   the window does not move. The 8 products at each end of the window are
   left out, because their taps reach past the guard, so a fine position one
   sample late no longer takes in samples that are not copies. We filter because under a sampling clock
   offset the receiver's copy of the prefix sits N·ε samples after the lag
   (1.64 samples at +200 ppm in 8K), where the full-band autocorrelation is
   −0.21. The angle then turns by half a carrier (−0.40 carriers on an 8K
   guard 1/4 case whose truth is +0.09) and the integer search fails.
   After the filter the correlation at that distance is +0.64 and the same
   case gives +0.089 carriers. Blind detection uses the full band only.
4. Integer CFO. Two consecutive windows are captured and the third is
   skipped, so the FFT holds both. ``erd_plt`` forms the continual-pilot
   correlation W(i) = |Σ Y(l, k+i)·Y*(l−1, k+i)| for i from −32 to 32 and
   accepts the best offset only if it beats the second best by 16/9.
5. Pilot phase. The boosted-pilot energy of the four scattered-pilot shifts
   over two symbols sets the symbol index, so that its value modulo 4 is the
   scattered-pilot phase.
6. Fractional CFO again, now with the integer part removed.

Tracking then sends every symbol through both passes, and ``erd_trk``
runs two loops with the loop filter of the synchronization thesis,
(KP + KI·z⁻¹)/(1 − z⁻¹). So Δu(n) = KP·e(n) + KI·e(n−1) and only u
accumulates, which means a change of gains or gear leaves u untouched. The
plan's incremental form integrated only through KI and needed about 130
symbols in 2K to reach 2 Hz. Each loop word u carries 16 fraction bits. The
CFO word is held within ±2^(20−mode), half a carrier, and the SCO word
within ±322,123 (300 ppm in Q2.30).

The tracking unit keeps the scattered pilots of the last eight data symbols
in eight slots of ``erd_ram_1r1w``, 576 words each in the full build. A
pilot of symbol r is read one clock before the same slot address is written
with symbol s, so pilots are taken at one per clock during pass 1. For each
pair (s, r) four symbols apart the pilot positions coincide. The store is
sized for spacing 12, so denser patterns are thinned on the way in: with
``SP_SHIFT`` 1 we keep every third pilot of a symbol and with ``SP_SHIFT`` 2
every second one, always with the first and the last. The kept pilots lie
on a grid of 12 or 16 carriers, and both symbols of a pair keep the same
carriers, so the fits see an ordinary sparser pattern. ``SP_SHIFT`` 3 and 4
keep every pilot. Each of the two pair units takes the angle of
P(k) = Y(s,k)·Y*(r,k) with its own vectoring CORDIC and keeps the angles of
the symbol in a small buffer. We unwrap every angle against a line, not step
by step along k. The slope of the line is the angle of Σ P(k)·P*(k − D)
over the pilot spacing D (12 or 16 after thinning), which cannot wrap for
slopes up to π/D per carrier and gives faded pilots little weight, and the
line passes through the pilot with the largest |P|. A second pass over the
buffer adds to each angle the whole turns that put it within ±π of the
line, removes the ramp 2π(k − kc)·Δ/N of the net tagged shift Δ between the
symbols, and adds up Σp and Σx·p with x = k − kc. The second pass takes
one clock per pilot and ends long before the pilots of the next symbol.

Stepwise unwrapping (each step between neighbouring pilots taken into ±π)
lost whole turns in Jakes fading. Under Doppler the phase of
H(s,k)·H*(s − 4,k) can turn by a whole turn across a deep fade, so a step
of more than π between neighbouring pilots is real, and one turn lost in
mid-band moves the 2K slope by about 180 ppm. With stepwise unwrapping
``top_sco_2k_jakes_p200`` ended 109 ppm off (114.8 ppm RMS) after 32
slips. With the line it reads 16.4 ppm RMS after 24 slips.

What is left comes from the channel itself. When the path gains change
between symbols s and s − 4, the power-weighted delay of the channel moves,
and H(s,k)·H*(s − 4,k) gets a phase slope that no unwrapping can tell from
SCO. ``dv/gen/sco_pair_noise.py`` fits the pilot products of a generated
case, with the channel taken at the true timing, so every slope it prints is
an error. On the case of ``top_sco_2k_jakes_p200`` (fmTU = 0.015, 5.2 µs
profile, 25 dB) the four-apart slope has 70 ppm RMS per symbol with the
line and 92 ppm step by step, and weighting the fit by pilot power does not
help (71 ppm). The mean of the per-symbol slopes over 64 symbols is still
22 ppm RMS. The error has zero mean in the complex products, though, and
the slope of the products summed over the same 64 symbols has 2.5 ppm RMS.
The fit-driven loop takes one fit per update, so its last updates before
the first batch leave ``SCO_EST`` about 15 ppm off in that case, and most of
the test window (symbols 60 to 160 of tracking) lies before the first batch
update at about symbol 141.

The same case at −200 ppm (``top_sco_2k_jakes_m200``) reads 90.4 ppm RMS
(89.8 in a rerun on this design), and the cause is the same single-fit
update, only larger. The run with ``+SCO_TRACE`` shows it, with symbols
numbered by their tag index (tracking starts at symbol 20 and the window
covers symbols 80 to 179). The seed puts the loop word 1.1 ppm from the
truth, and the fit updates keep it within 11.5 ppm up to symbol 83. Symbol
80 lies in a deep flat fade (genie MER 2.1 dB), around which the path
gains, and with them the channel's mean delay, change fast. Six fits of
symbols 74 to 83 read −87 to −161 ppm, well inside the delay-step limit.
The fit of symbol 83 reads −143 ppm and is taken, and 0.75 of it takes
``SCO_EST`` from 205.1 ppm to the 300 ppm limit. Symbol 89 is the first
that the five-symbol spacing allows after that, but it is the last symbol
of the first batch that ends in gear 1, so its fit is not used and the fit
source stops there. That batch is dropped because it saw fit updates. The loop word then stays 100 ppm
off until the first batch update, every fit of that time reads about
+100 ppm, and the MER stays near 2 dB from symbol 84. The batch update
comes at window symbol 83, reads 105.8 ppm and halves the error with the
gear-1 gain. The +200 ppm case
fails the same way with a milder last fit (+23 ppm at symbol 83, which
leaves the word 18.4 ppm off). Which fit comes last before the hand-over
decides the figure, so a change of seed or timing moves it a lot.

A reliability gate on single fits cannot help. On both cases the
neighbour coherence |Σ P(k)·P*(k − D)| / Σ |P(k)·P(k − D)| of the
four-apart pairs lies between 0.93 and 0.98 both for the fits that are
more than 50 ppm off (34 of 186 at −200 ppm, 59 at +200 ppm) and for the
others, because those pilots are strong and consistent. Only their mean
delay has moved.

What does help is summing the products per carrier.
``dv/gen/sco_loop_model.py`` closes a floating-point model of the loop on
the pilots of a generated case. It applies the timing error that the loop
leaves to the true channel, so it models the estimator and the loop but not
the fixed-point datapath, and it has no window shifts and no seed error.
The loop as built is modelled with one fit per update, the five-symbol
spacing and the fit source ending at symbol 70, without the batch update
that follows at about symbol 141. The summed estimator keeps, per
scattered-pilot carrier, the sum of the four-apart products of every data
symbol, each rotated to take out the drift of the loop word against a
reference ratio over the pair (the four loop words of the pair less the
reference, times N + Ng). In the design the ramp of the window shifts
would come out in the same rotation. With that drift taken out the sums
stay valid while the loop moves, so they can keep growing. At every batch
boundary (71 symbols at F/M = 63/2) the sums are halved and rotated onto
the loop word of that moment, which becomes the new reference. From the
gear shift on, every five symbols, each of the four pilot phases is fitted
on its own with the line unwrap, and the loop takes the reference plus the
mean slope, less its own word, as the error, with the gear-1 gains. The
fit drives gear 0 as today.

The reference matters. Sums against the absolute ratio turn by about 1.7
turns across the band at 200 ppm, and on the quasi-static case the line
unwrap then lost a turn at a channel notch in one of the four phases,
which left the loop 15 ppm off. A gate on the coherence of the sums held
no update on the Jakes cases at ±200 ppm at thresholds up to 0.95.

.. list-table::
   :header-rows: 1

   * - Case
     - Loop as built (model), tracking starting at symbols 6, 8, 10, 12, 14
     - Summed estimator (model), same starts
   * - ``top_sco_2k_jakes_p200``
     - 96.31, 56.36, 96.07, 37.61, 13.13 ppm RMS
     - 0.21, 0.26, 0.30, 0.36, 0.39 ppm RMS
   * - ``top_sco_2k_jakes_m200``
     - 3.53, 5.70, 95.90, 3.31, 94.48 ppm RMS
     - 1.68, 1.63, 1.58, 1.51, 1.45 ppm RMS
   * - ``acc_sco_2k_jakes_p50``
     - 90.98, 48.28, 54.52, 27.31, 108.10 ppm RMS
     - 0.52, 0.56, 0.56, 0.56, 0.56 ppm RMS
   * - ``acc_sco_2k_jakes_m50``
     - 12.27, 9.46, 6.53, 77.35, 5.36 ppm RMS
     - 6.22, 8.45, 7.91, 8.99, 8.25 ppm RMS
   * - ``acc_sco_2k_jakes_p10``
     - 18.38, 34.02, 21.09, 4.41, 43.76 ppm RMS
     - 1.22, 1.22, 1.26, 1.28, 1.29 ppm RMS
   * - ``top_sco_2k_static_m200``
     - 0.62, 0.29, 0.36, 0.30, 0.73 ppm RMS
     - 0.03, 0.03, 0.03, 0.03, 0.02 ppm RMS

The window is symbols 60 to 160 of tracking, as in the tests, and each
case has its own channel. The summed estimator is not enough on every
channel. At −50 ppm the loop word runs up to 25 ppm off around tracking
symbol 65, and over 64-symbol windows the slope of the summed products has
4.4 ppm RMS on that channel against 1.1 ppm at −200 ppm. Using the loop
word of the previous interval for the drift (a one-symbol error in where an
update lands) changes the figures by at most 0.12 ppm, except at −50 ppm
(up to 1.3 ppm).

The summed products need a line fit per phase. The differential form, the
angle of Σ A(k + D)·A*(k) over the summed products A, weights each carrier
by its power twice. Over 64-symbol windows (``dv/gen/sco_pair_noise.py``)
it has 10.7 ppm RMS at −200 ppm and 28.6 ppm RMS at +200 ppm, where the
line fit of the same sums has 1.1 and 2.5 ppm RMS.

The summed estimator is not built. It needs a per-carrier accumulator of
the four pilot phases in an ``erd_ram_1r1w`` (4 × 576 words in the full
build), a rotation of every product, a read-out pass with a CORDIC and a
fit per phase, and a new hand-over from the fit to the sums. That changes
the meaning of F and M and the reference model of the ``erd_trk``
testbench.

``erd_trk_fit`` forms the denominator n·Σx² − (Σx)² and inverts it by
the shared sequential Newton–Raphson reciprocal ``erd_recip`` (4 steps), so
no divide is needed. The fit gives the intercept a, rounded and wrapped into
±π, and the slope b in turns per carrier times 2^32. The wrap matters
because after a 2-sample shift in 8K the unwrapped intercept is a full turn
off, which would read as a 223 Hz error. Fitting against k itself would put
3.8 Hz per ppm of residual SCO into the intercept.

The slope gives the drift of the pair, α̂ = −b·N/2π samples (the shift ramp
is already out of b, so the known shifts are not added again). The store is
a ring of the last eight symbols, so every data symbol whose s − 4 is stored
has a fit. The fits drive the CFO loop in gear 1, mark delay steps and feed
the rejection test of the SCO batches, but they no longer drive the SCO loop.

The SCO estimate (``erd_trk_sco``) comes from sums, per pilot position, of
the products of the D = 4 pair. The pair unit hands each product over as it
forms it, narrowed to 18 bits per rail. We align it to the exponent of the
first product of the batch (up to 3 bits up, saturating, and 8 down), turn
the shift ramp out with a pipelined rotation CORDIC, and add it to its
position in a 2,304 × 62-bit store (x, then 24 bits per rail, saturating).
The position is 4·(ordinal of the pilot in its symbol) + (index mod 4),
which puts the positions in carrier order for every pattern the store
keeps. The four symbols 4 to 7 of a batch write their positions instead of
adding, so the store needs no clear. At the batch end a sequencer makes the
three passes of the interface specification. The passes narrow the sums to
18 bits with one shift per batch, chosen from the bits the batch used, so a
short batch keeps its precision. Pass 1 reads every position twice, for
S(i) and S(i − G), and sums the lag products and Σx, Σx² and the count.
One vectoring CORDIC, shared by all passes, gives the coarse slope and the
intercept, and in pass 3 the angle of every position. The rotation CORDIC
of the products turns the sums in pass 2, which never overlaps the
products. The refinement (P·Σx·r − Σx·Σr)/(P·Σx² − (Σx)²) runs on the wide
multiplier and the reciprocal, as the fit does, and the error is
−b·(N/(N + Ng))/2^20 in Q2.30. A full batch takes about 10,500 clocks from
its last pilot in the full build, far less than a symbol. Any x̄ gives the
same residuals, so pass 2 and 3 use x itself.

The fit histogram of a full batch has 64 counters of 8 bits. A fit's drift
word (as the fit error below) is scaled by 2^27 / 8 ppm = 15,625, which puts
the bin boundaries exactly at multiples of 8 ppm. The median bin is found by
a 64-clock scan after the batch end.

``erd_trk_sco`` holds the batch sequence, the passes, both CORDICs, the wide
multiplier and the decision. The product admission, the sum store and its
read-add-write are placed in ``erd_trk_sco_sum``, and the histogram with its
median scan in ``erd_trk_sco_hist``. The rotation CORDIC stays in the parent
because pass 2 shares it, so the sum unit hands each product out for rotation
and takes it back 18 clocks later.

The SCO loop takes only the accepted batch estimates. ``erd_trk`` counts the
gears in accepted updates, picks the gains of the gear (``SCO_GAIN_STEADY``
in the steady gear), and gives the loop filter a step limit of ±100 ppm in
the pull-in gear. The limit is one more pipeline stage of ``erd_trk_loop``,
so both loops now take seven clocks per update. e(n−1) is taken as zero
after a gear change, a discarded batch, a clear and a cold start. The
batch start after an update is two symbols after the batch end, so every
pair of the next batch is resampled under the new word.

A batch-driven word survives a cold start. ``erd_acq`` pulses
``sco_forget`` on a restart commit and at the tuner acknowledge of a park,
after the slot has been saved, and holds it while ``CTRL.ENABLE`` is clear,
because firmware may retune a disabled branch.
Without it the loop reset and the seed leave the word and the gear alone,
and the loop goes on in the steady gear. The scan slot keeps the
batch-driven bit, and a restore puts the loop into the steady gear when the
bit is set and into pull-in otherwise. After a cold start without a
batch-driven word, the first pull-in update whose estimate is within the
release limit, or else the fourth, raises a release with the index of the
first symbol resampled under it, and ``erd_plt`` holds every data symbol of
that start before it. The limit 2^25 / (N + Ng) is a table of the four 2K
values, one per guard, shifted right by the mode, which rounds down exactly
as the division does. The estimate is compared as it is taken, a clock
ahead of its update. A flag set by the release and cleared by a loop reset,
a forget and a restore keeps it to one per start, because ``erd_plt`` moves
its release index to the last one it is sent.

The scan slot also keeps the output hold of ``erd_plt``, because a channel
parked before its pull-in released it would otherwise be output under a
word that is still pulling in. At the save ``erd_plt`` reports its hold
with no release taken yet, so a channel whose release has come is saved as
released, since the saved word carries that update. The word moves seven
clocks after the update starts, in the pipeline of ``erd_trk_loop``, so a
release counts for the save only 8 clocks after ``erd_plt`` has it. A park
saved in between stores the channel as held, which only delays its output
after the restore. A restore loads the bit into the hold and drops the
release, which belonged to the scanned channel. Because the restore also puts a word that
is not batch-driven back into pull-in with its count and release flag
cleared, a held channel is released by its own next pull-in, as a cold
start is. A held slot always has a word in pull-in, because the release
comes at the fourth pull-in update and the word becomes batch-driven only
after the sixth (``a_held_in_pull_in`` in ``erd_est``). A restored held
channel that is parked again saves its hold again.

A channel delay step looks to the fit like a burst of sampling drift, and
left alone it runs the SCO loop into its 300 ppm limit and makes the CFO
word jump. ``erd_trk`` marks a step by any of three tests, and a mark holds
the marked symbol and the next three, whose pairs all straddle the step.
Their CFO update is skipped, their fits never become the reference of the
second test, and an SCO batch that holds one of them is discarded. The
known shifts are not touched, because their ramp is removed in the pair
units before the fit.

The hold has to start at the step symbol itself. The gear-0 error of that
symbol is its CPE, which compares its continual pilots with those of the
symbol before, and these differ by the ramp 2π·k·d/N across the band. A
4-sample step in 2K turns that CPE by about half a turn, and with the 2K
gear-0 gains (KP = 1/16, KI = 1/32) the update would move ``CFO_EST`` by
about 0.03 carriers at once and by half that again through KI·e(n−1).

The first test is the delay step limit of the interface specification
(section Tracking), done with a multiply and no divide. When the fit job
enters, the period N + Ng of its tag is registered. The bound (N + Ng)·6711
and its negative follow in the next two clocks, long before the fit ends
(6711 is 4·800·10⁻⁶·2^21, because α̂ has 21 fraction bits). One clock after
the fit pair leaves, α̂ is compared with both bounds, so the flag is ready
before the symbol's done. A two-bit count then holds the marked symbol and
the next three, and the mark reaches ``erd_trk_sco`` with the symbol's done
(``i_sym_marked``), which drops the running batch.

The second test catches steps below that limit. A step of d samples moves
the four fits that straddle it by d/(4·(N + Ng)) at once, while an SCO
update of Δ reaches the next four fits a quarter at a time, because each
pair sees one more symbol at the new ratio. So we also mark a fit that lies
more than 250 ppm from the last accepted fit (one that was neither marked
nor held). That is 2.1 samples in 2K GI 1/32 and 10.2 samples in 8K GI 1/4.
The bound (N + Ng)·2097 comes from the same period register, and the
window of ±bound around the accepted fit is registered in the clock after
either changes, so the test is one more pair of compares beside the limit
test and sets the same flag. The first fit after a hold becomes the new
reference without this test. Otherwise a reference that was itself far off,
for example in a deep fade, would mark every later fit and hold the loops
for good. A clear, a loop reset or a seed load also drops the reference.
In ``top_delay_step_small_2k`` a 4-sample step in 2K GI 1/32 moves the four
straddling fits from about 0 ppm to 473.7 ppm, and the fit after the hold
reads 0.0 ppm.

The third test covers the stretches where the second has no reference.
After a start no pair exists for the first four data symbols, and the first
fits after a start or a hold straddle any step that fell just before them,
so an unchecked reference would be a bad one. From every clear, context
load, loop reset and seed load, and from every hold end, up to the next
accepted fit, and during every hold, we compare the channel delay that
``erd_che`` sends for each data symbol with that of the previous data
symbol. The change d(s) + 256·shift(s) − d(s − 1), in 1/256 sample with the
tagged shift of s added back, marks a step when its magnitude exceeds the
same window, and a mark during a hold starts the hold again. The delay
passes three registers: the change and the period of its tag, then the
magnitude and the window (N + Ng)·2097, then the compare, with the
magnitude shifted up by 13 bits to the 21 fraction bits of the window. A
clear, a loop reset and a seed load drop the previous delay, and a symbol
whose index does not follow it is not tested.

In a fading channel the delay that ``erd_che`` measures is far noisier than
the fits, because it comes from the phase slope of one symbol's pilots. In
the 2K GI 1/4 Jakes case of ``top_sco_jakes_ci`` it moves by 3.2 samples
RMS between neighbouring symbols and by up to 10.5, against a window of
2.56 samples, so the bare test held the first symbols of every start and
the first SCO batch came too late. A change must therefore also exceed four
times the mean absolute change. We keep S, eight times that mean, in the
same register stage as the compare, and mark only when 2·|change| > S. S is
reset to 8,192 (a mean of 4 samples) and kept through every start, because
a warm start or a restore needs it from its first symbol. In AWGN at 25 dB
it falls below the window after about 15 tracked symbols, and in the Jakes
case it settles near 20 samples, so steps of 4 samples there are left to
the fits.

Because S outlives every start, whatever teaches it must be trusted. The
delays of noise symbols before a loss of lock jump by many samples, and a
step's own change is large too, so a plain mean was raised by both and kept
a 4-sample step at the next start from being marked for 10 to 20 tracked
symbols. We therefore update S ← S + min(|change|, S/2) − S/8 only on a pair
whose two symbols passed their lock tests. The sequencer sends every failed
lock test to the tracking unit. A symbol's lock verdict comes with its CPE,
which in 2K reaches the tracking unit about 65 clocks after the symbol's
delay, so S takes each pair one delay late, and only when no test failed
from the delay before its first symbol to the delay after its second. That
holds whichever side of its delay a verdict falls. The clip at the mark
threshold lets S grow by at most 3/8 per symbol, which bounds what an
outlier with a passing lock test can do.

The verdict of symbol s has to be known before its CFO update, before
``erd_trk_sco`` takes its mark and before the hold count steps, and all
three follow the fit's done. In every mode, guard and pilot pattern that
the top-level tests use, in the 2K and the full build, the delay arrives 26
clocks after the symbol's last scattered pilot (18 with ``SP_SHIFT`` 1 when
the last pilot is thinned away from the delay measurement) and its verdict
three clocks later. A symbol with a fit is done 500 to 1,190 clocks after
its delay, but one without a pair is done 8 clocks after its last pilot,
before the delay. So while the third test is in force, the fit's done
waits for the verdict on the same symbol index. The wait is at most 21
clocks and falls on the four data symbols after a start, because later
symbols have fits. It also ends at a clear or a context load, at the
verdict of a later symbol and at the first pilot of the next symbol, so the
fit is idle before the next job arrives and a delay that never comes leaves
its symbol untested. Outside the stretches of the third test the done does
not wait.

Two kinds of step are still not marked. A step under the second bound
(2.1 samples in 2K GI 1/32) reads as drift of up to 250 ppm, and the loop
can take it. A step close to a multiple of N/12 (170.7 samples in 2K) turns
every neighbour product of the pairs, which lie 12 carriers apart, by whole
turns, so the fits read only the remainder. ``top_delay_step_alias_2k``
steps by 171 samples in GI 1/4, the four fits read about 31 ppm, and the
SCO loop takes one of them. The third test does not help there. With the
12/3 pattern the channel estimator measures the delay over the same pilot
spacing D = 12, so in that run the delay of a single symbol moved only from
2.57 to 2.91 samples across the step. Such a step also lies outside the
±85.3 samples that this measurement covers, so the window does not follow
it either. Only with ``SP_SHIFT`` 2 is the delay spacing (8) finer than the
pair spacing (16).

The third test also marks moves that are no step. In a fading channel the
power-weighted delay of the channel moves with the path gains, and in the
2K GI 1/4 Jakes case of ``top_sco_jakes_ci`` the delay of neighbouring
symbols differed by 3.2 samples RMS and by up to 10.5 samples, against a
window of 2.56 samples. Each such move while the test is in force holds
four symbols, and the holds can follow one another, because every hold end
puts the test in force again. In that case the holds after the start of
tracking ran over tracking symbols 2 to 14, so the first pull-in batch
began at tracking symbol 16.

Window drift management smooths the channel delay that ``erd_che`` measures
for every data symbol, d_s += (d − d_s)/8 with 16 fraction bits, after
subtracting the shift of every symbol that carries one. When the smoothed
delay has moved by one sample or more from its first value after a clear
and no slip is pending, it asks the synchronizer for a slip of
floor(E + 0.5) samples, clipped to ±4. Past Ng/2 it reports drift past the
guard. The channel estimator measures the delay from the phase step between
neighbouring scattered pilots of the symbol, Y(m)·Y*(m−1), weighted by
m(M − m) so that the sum equals the least-squares numerator. The
denominator depends only on the pilot count M and the pilot spacing D,
which the mode, ``SP_SHIFT`` and pilot phase fix, so it comes from a small
constant table. The sum is shifted right by 4 + 2·mode before the multiply
by that constant, one bit more for D = 8 and one less for D = 16, so every
constant lies between 2^15 and 2^16 and keeps its precision. Before the
weighted sum each pilot step gets back the step of the Ng/8 window
back-off, D·2^(8+g) in binary angle for guard 1/2^(5−g), so the delay
counts from the end of the guard interval and a single path at the
acquired timing reads 0. Measured from the window start, the 256-sample
back-off of 8K guard 1/4 would saturate the ±128-sample delay word, and no
slip would ever be asked for.

The channel estimator keeps the scattered pilots in a grid of two values per
position. Position p stands for carrier S·p with S = ``SP_SHIFT``, and
symbol l writes the positions with p mod 4 = l mod 4 into bank l[2], so the
same addressing serves every pattern and only the carrier of a position
depends on S. The grid is sized for S = 1, which is 6,817 positions in 8K.
A request reads every position from both banks, one read per clock, so with
S = 1 the estimate leaves at one carrier every two clocks. The frequency FIR
has one phase per carrier between two grid positions, S in all, and loads
all four phases of the selected set for every request.

With S = 2, 3 and 4 the delay measurement takes every pilot, so D is 8, 12
or 16. With S = 1 we pass it every third pilot, which gives D = 12 and the
counts of the default pattern, because the 1,705 pilots of an 8K symbol at
D = 4 would overflow the 19-bit weights. The weights reach M²/4, which is
181,902 for D = 8 in 8K. A path is measured correctly within ±N/(2·D)
samples of the end of the guard, so D = 16 in 2K gives the narrowest range,
±64 samples.

We use the continual-pilot correlation for the integer step rather than the
thesis's pilot energy. With a boost of 4/3 a wrong offset still collects at
least 9/16 of the right offset's energy, so a ratio test of 16/9 on energy
could never pass. On the correlation a wrong offset adds incoherently.

Breaks in the symbol sequence
-----------------------------

The synchronizer keeps a symbol timer in clocks. While tracking it measures
the clocks of 8 symbol periods between real boundaries in a 24-bit count,
and starts the measurement again after a slip or a re-alignment. When the
input stops (sleep, a dropout, a park written as the input stops) the timer
coasts: a rate accumulator adds 8·period every clock against the measured
8-period clock count, so the predicted sample position, the boundaries and
the symbol index go on as if the samples were still arriving. Coasting ends with the first
real 1x sample after the input resumes, and the samples that were missed are
caught up then. A gap before the first measurement starts cold acquisition
instead.

A warm verify then checks the prediction. It starts 64 samples after the
first real 1x sample, to let the resampler's filters settle, and arms a
fractional CFO estimate over one period. Once a period plus 64 samples has
arrived, the argmax of one period of metrics must lie within ±Ng/2 of the
predicted boundary. On a pass the count is re-aligned to the peak, the CFO
step is taken at the next boundary, and the first data window is captured
with ``GAP``. Its lock test is the pilot-phase check. A verify that gives no
answer in 6 periods fails, a dropout during a verify does not count as a
failure, and a second failure raises ``WARM_FAIL`` and starts cold
acquisition. The first data window comes 2 to about 3.2 periods plus 7Ng/8
after input resumes, so at most about 3.7 periods with a guard of 1/4, within
the 4 symbols that the requirements allow.

A dropout is 1024 clocks without a front-end sample while the symbol timing
is valid. The window being captured is abandoned and the delay is flushed,
because draining would still leave the abandoned symbol's slot empty. Sleep
waits two boundaries so the last captured window clears the FFT, then asks
``erd_sbm`` to drain. If the input stops in that wait, the dropout verdict
ends it. We then abandon only the window being captured, in ``erd_acq_win``
and at the FFT input one clock after the verdict, wait until ``erd_fft``
reports idle, so a whole window still in the transform goes through pass 1
first, and drain as usual. A drain needs no input, so nothing of the burst
is lost. Once the drain is done the estimator histories are cleared,
tracking stops and the SRAM groups go down. A wake is honoured
only after the block is asleep. A restart commit uses the same drain. It
stops window capture at the commit's boundary, drains at the second
boundary under the old bank, clears the histories and starts cold
acquisition under the new bank.

A flush reaches every unit that holds part of a symbol. ``erd_plt`` ends its
pass-1 job and drops pending FFT results in the flush clock, and in the next
clock it releases no buffer and gives no result, so it takes the next symbol
with no CPE history. ``erd_out`` reads a symbol out only once its last
carrier is in, so a flush can take back the symbol being written and skip
those whose pass 2 started before it. We made the buffer store-and-forward
for this, because in automatic mode a symbol under way when the transmitter
changed must not reach the sink.

A sleep behind a sink that has stopped purges ``erd_out`` once, 2^17 clocks
into the wait for group 4. The purge keeps the symbol on the stream and
drops every symbol behind it. It counts the words still to leave from the
header's mode rather than from ``tlast``, takes back the prefetch words of
later symbols by moving the read pointer back over them, and sets the write
pointer to the end of the kept symbol. Group 4 itself goes down only with an
empty buffer, so the power-down never meets a presented beat, and
``erd_sbm_pwr`` counts group 4 as settled for the sleep while it is held.

A slip request from the tracking loops is clipped to ±4 samples, ignored at
zero, and issued at the next tracking boundary once the resampler is idle.
It stays in flight until the resampler has dropped or repeated its samples,
and the next window's tag carries the shift.

Blind detection
---------------

In automatic mode the correlator runs every (N, guard) pair of the build at
once. One sample lag line of NMAX words serves the three FFT sizes, and for
each size a product lag line of N/4 words holds the products that leave the
four guard windows, read N/32, N/16, N/8 and N/4 back. So each size drives
its four hypotheses from one line, as the recursive sums (2.13) and (2.14)
of the synchronization thesis allow. One shared 8 × 8 multiplier set forms
the products of the three sizes in turn, which needs at least 8 clocks
between 1x samples.

Each hypothesis keeps a peak tracker in flops over ``L_DET`` periods of its
own length. The metric magnitude is the shift-and-add estimate
max(L, 7/8·L + S/2), within −3 % and +0.8 % of the true value. A round
lasts ``L_DET`` periods of the longest mode of the build (L_DET × 10,240
samples in the full build, L_DET × 2,560 in the 2K build). At the end of a
round a hypothesis qualifies when its peak position stayed within Ng/8 of
its mean and |γ| > (ρ/2)·Φ at the peak. We first asked for a positive
metric, but with the default ρ of 230/256 the right hypothesis often has a
slightly negative one at 10 dB. Among the qualifying hypotheses the largest
peak metric normalized by Φ wins, compared by cross-multiplication. The
walk starts at the shortest guard of each size, and a longer guard of the
same size takes over while its peak |γ| over Φ reaches 3/4 of the kept
one's. A window inside the true guard scores as well as the guard, while one
twice as long scores half, so this picks the transmitted guard even at
``L_DET`` 1, where the position test over one period cannot reject the
shorter window. A round in which nothing qualifies gives no result.

The first result comes about L_DET + 1 periods of the longest mode after the
start, because the longest lag line must fill first. The synchronizer then
restarts the coarse, fine and frequency steps in the detected mode. While
tracking, every round's winner goes to the synchronizer as the monitor. A
round that spans a transmitter mode change can name a third pair, and the
``MON_PERIODS`` count absorbs it.

Timing drift and the sub-band correlation
-----------------------------------------

Until the sampling-clock loop runs, timing drifts against the window by up to
2 samples per symbol in 8K at 200 ppm. Between two symbols that turns the
continual pilots by a phase ramp of more than a full turn across the band, and
a plain sum Σ Y(l, k)·Y*(l−1, k) cancels. So ``erd_plt`` sums the products in
sub-bands, 2 in 2K, 4 in 4K and 8 in 8K, with carrier k in sub-band
⌊SUB·k/K⌋ (found by comparing k against constant edges). The integer search
and the lock metric use the sum of the sub-band magnitudes. For the CPE we
take the slope σ as the angle of Σ S_(b+1)·S_b*, turn each sub-band sum by
−(b − (SUB−1)/2)·σ and take the angle of the total. With about 22 pilots per
sub-band the noise-only lock metric stays well under the default threshold
of one half. The unit test ``plt_pass1`` runs 8K with 1.2 and 2.05 samples of
drift per symbol.

SCO seed
--------

A cold start used to enter tracking with the SCO loop word at zero, and at
200 ppm the first fit update came four symbols into tracking. Until then
the drift turned the pilots that the time interpolation combines by more
than a radian at the band edges, and the first five output symbols matched
no transmitted symbol. So we now seed the loop word during acquisition
from measurements that the pilot unit already makes.

The integer search sums Y_B(k+i)·Y_A*(k+i) per sub-band for every
candidate i, and the CORDIC already returns the angle of each sub-band sum
with its magnitude. ``erd_plt_int`` adds up the wrapped angle steps between
neighbouring sub-bands of each candidate, so a total step of more than half
a turn unwraps (about 1.5 turns across 8K at 200 ppm), and keeps the total
of the best candidate with its offset. While the list is walked it also
counts the pilots n and sums their carriers S in the first and the last
sub-band that hold pilots. The centroid distance is then
(n_f·S_l − n_l·S_f)/(n_f·n_l), and ``erd_plt_seed`` forms

  seed = s · scale(guard) · n_f·n_l / (4 · (n_f·S_l − n_l·S_f))

in Q2.30, with s the step in binary angle and scale(guard) the 16-bit
N/(N + Ng) that ``erd_trk`` uses for its errors. The distance is normalized
and inverted by its own ``erd_recip`` (about 50 clocks). The other products
are at most 16 × 16 bits, apart from the two 9 × 22-bit cross products. For
the 2K list of the test map (24 and 21 pilots, centroids at carriers 399.7
and 1307.3) a 200 ppm case at GI 1/32 gives a step of 0.186 turns.

The integer windows see the full offset, and at 200 ppm the edge carriers
of 2K sit 0.17 carriers off their bins. By the usual (π·ε)²/3 estimate
that leaves the edge pilots about 10 dB above their inter-carrier
interference. The seed in ``top_sco_start_2k_*`` was 7 and 16 ppm
off, and with it the first output symbols lost 1.9 and 4.7 dB. So the two
pilot-phase windows, which come two symbols later at the seeded ratio, now
also go through the CPE path. The walk reads their continual pilots besides
the scattered-pilot positions, ``erd_plt_cpe`` correlates the second
against the first as for data, and erd_plt_band's slope (the mean step
between neighbouring sub-bands) leaves as a refinement instead of a CPE or
a lock metric. ``erd_plt_seed`` multiplies it by the number of links and by
the quotient it kept from the seed, adds the seed and loads the sum. The
pass-1 sequencer holds a phase window until the CPE path is done as well.

``erd_trk`` loads either value straight into the SCO loop word through the
same load as a restored context, but leaves the gear, the histories and the
fit store alone. The resampler runs at the new ratio from the next sample.

``TRK.SEED`` turns the seed off. ``erd_plt`` starts ``erd_plt_seed`` only
when the field is set in the bank of the integer-search job, and passes a
refinement only when it is set in the bank of the pilot-phase job, so the
loop word stays at zero. We gate the start rather than the load in
``erd_trk`` because the jobs carry the bank tag, while the seed reaches
``erd_trk`` untagged. The loop reset of every launch clears the seed that a
refinement would build on. Without that, a seeded start that reached
tracking with no refinement would leave its seed armed, and the next launch
(after a restart drain, which has no flush) could refine and load it.

Output hold without a seed
--------------------------

With the seed off the loop starts from zero. At 200 ppm in 2K GI 1/4 the
window then drifts by 0.51 samples per symbol, and over the four symbols
that the time interpolation spans a pilot at the band edge turns by about
5 radians, so the interpolated estimate is useless. In the short slip
test the first six output symbols used to match no transmitted symbol, and
the next seven were 1.8 to 13.6 dB below the genie.

So ``erd_plt`` holds the data of such a start back. A reliable integer
search in a bank with ``TRK.SEED`` = 0 sets the hold, and one with the seed
on clears it. While the hold is set, a data symbol still goes through pass
1, so its pilots reach the channel estimator, the CPE and the loops, but its
FFT buffer is handed straight back instead of going to pass 2. The hold ends
when two fits in a row read less than 1/8 sample of drift over their four
symbols. The fit slope b of ``erd_trk`` is that drift in 1x samples times
2^(21 − mode), so the limit is 2^18 >> mode on b. The first symbol that
passes is tagged ``GAP``.

We chose 1/8 sample because a drift d over four symbols turns a band-edge
pilot by 2π·0.42·d, about 0.33 radian for d = 1/8, and linear interpolation
of a phasor that turns by θ errs by about θ²/8. The estimate error then
stays near −37 dB at the edge. The residual ratio at that point (12 ppm in 2K GI 1/4,
3 ppm in 8K GI 1/4) leaves inter-carrier interference below −34 dB. The
fits lag the loop by up to four symbols, which costs a few clean symbols
but keeps the rule simple. The symbol released first uses pilots from at
most three symbols before it, all inside the span of the last two fits.

A channel whose own delay moves between symbols four apart scatters the
fits, and in Jakes fading single fits read 60 to 70 ppm RMS of apparent
SCO in 2K, so an unseeded start there can stay held for a long time. We
have not run such a case. Normal operation keeps the seed on, where the
hold never starts.

DC removal
----------

The DC-removal high-pass runs at the input rate with a pole of 2^−15 by
default. We first had 2^−10, and that cost 1.8 dB of MER in ``top_cold_2k``
(``make test``), because
such a filter notches the carriers within about half a carrier of DC, and the
notch output changes from symbol to symbol. The channel estimate cannot
follow that, and the error lands on the few carriers next to DC, which is
input DC shifted by the CFO. With the slow pole the same test is within
0.2 dB of the genie-synchronized reference. The cost is a settling time of about
30,000 input samples for a front-end DC step.

Configuration and commits
-------------------------

``erd_cfg`` holds the shadow registers and two committed banks. A commit
copies the shadow into the idle bank at a symbol boundary and bumps the
epoch. The idle bank is free only once no symbol in flight is tagged with
it. Each unit that holds symbols reports the banks of their tags
(``hold_t``), and ``erd_top`` ORs the reports. Before the synchronizer has
symbol timing, a commit is taken at once, because otherwise a block set for
the wrong bandwidth would wait forever for a boundary.

The register block is split along these lines. ``erd_cfg`` decodes APB,
answers reads and refuses bad writes, ``erd_cfg_shadow`` holds the shadow
registers with their field rules, ``erd_cfg_commit`` holds both committed
banks and the commit rule, and ``erd_cfg_irq`` holds the interrupt status,
the mask and the event counters.

The carrier map has its own bank bit. Firmware writes the idle map bank,
and a commit flips the map bank only if it was written since the last
commit. Flipping on every commit would select a stale map after a
gain-only commit.

Memories
--------

Every array sits behind ``erd_ram_sp`` or ``erd_ram_1r1w``. Sizes for the
full build:

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
     - Words × bits
   * - cpc
     - sample lag line
     - 8192 × 16
   * - cpc
     - product lag lines, one per FFT size
     - (512 + 1024 + 2048) × 48
   * - cpc
     - fine-timing accumulator
     - 10240 × 32
   * - cpc
     - low-pass product lag line
     - 2048 × 48
   * - fft
     - 3 buffers × 4 banks
     - 12 × 2048 × 32
   * - fft
     - deferred 2K window
     - 512 × 47
   * - trk
     - scattered-pilot store, 8 slots
     - 8 × 576 × 32
   * - che
     - pilot grid, two values, sized for ``SP_SHIFT`` 1
     - 2 × 6912 × 32
   * - plt
     - previous continual pilots
     - 256 × 32
   * - sbm
     - three-symbol delay, even and odd banks
     - 3 × 6817 × 32
   * - out
     - symbol buffer, even and odd banks
     - 8192 × 48
   * - cfg
     - continual-pilot lists, two banks
     - 2 × 512 × 13

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Clocks
   * - Shortest symbol at one input per 8 clocks
     - 2K GI 1/32: 33,792. 8K GI 1/32: 135,168
   * - FFT
     - 2K: 6 × 512. 4K: 6 × 1,024. 8K: 7 × 2,048, plus stage latency
   * - Pass 1 and pass 2
     - K plus latency each, pass 2 2·K with ``SP_SHIFT`` 1
   * - Integer search
     - 65 × continual pilots (8K: 11,505)
   * - Integer answer after the last sample of the second window
     - FFT, search and about 20 more. With the standard lists (45, 89 and
       177 entries) 6,100, 12,032 and 25,957 (``top_int_fail_2k``, ``_4k``,
       ``_8k``), with the longest (64, 128 and 256) 7,335, 14,567 and
       31,092, at most 23 % of the shortest symbol

A pipeline stage at 3.125 ns holds one 16 × 16 multiply (about 1.5 ns at
the slow corner) or two 32-bit adds (about 1.1 ns each).

Where the design departs from the plan
--------------------------------------

* The 8K continual-pilot list holds at most 256 entries (``CP_COUNT.N8K``),
  the size of the previous-pilot store in ``erd_plt``. The map region from
  entry 192 has room for 320.
* The fine-timing accumulator of ``erd_cpc`` is (NMAX + NMAX/4) × 32, not
  × 24, because it sums up to 15 periods of 28-bit metrics.
* The pilot store of ``erd_trk`` uses one-read one-write RAMs, about 1.36
  times the area of single-port RAMs, so the pilot of the reference can be
  read while the new symbol's pilot is written.
* After a change from 8K to 2K the 8K transform (14,432 clocks) still runs
  when the second 2K window starts, and the first 2K transform holds two of
  the three buffers. ``erd_fft`` then takes the new window into a 512-word
  FIFO until a buffer frees. It fills to about 396 words. Behind a 4K or 8K
  transform an overrun still drops the window.
* The FFT window starts Ng/8 samples (at least 8) before the end of the
  guard interval, so it stays clear of the next symbol under timing error
  and delay spread. The channel estimate absorbs the phase ramp this causes.
* The FFT is decimation in time. Samples are stored digit-reversed at
  capture and the result lands in natural bin order.

Rules from the second review
----------------------------

These rules came out of the second review of the plan.

* Scan restore. Restoring a parked context raises a retune request for the
  parked channel and keeps the parked symbol timer running. Nothing of the
  scanned channel is output once the restore is asked for. Warm verify
  starts, and its failures count, only after the tuner acknowledges.
  Otherwise the tuner is still on the scanned channel, two verifications
  fail, and the fallback to cold acquisition locks to the wrong channel.
* Drain passes. Sleep, a scan park and a restart commit drain the three held
  symbols. Each drain pass starts only when ``erd_out`` has room for the
  whole symbol, with a timeout of 2^17 clocks for a stalled sink, and
  power-down waits until the drain ends. Without that, an 8K sink at one
  beat per 8 clocks loses all three drained symbols, because they arrive
  about 7,000 clocks apart.
  A sleep or a park whose input stops before the second boundary of its
  wait drains as well. The dropout verdict abandons only the window being
  captured, and the drain starts once the FFT holds no window, because a
  drain needs only the pilots already held.
  A disable ends a park whose drain has not ended. The sequencer goes idle
  and stops the timer whose coast the drain may be waiting for, so the scan
  unit goes idle in the next clock, writes no slot, and ``erd_acq`` flushes
  the held symbols as any disable does. A park that has written its slot
  keeps its retune request until the handshake completes.
* Gear-1 intercept. The least-squares intercept is wrapped into ±π before it
  is divided by four.
