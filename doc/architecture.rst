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
phase step of ε/N turns per 1x sample.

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
estimation paper (section VI):

1. Coarse timing. ``erd_cpc`` computes the maximum-likelihood metric
   |γ(m)| − ρ·Φ(m) of the synchronization thesis (section 2.1, equations
   2.10 to 2.14) with its recursive sums, and takes the running argmax over
   one symbol period.
2. Fine timing. The metric is accumulated over ``L_FINE`` symbols for the
   N + 1 candidate positions centred on the coarse estimate, and the argmax
   of the sum is the start of a symbol's guard interval.
3. Fractional CFO. The angle of γ summed at that position over ``L_FINE``
   symbols gives −2π·ε, and the derotator takes it from the next symbol
   boundary.
4. Integer CFO. Two consecutive windows are captured and the third is
   skipped, so the FFT holds both. ``erd_plt`` forms the continual-pilot
   correlation W(i) = |Σ Y(l, k+i)·Y*(l−1, k+i)| for i from −32 to 32 and
   accepts the best offset only if it beats the second best by 16/9.
5. Pilot phase. The boosted-pilot energy of the four scattered-pilot shifts
   over two symbols sets the symbol index, so that its value modulo 4 is the
   scattered-pilot phase.
6. Fractional CFO again, now with the integer part removed.

Tracking then sends every symbol through both passes. The CFO loop in
``erd_trk`` has the loop filter of the synchronization thesis,
(KP + KI·z⁻¹)/(1 − z⁻¹), so Δu(n) = KP·e(n) + KI·e(n−1) and only u
accumulates. A change of gains then leaves u untouched. The error e(n) is
the common phase error of the symbol, converted to a frequency word by a
constant per mode and guard.

We use the continual-pilot correlation for the integer step rather than the
thesis's pilot energy. With a boost of 4/3 a wrong offset still collects at
least 9/16 of the right offset's energy, so a ratio test of 16/9 on energy
could never pass. On the correlation a wrong offset adds incoherently.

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
     - product lag line
     - 2048 × 48
   * - cpc
     - fine-timing accumulator
     - 8193 × 24
   * - fft
     - 3 buffers × 4 banks
     - 12 × 2048 × 32
   * - che
     - pilot grid, two values
     - 2 × 2304 × 32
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
     - K plus latency each
   * - Integer search
     - 65 × continual pilots (8K: 11,505)

A pipeline stage at 3.125 ns holds one 16 × 16 multiply (about 1.5 ns at
the slow corner) or two 32-bit adds (about 1.1 ns each).

Where the design departs from the plan
--------------------------------------

* The 8K continual-pilot list holds at most 256 entries (``CP_COUNT.N8K``),
  the size of the previous-pilot store in ``erd_plt``. The map region from
  entry 192 has room for 320.
* ``erd_cpc`` has one product lag line of NMAX/4 words addressed modulo N/4,
  not one per FFT size, and its fine-timing accumulator is NMAX × 32. Blind
  detection will need the three lag lines.
* The FFT window starts Ng/8 samples (at least 8) before the end of the
  guard interval, so it stays clear of the next symbol under timing error
  and delay spread. The channel estimate absorbs the phase ramp this causes.
* The FFT is decimation in time. Samples are stored digit-reversed at
  capture and the result lands in natural bin order.

Rules for parts not built yet
-----------------------------

These rules came out of the second review of the plan. The parts they govern
are not built yet, so they are written here for the designers who build them
and for the test plan.

* Scan restore. Restoring a parked context raises a retune request for the
  parked channel and keeps the parked symbol timer running. Warm verify
  starts, and its failures count, only after the tuner acknowledges.
  Otherwise the tuner is still on the scanned channel, two verifications
  fail, and the fallback to cold acquisition locks to the wrong channel.
* Drain passes. Sleep, a scan park and a restart commit drain the three held
  symbols. Each drain pass starts only when ``erd_out`` has room for the
  whole symbol, with a timeout for a stalled sink, and power-down or the first
  capture of the new epoch waits until the drain ends. Without that, an 8K
  sink at one beat per 8 clocks loses all three drained symbols, because they
  arrive about 7,000 clocks apart.
* Gear-1 intercept. The least-squares intercept is wrapped into ±π before it
  is divided by four. After a 2-sample shift in 8K the unwrapped intercept is
  a full turn off, which would read as a 223 Hz error.
