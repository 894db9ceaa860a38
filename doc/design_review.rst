Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second review of the plan followed. Each
row gives the failing case that the review showed, its severity, the fix now
in the design or the specification, and the test or run that covers it.
Tests are make targets of ``make test`` unless the row says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Integer CFO on pilot energy: with a 4/3 boost a wrong offset keeps
       at least 9/16 of the right one's energy, so a 16/9 reliability test
       never passes and cold acquisition stalls
     - serious
     - Continual-pilot correlation over two consecutive symbols, with the
       FFT holding both results
     - ``top_int_offset_*`` (−32, −1, 0, +1, +32), ``top_cold_2k`` (2.45 carriers), ``plt_pass1``
   * - DR-02
     - Farrow NCO without an integer bit: at W = 1.0002 the extra output due
       every 5,000 inputs is lost and that SCO sign is never corrected
     - serious
     - η has an integer bit and one input slot can produce two outputs
     - ``rsmp_count_plus``, ``rsmp_count_minus``, ``top_sco_2k_awgn_p200``, ``top_sco_2k_awgn_m200``
   * - DR-03
     - LS fit against k puts the slope into the intercept, 3.8 Hz per ppm of
       residual SCO and 112 Hz for one slip in 8K
     - serious
     - Fit against k − kc, known shift ramps removed before the fit
     - ``trk_fit`` (pure delay change and a slip with no CFO, in 2K and 8K), ``top_track_2k``
   * - DR-04
     - After a slip the channel estimate mixes pilots of two window frames,
       up to ±2.6 rad at the 2K band edges
     - serious
     - Every contributing pilot is rotated into the data symbol's window by
       the net tagged shift, in either direction
     - ``che_unit_2k``, ``che_unit_8k`` (slips and stuffs on both sides of a data symbol, against the true channel), ``top_slip_200ppm_slow``, ``top_slip_200ppm_fast``
   * - DR-05
     - The first symbols after a start or clear interpolate with grid values
       that were never written
     - serious
     - A valid bit per stored value, and the latest value alone until two
       exist
     - ``che_unit_2k`` (first symbols after a clear), ``top_first_symbols_2k``, ``top_sleep_off_2k``, ``top_wake_drift_2k``
   * - DR-06
     - The CPE of symbol s is needed by the estimator before it exists
     - minor
     - Accumulated phase kept per symbol and applied at interpolation time
     - ``che_unit_2k``, ``top_track_2k``
   * - DR-07
     - A mode or map commit mid-stream leaves held symbols interpolated with
       the new configuration
     - serious
     - Restart commits drain the held symbols under the old bank, then
       restart cold under the new bank, and every unit reads the bank named
       in the tag
     - ``cfg_unit``, ``acq_2k_g32_restart``, ``sbm_unit``, ``top_restart_map_2k``,
       ``top_restart_boost_2k``, ``top_bandwidth_2k``, ``top_mode_change``,
       ``top_commit_sweep``. A change of the scattered-pilot pattern
       (``top_restart_pilot_2k``) fails because the estimator handles the
       12/3 pattern only (known issue)
   * - DR-08
     - The map bank flips on every commit, so a gain-only commit after a map
       commit selects the stale map
     - serious
     - Map bank bit of its own, flipped only when the idle map bank was
       written since the last commit
     - ``cfg_unit``, ``top_regs``, ``top_restart_map_2k`` (a gain-only commit after the map
       commit keeps the new map, lock and output)
   * - DR-09
     - The CPE ignores window shifts, and a 2-sample slip in 8K reads near π
     - serious
     - Previous continual pilots rotated by the tag's shift ramp
     - ``plt_pass1`` (8K slips of ±2 samples). The 8K guard 1/4 cold start at 200 ppm and 10 dB (``top_track_8k_g4_200ppm``, accept) now reaches tracking and slips, but its output symbols are scored before the SCO loop has pulled in and fail (known issue)
   * - DR-10
     - A sequence break strands or misorders held symbols
     - serious
     - Every break flushes the delay, releases bank holds and clears history.
       Slots go by arrival order
     - ``sbm_unit`` (flush and drain cases), ``acq_2k_g16_breaks``, ``acq_2k_g8_warm``, ``top_reset_traffic``, ``top_dropout``, ``top_dropout_acq``, ``top_sleep_ret_2k``, ``top_wake_drift_2k``, ``acq_2k_scan_restore``
   * - DR-11
     - The scattered-pilot phase is never acquired, so three starts in four
       use data carriers as pilots
     - serious
     - Pilot-phase step after the integer step, and a symbol index that
       counts through gaps
     - ``top_sp_phase_0`` to ``top_sp_phase_3``, ``acq_2k_g8``
   * - DR-12
     - F = 4, M = 1 is accepted and the slope denominator is zero
     - minor
     - 1 ≤ F ≤ 64, 2 ≤ M ≤ 32, and F ≤ 8 or M = 2, anything else refused
       with PSLVERR
     - ``cfg_unit``, ``top_regs``
   * - DR-13
     - The incremental loop form integrates only through KI and needs 130
       symbols in 2K to reach 2 Hz
     - serious
     - Loop filter (KP + KI·z⁻¹)/(1 − z⁻¹)
     - ``trk_cfo_loop``, ``trk_loops``, ``top_track_2k``, ``top_track_4k``, ``top_track_8k`` (accept)
   * - DR-14
     - Pass 2 and the output buffer need two accesses per clock on
       single-port RAMs
     - minor
     - Parity-banked delay slots and output buffer with a prefetch
     - ``sbm_unit`` (pass-2 throughput assertion), ``out_unit``, ``top_backpressure``
   * - DR-15
     - Larger-rail scaling with three guard bits leaves 8K at about 60 dB
       SQNR
     - minor
     - Magnitude-estimate scaling with two guard bits and two extra bits in
       the butterfly
     - ``fft_sqnr_2k``, ``fft_sqnr_4k``, ``fft_sqnr_8k``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - 8K, guard 1/4, 117 ppm SCO at cold start: timing drifts 1.2 samples
       per symbol, the continual-pilot product turns a full turn across the
       band and the sum cancels, so the integer search and the lock test
       fail inside the required SCO range
     - serious
     - The continual-pilot correlation is summed in sub-bands. The integer search and the lock test use the sum of sub-band magnitudes, and the CPE is taken after removing the phase slope between neighbouring sub-bands
     - ``plt_pass1`` (8K with 1.2 and 2.05 samples of drift per symbol)
   * - SR-2
     - Restoring a parked scan context starts a warm verify while the tuner
       is still on the scanned channel, and the fallback to cold
       acquisition locks to that channel
     - serious
     - Restore raises a retune request for the parked channel, keeps the
       parked symbol timer running, stops all output when the restore is
       asked for, and starts warm verify only after the acknowledge
     - ``acq_2k_scan_restore`` (acknowledge three periods late), ``erd_acq_ctx`` and ``sim_acq_ctx`` (``make formal``), ``top_scan_late_ack_2k`` (restore acknowledged 147,456 clocks late, nothing of the scanned channel output after the restore)
   * - SR-3
     - 8K drain at sleep with a sink at one beat in 8 clocks: the three
       drained symbols arrive 7,000 clocks apart and all three are dropped
       by the output buffer
     - serious
     - Each drain pass starts only when the output buffer has room for the
       whole symbol, with a timeout for a stalled sink, and power-down waits
       for the drain
     - ``sbm_unit_8k`` (one word per 8 clocks, no drop), ``top_drain_slow_8k``, ``top_drain_stall_2k``
   * - SR-4
     - A commit requested before any symbol timing exists waits for a
       boundary that never comes, for instance a block set for 8 MHz on a
       7 MHz channel
     - serious
     - Without valid symbol timing a commit is taken at once
     - ``top_commit_no_timing``, ``cfg_unit``
   * - SR-5
     - A 2-sample shift within four symbols in 8K makes the unwrapped LS
       intercept a full turn off, a false 223 Hz error in gear 1
     - serious
     - The intercept is wrapped into ±π before it is divided by four
     - ``trk_wrap`` (8K guard 1/4, gear 1, 2-sample shift), ``trk_track``
   * - SR-6
     - Shadow writes during a pending commit are copied at the boundary, so
       the new epoch runs with half of one update and half of the next
     - serious
     - Shadow and map writes are refused with PSLVERR while a commit is
       pending, shown in ``STATUS.COMMIT_PENDING``
     - ``top_commit_pending``, ``cfg_unit``

Changes made during design
--------------------------

Six changes to the architecture came out of design and testing, after
both reviews. They were not put through a review of their own. Each row
gives the case that showed the need, the change and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DC-1
     - With the default batch (F = 1, M = 30) the first SCO update comes
       121 symbols after tracking starts, and 200 ppm of drift turns the
       pilots that the time interpolation combines by several radians at
       the band edges meanwhile
     - serious
     - In gear 0 the SCO loop takes one error per data symbol from the
       four-symbol fit, used only if its reference symbol comes two or
       more data symbols after the last update
     - ``trk_track``, ``top_sco_2k_awgn_p200``, ``top_sco_2k_awgn_m200``,
       ``top_sco_2k_static_m200``, ``top_slip_200ppm_slow``
   * - DC-2
     - After an 8K-to-2K change the last 8K transform still runs when the
       second 2K window starts, the first 2K transform holds the other two
       buffers, and a result held longer than about 2,000 clocks dropped the
       window
     - serious
     - ``erd_fft`` takes the new 2K window into a 512-word FIFO until a
       buffer frees
     - ``fft_mode_change_hold``, ``fft_overrun``
   * - DC-3
     - A flush from a loss of lock or a mode change one clock after pass 2
       requested a channel estimate cleared the grid under the running
       request
     - minor
     - The grid clear is held until the running request ends
     - ``che_unit_2k`` and ``che_unit_8k`` (clears one, two and 700 clocks
       into a request), ``top_auto_guard_2k``
   * - DC-4
     - Cold start at ±200 ppm in 2K GI 1/32. The SCO loop word started at
       zero and took its first fit update four symbols into tracking, so
       the first five output symbols matched no transmitted symbol. A
       seed from the integer windows alone was 7 and 16 ppm off, because
       the uncorrected offset puts the band-edge carriers 0.17 carriers
       off their bins, and the first output symbol then lost 1.9 and
       4.7 dB
     - serious
     - The SCO loop word is loaded during acquisition with a seed from
       the sub-band phase step of the integer search, refined by the
       continual-pilot slope of the pilot-phase pair taken at the seeded
       ratio (``erd_plt_int``, ``erd_plt_seed``, ``erd_plt_cpe``). The
       load leaves gear, histories and fit store as they are. The
       interface specification states the seed and which symbol leaves
       first after each kind of start
     - ``top_sco_start_2k_p200``, ``_m200`` (every output symbol, first
       eight each within 1 dB), ``plt_pass1``, ``plt_modes``,
       ``plt_flush`` (seed and refinement against the NumPy model),
       ``acc_sco_start_8k_p200``, ``_m200`` (accept)
   * - DC-5
     - 2K GI 1/32 at 25 dB, the channel delay steps by 48 samples (3/4 of
       the guard) while tracking. The window followed by slips, but each of
       the four fits that straddle the step read thousands of ppm, so
       ``SCO_EST`` ran to its 300 ppm limit and the CFO word jumped. 15 of
       the 34 judged symbols came out more than 3 dB below the model, with
       no flag
     - serious
     - A fit whose drift is beyond 4·(N + Ng)·800·10⁻⁶ samples marks a
       delay step. Neither loop takes that data symbol or the next three,
       and the SCO batch that holds it gives no estimate. Assertion
       ``a_no_delay_step_in_sco`` in ``erd_trk``
     - ``top_delay_step_2k``, ``top_drift_2k``, ``trk_drift`` (45- and
       50-sample jumps against the model)
   * - DC-6
     - 2K GI 1/4, +200 ppm, 25 dB, 5.2 µs exponential profile with Jakes
       Doppler at fmTU = 0.015, F/M = 63/2 (``top_sco_2k_jakes_p200``).
       The pairs unwrapped their phases step by step along k, and across a
       deep fade the phase of H(s,k)·H*(s − 4,k) can turn by a whole turn
       between neighbouring pilots. A lost turn in mid-band moves the slope
       by about 180 ppm, and ``SCO_EST`` ended 109 ppm off (114.8 ppm RMS)
       after 32 slips
     - serious
     - Each angle is unwrapped against a line through the strongest pilot
       whose slope is the angle of Σ P(k)·P*(k − D), in a second pass over
       an angle buffer in each pair unit. The case now reads 16.4 ppm RMS,
       still above 2 ppm because the channel's own mean delay moves between
       symbols four apart. The −200 ppm case reads 90.4 ppm RMS, because
       the last fit update before the hand-over to the batch estimate came
       from a pair next to a flat fade and put the loop word at its 300 ppm
       limit (known issues)
     - ``trk_fit``, ``trk_wrap``, ``trk_sco_corners``, ``trk_sco_switch``
       and ``trk_track`` (models with the same unwrap rule),
       ``top_sco_2k_jakes_p200`` and ``top_sco_2k_jakes_m200`` (known
       failures)

Review of the changes made during design
----------------------------------------

The first three changes made during design (DC-1 to DC-3 above) and the
one-symbol store-and-forward output buffer were reviewed against the
requirements and the interface and architecture documents, by reading only.
Each row gives the failing case, its severity, the fix and the tests that
cover it. DC-4 to DC-6 were reviewed later, in the next section.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DC-R1
     - 2K GI 1/4, +200 ppm, 25 dB AWGN at the reset F = 1, M = 30 and
       ``TRK.GEAR`` = 16. Gear 0 made two or three SCO updates, and gear 1
       then waited for its first batch, so ``SCO_EST`` stood still from
       about symbol 17 to 121 (to about 71 at F/M = 63/2), at 3 to 12 ppm
       with KP = 3/4 and about 170 ppm with the old reset gains
     - serious
     - The fit error keeps driving the SCO loop in gear 1 up to the last
       symbol of the first batch that ends in gear 1. New reset SCO gains
       (KP, KI = 3/4, 1/16 for the fit error and 1/2, 1/16 for the batch
       error, every mode)
     - ``trk_sco_switch``, ``top_sco_2k_awgn_p200``,
       ``top_sco_2k_awgn_m200``, ``top_sco_2k_static_m200``,
       ``top_sco_2k_jakes_p200``, ``acc_sco_2k_*`` (accept), all with the
       reset gains. The top-level tests are known failures until they have
       been run with the reset gains
   * - DC-R2
     - Same case with KP, KI = 3/4, 1/16. The first batch update took the
       last gear-0 error (50 ppm) as e(n−1), about 3 ppm through KI, and
       the batch's reference came before the gear-0 ratio steps, so β̂
       read about +1 ppm. The residual sat near −4 ppm for a whole batch
     - serious
     - The estimate of a batch that saw a fit update is dropped, the next
       batch starts at least two symbols after the last fit update, and the
       first batch estimate enters with e(n−1) cleared. Assertions
       ``a_batch_after_fit`` and ``a_no_fit_after_batch`` in ``erd_trk``
     - ``trk_sco_switch`` (loop word within 2 ppm of the truth on every
       symbol from the last fit update through the first batch update, at
       1/30 in AWGN and 63/2 with Doppler), model fault 13 of
       ``make trkv-faults``
   * - DC-R3
     - 8K sleep with ``PWR_OFF`` behind a sink taking one beat per 8
       clocks. The power-down walk started when the drain ended, but the
       last drained symbol (6,818 beats) is readable only once its pass
       ends, and reading it takes 54,544 clocks at that rate. Group 4 went
       off with thousands of beats unread, and with retention the tail left
       only after the wake
     - serious
     - ``erd_sbm_pwr`` asks group 4 to leave on only once the last symbol
       in the output buffer has left, or once the sink has taken nothing for
       2^17 clocks. The other groups go down as before
     - ``top_drain_slow_8k`` (power-off), ``acc_drain_slow_ret_8k``
       (retention, accept), ``sbm_unit``, the ``erd_sbm_pwr`` proof and
       ``sim_sbm_pwr``
   * - DC-R4
     - F = 8, M = 32 fills all eight pilot slots with references, so a
       four-apart fit exists for only a few symbols per batch and the loop
       stalls near 12 ppm for about 125 symbols
     - minor
     - ``TRK`` refuses F > 4 unless M = 2, with PSLVERR
     - ``cfg_unit``, ``top_regs`` (F/M 8/32, 5/3 and 8/3 refused, 4/32,
       5/2 and 8/2 accepted)
   * - DC-R5
     - ``DELAY_EST`` had two origins. The estimator takes out the Ng/8
       window back-off, so a single path at the acquired timing reads 0,
       while the register map counted from the window start. In 8K guard
       1/4 that reading would be +256 samples, past the ±128-sample field
     - minor
     - One origin, the end of the guard interval, in the register map, the
       architecture and the estimator
     - ``che_unit_2k`` and ``che_unit_8k`` (single paths at known delays
       behind a window Ng/8 early, every guard in 2K, 4K and 8K, within
       1/32 sample of the true delay)

Review of DC-4 to DC-6 and three later changes
----------------------------------------------

DC-4 to DC-6 were reviewed together with three changes of the same release
that had not been reviewed either: the purge of the output buffer when group
4 is forced off after 2^17 clocks with nothing taken, the flush of a drain
that would start before the fourth data window of tracking, and the dropout
watch of a warm sleep. For each change we asked whether the design does what
the interface and architecture documents say at every clock (reset during
it, the event on the boundary clock, two events in one clock, a counter at
its limit) and which test would fail if it were wrong. The review was done
by reading. DC-R6 was also shown by a run of the ``erd_out`` unit bench with
one added case, which is now the test ``out_unit_purge_race``. No top-level
test was rerun, so the top-level tests named below are as the verification
document describes them.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Change
     - Read in full
     - Read in part
   * - DC-4, SCO seed
     - ``erd_plt_seed``, ``erd_trk``, ``erd_trk_loop``
     - The seed changes of ``erd_plt``, ``erd_plt_int`` and ``erd_plt_cpe``,
       the symbol plan of ``erd_acq_flow``, the SCO seed section of the
       architecture document
   * - DC-5, delay-step hold
     - ``erd_trk``
     - The state machines of ``erd_trk_fit`` and ``erd_trk_sco``, the delay
       step paragraph of the architecture document
   * - DC-6, line unwrap
     - ``erd_trk_pair``
     - The thinning and input acceptance of ``erd_trk_pilot``
   * - Output purge
     - ``erd_sbm_pwr``
     - ``erd_out`` (purge, output and symbol bookkeeping), the purge case of
       ``tb_erd_out``, the output buffer section of the interface
       specification
   * - Drain flush
     - ``erd_acq_break``
     - ``erd_acq`` (all but the window and index bookkeeping), the pass, slot
       and drain logic of ``erd_sbm``, the park wait of ``erd_acq_scan``, the
       first-output-symbol section of the interface specification
   * - Sleep dropout watch
     - ``erd_acq_sleep``, ``erd_acq_break``
     - The dropout watch and coast of ``erd_acq_timer``, the watch of
       ``erd_acq_seq``, the sleep and wake section of the interface
       specification

No fault was found in the drain flush. The count of data windows is cleared
by every estimator clear and flush, every drain comes two boundaries after
its request, once the last window has left pass 1, and a drain pulse that
meets its own flush ends two clocks later with nothing held, so the sleep,
park and restart sequences go on. ``top_commit_race_boundary_2k`` covers it
in ``make accept``. The flush has no assertion of its own, and one that no drain pass
starts before four data windows would make a fault visible in every
top-level test. The sleep dropout watch ends the wait in every case we
worked through (verdict on a boundary clock, restart drain turned into a
sleep, wake written in the wait), and the sleep proof and
``top_sleep_burst_end_2k`` would fail without it. DC-R9 is about what it
does with the held symbols. The delay-step hold skips exactly the marked
symbol and the next three, the mark is set by the clock of the symbol's
done at the latest (two clocks after the fit pair), and ``top_delay_step_2k`` with ``a_no_delay_step_in_sco`` would fail
without it. DC-R10 and DC-R11 are steps that it did not mark. The fit
change test of the architecture document now marks the steps of DC-R10, and
DC-R11 remains open. The line
unwrap of ``erd_trk_pair`` matches its description, and its widths hold for
the thinned spacings 12 and 16 in both builds. Its unit tests compare the
RTL with models that use the same rule, so only ``top_sco_2k_jakes_*``
(known failures) judge the rule itself. In the seed path a refinement that
arrives while the seed is still being computed would be lost, but the
pilot-phase pair comes at least two boundaries after the integer result, and
the seed takes well under 100 clocks.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix proposed
     - Covered by
   * - DC-R6
     - Shown by a run. A purge in the clock in which the sink takes the last
       beat of a symbol, for instance a sink that resumes just as group 4
       leaves on. The symbol leaves whole, but ``erd_out`` counts the
       symbols that it held before that clock, so it raises an
       ``OUT_DROP`` for the symbol and flags the next header with ``DROP``.
       The bench reports a drop event without a symbol, and the next header
       reads ``000241c00035`` where ``000041c00035`` is expected (bit 33,
       ``DROP``)
     - minor
     - Leave a symbol whose last beat is taken in the purge clock out of the
       purge count (``symbol_count_r`` less ``take_back`` and
       ``symbol_leave``), and set ``drop_pending_r`` only if that count is
       not zero
     - Fixed as proposed. ``out_unit_purge_race`` passes
   * - DC-R7
     - By reading. Group 4 forced off behind a sink that stopped inside a
       symbol. The waiting beat is withdrawn and the symbol ends without
       ``o_m_axis_tlast``, which breaks the AXI4-Stream rule that TVALID
       stays up until its transfer and puts a partial symbol on the output,
       where the requirements allow drops of whole symbols only. The
       interface lists both as exceptions (README known issue 8). Note also
       that a beat can still transfer in the clock in which ``o_pwr_req[4]``
       leaves on, which the interface text does not say
     - minor
     - Purge only symbols whose header has not been taken. Behind a sink that
       stopped inside a symbol, keep group 4 on and complete the sleep with
       a status bit that says so. Fixed in this way. ``erd_out`` keeps the
       symbol whose header or a later beat has been presented and purges
       the others, once per sleep, 2^17 clocks into the wait for group 4.
       Group 4 goes down only with an empty buffer, and the sleep completes
       with ``STATUS.OUT_HELD``
     - ``out_unit`` (three stop placements and a purge of an incoming
       symbol), ``out_unit_purge_race``, ``top_sleep_stop_2k``,
       ``top_sleep_stop_mid_2k``, ``top_sleep_stop_wake_2k`` (both accept), the
       ``erd_out_stream`` and ``erd_out_whole`` proofs with a free purge, and
       ``erd_sbm_pwr``. The old purge fails ``out_unit_2k``, both sink-stop
       top-level tests and ``a_hold_kept`` (bounded check, step 13)
   * - DC-R8
     - By reading. ``SCAN.PARK`` behind a sink that takes nothing for 2^17
       clocks. ``erd_acq`` raises the retune request with the drained
       symbols still in the output buffer, and nothing purges them, because
       only group 4 leaving on triggers the purge. When the sink takes
       again, headers of the parked channel leave after the retune request,
       which the wait for an empty buffer was meant to prevent
     - minor
     - Purge the buffer when the park wait times out, counted and flagged as
       for group 4, or state in the interface that these symbols can leave
       after the retune request
     - Stated in the interface (Background scan). The design is unchanged
       and no test covers it
   * - DC-R9
     - By reading. Time slicing with ``CTRL.SLEEP`` written as the burst ends
       and the input stopping in the same clock, or at any time before the
       second boundary. The dropout verdict flushes the held symbols instead
       of draining them (three symbols, and the last window as well if it
       was still in the FFT), so the tail of every such burst is lost. The
       loss is neither counted nor flagged apart from ``GAP`` after the wake.
       The held symbols could be drained, because a drain uses only the
       pilots already held and needs no input. The design does what the
       interface says, and ``top_sleep_burst_end_2k`` expects the loss
     - serious
     - At the dropout verdict abandon only the window being captured (window
       unit and FFT input), then drain the held symbols and power down after
       the drain as in any warm sleep
     - Fixed as proposed. The drain waits until the FFT holds no window,
       and the data windows are counted at their last sample, so an
       abandoned window does not count towards the four pilot phases.
       ``top_sleep_burst_end_2k`` now requires every window captured whole
       before the gap to leave the block (sent symbols 27 to 29 are
       drained), and the sleep proof passes with ``a_warm_sleep_no_flush``
       and ``a_warm_sleep_drained``
   * - DC-R10
     - By reading. 2K GI 1/32, the channel delay steps by 3 samples while the
       fit error drives the SCO loop (about the first 120 symbols of
       tracking at F/M = 1/30). The four fits that straddle the step read
       about 355 ppm each (3/(4·2112)), below the hold limit of 800 ppm
       (6.76 samples). The loop takes one of them unless an update fell just
       before the step, and with KP = 3/4 the word moves by about 270 ppm.
       In gear 1 a step inside an SCO batch enters that batch's estimate
       as well.
       README known issue 6 names the gap
     - serious
     - Also mark a step when a fit differs from the last accepted fit by more
       than a limit above the fit noise (for example 250 ppm, against the 60
       to 70 ppm RMS of the Jakes pairs), since a step moves exactly four
       consecutive fits
     - Fixed as proposed with a limit of 250 ppm. The first fit after a
       hold becomes the new reference untested, so an outlier reference
       cannot hold the loops for good. ``top_delay_step_small_2k`` and
       ``top_delay_step_small_late_2k`` (both accept) pass with every symbol
       within 3 dB of the model, ``SCO_EST`` within 0.23 and 0.49 ppm and
       ``CFO_EST`` within 0.0002 carriers after the step. Steps under
       4·(N + Ng)·250·10⁻⁶ samples (2.11 in 2K GI 1/32) still enter the
       loop
   * - DC-R11
     - By reading. 2K GI 1/4, 12/3 pattern, a channel delay step of 174
       samples. The pair pilots are 12 carriers apart, so a step of N/12
       (170.7 samples) turns every neighbour product by a whole turn and
       reads as no drift. The fits read only the remainder of 3.3 samples
       (325 ppm), below the hold limit of 8.2 samples, and the loop takes
       one as in DC-R10. Steps within 8 samples of N/12 pass the hold in
       this way, and likewise in 8K (683 samples) and at N/16 with spacing 16
     - minor
     - Hold the loops also when ``DELAY_EST``, whose ambiguity is N/3, moves
       by more than a few samples between symbols four apart
     - Open. The proposal does not work, because with the 12/3 pattern
       ``erd_che`` measures the delay over the same spacing D = 12, so its
       ambiguity is N/12 as well. ``top_delay_step_alias_2k`` (accept, known
       failure) steps by 171 samples in 2K GI 1/4. The fits read about
       31 ppm, the delay of a single symbol moves from 2.57 to 2.91 samples,
       the SCO loop takes one fit (``SCO_EST`` 24.28 ppm off), the CPE of
       the step symbol moves ``CFO_EST`` by 0.035 carriers, and 7 symbols
       fall 3.3 to 5.3 dB below the model. A hold on a large CPE of a
       single symbol is a possible fix that has not been tried. With the
       batch loop of this release the same case puts the step inside the
       SCO pull-in, before the first output, and ``SCO_EST`` was up to
       25.69 ppm off after it (accept). A batch that holds a marked step is
       discarded, but an aliased step is not marked
   * - DC-R12
     - By reading, not shown reachable. ``have_seed_r`` of ``erd_plt_seed``
       is cleared only by a flush, a new seed or a refinement, and the cold
       start after a restart drain has no flush. If a cold start with
       ``TRK.SEED`` = 1 ever entered tracking without a refinement (no slope
       from the pilot-phase pair), a later restart commit that clears
       ``TRK.SEED`` would let the next pilot-phase pair refine the stale seed
       and load it, although the architecture document says the loop word
       then stays at zero. We found no path that skips the refinement
     - minor
     - Fixed as proposed. The loop reset of every launch clears
       ``have_seed_r`` and drops a seed in progress, and the refinement is
       gated with ``TRK.SEED`` of the pilot-phase job's bank as the start is
       gated
     - ``plt_seed_stale``, which fails with either change undone
   * - DC-R13
     - By reading. No CI test runs a cold start at 200 ppm with the seed on.
       ``top_slip_200ppm_ci`` clears ``TRK.SEED``, the only other CI cold
       start with an SCO is the scanned channel of the scan tests at 12 ppm,
       and ``top_sco_start_2k_*`` run in ``make accept`` and were last run on
       the design of one change.
       A fault between ``erd_plt`` and the SCO loop word, such as a seed that
       is never loaded, would pass CI, because ``plt_pass1``, ``plt_modes``
       and ``plt_flush`` check the seed only at the pilot unit
     - minor
     - A short CI variant of ``top_sco_start_2k_p200`` that stops after the
       first eight output symbols, or an assertion in ``erd_top`` that the
       SCO loop word equals the seed after it is loaded
     - Addressed by ``top_sco_start_static_2k_ci``, which runs in CI and
       checks every output symbol of a cold start at −200 ppm with the seed
       on. ``top_sco_start_2k_p200``, ``_m200`` (accept)

Findings of the output, scan and acquisition changes
----------------------------------------------------

The output stream, park, scan and integer-search changes of this release
were checked by new tests and by free inputs in the proofs, and several
faults came out of those runs and probes rather than from a review by
reading. Each row says how the fault was shown.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DC-R20
     - Shown by ``sim_acq_ctx`` with free inputs and by the context proof
       (step 42, also with the inputs tied off). A tuner acknowledge seen in
       the last clock of a wait ended the wait and still raised
       ``RETUNE_TIMEOUT``, and a second wait of the same handshake that ran
       out raised it again
     - minor
     - No timeout is raised in the clock whose acknowledge ends the wait
     - ``erd_acq_ctx`` (``a_timeout_once``, unbounded) and ``sim_acq_ctx``,
       which both fail on the old RTL
   * - DC-R21
     - By reading (the old README listed it). The ``INT_FAIL`` spacing of 3
       boundaries in 4K and 8K holds only if the integer answer comes before
       the second boundary after the second window opens
     - minor
     - None needed. The answer takes the FFT time, 65 clocks per list entry
       and about 20 clocks, at most 23 % of the shortest symbol period with
       the longest lists. The interface states the rule for every mode, and
       ``a_int_answer_in_time`` in ``erd_acq`` guards it
     - ``top_int_fail_4k`` (CI) and ``top_int_fail_8k`` (accept), spacing
       3, 3 and 3
   * - DC-R22
     - By reading. A park whose input stops at the write or between its two
       boundaries flushed the three held symbols, where a sleep drains them
       (the same loss as DC-R9)
     - serious
     - As DC-R9 for the park. Only the window being captured is abandoned,
       the unit waits for the FFT to be idle, drains, and saves the slot once
       the output is empty and the coast has caught up
     - ``top_scan_park_stop_2k``, ``top_scan_park_stop_late_2k`` (accept, both
       fail on the old design) and ``acc_scan_park_stop_8k`` (accept)
   * - DC-R23
     - By reading. No test placed a cold restart or a cold sleep in the clock
       of a window sample, the placement that once let a sample leave
       without timing
     - minor
     - Placement tests
     - ``top_restart_race_sample_2k`` (accept, ``CTRL.ENABLE`` cleared while
       tracking) and ``top_sleep_race_sample_2k`` (``CTRL.SLEEP`` in the
       integer search), which fail with the window output gate removed. A
       restart commit cannot land on a window sample, because it is taken at
       a boundary and a window ends at least 8 samples before it
   * - DC-R24
     - Shown by a probe. ``CTRL.ENABLE`` cleared while a park waits for its
       boundaries or its drain. With the input running the park went on into
       the cold start that followed (``a_one_watch``). With the input
       stopped the drain waited for a coast that had stopped, so
       ``SCAN.BUSY`` stayed set and every later park or restore was refused
       until reset
     - serious
     - A disable ends a park whose drain has not ended. The unit goes idle,
       no slot is written, no request is made and the held symbols are
       flushed. A raised retune request completes its handshake, and a
       restore whose acknowledge meets a disable loads nothing
     - ``top_scan_park_disable_2k`` (accept, fails on the old RTL with the input
       running and stopped), ``erd_acq_ctx`` (``a_stop_ends_park``,
       ``a_busy_until_handshake_end``) and ``sim_acq_ctx``
   * - DC-R25
     - Shown by a run (``top_sleep_stop_mid_2k``, accept). The drain wait for room
       counted from the end of the previous pass, not from the sink's last
       beat, so a drained symbol could be dropped while the sink was still
       taking (first drop 130,561 clocks after the sink stopped)
     - minor
     - The wait restarts on every beat taken, as the interface says
     - ``sbm_unit`` (a sink taking one word per 40,000 clocks, fails on the
       old timer) and ``top_sleep_stop_mid_2k`` (accept)
   * - DC-R26
     - Shown by a run (``acc_sco_2k_jakes_p10``). The assertion
       ``a_corr_bound`` of ``erd_plt_cpe`` summed its margin in 32 bits,
       which wrapped for every lock energy of 4,278,255,358 or more, and its
       margin of 1/256 was below the rotator's rounding on small pilots. The
       datapath was within its error budget
     - minor
     - The margin is derived step by step (CORDIC gains, rotator 3.94 LSB
       per pilot, magnitude 12.93 LSB per sub-band, energy floor) and
       evaluated as a real
     - ``plt_cpe_bound``, which fails on the old assertion, and
       ``acc_sco_2k_jakes_p10`` (accept), which runs past the old failure
       point
   * - DC-R27
     - Shown by a trace of ``top_mode_change``. The testbench model
       estimated the drained symbols after a guard-change commit with
       pilots up to s + 3, which the block never captured, and extended the
       time line past the latest pilot. The block's CSI was right (35.37
       against 35.56 with the held pilots), the model's was not (27.65 and
       23.96). The same fault failed ``acc_sleep_ret_8k``
     - serious (testbench)
     - The model ends a drained symbol's pilot history at the last captured
       symbol in the commit, sleep and park sequences, and takes the latest
       pilot alone past it, as the time weights are 0 to 3/4. The interface
       states the rule
     - ``top_mode_change`` and ``acc_sleep_ret_8k`` (accept),
       ``top_sleep_*_2k``, ``top_scan_*_2k``, ``top_restart_*_2k``

Review of the SCO loop in a moving channel
------------------------------------------

A reviewer who had the requirements and the erd_trk paragraph of the plan,
with the measured Jakes facts, worked the cases of the 5.2 µs exponential
channel at fmTU = 0.015 by hand. The loop was then specified from a
floating-point model (``dv/gen/sco_loop_model.py``, eight channel draws per
case at ±10, ±50 and ±200 ppm, see the verification document) before any
RTL figure was taken, and built to that specification.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DC-R14
     - 2K GI 1/4, Jakes, F/M = 63/2, ±200 ppm. With M = 2 every β̂ of the
       SCO paper's estimator is one four-apart fit (60 to 70 ppm RMS), the
       channel's delay wander stays correlated for about 8 symbols, and the
       batch mean telescopes to the wander at its ends, 12 to 18 ppm per
       batch. The histogram mode cannot remove an error that is not made of
       outliers. In the model the section IV estimator read 34 to 59 ppm RMS
       per batch in 2K Jakes and the mean of the fits 18 to 23
     - serious
     - The batch statistic is the per-position sum of the four-apart pilot
       products over the batch, with one least-squares slope of those sums
       (a coarse line from positions 16, 32 or 64 apart, a centred intercept
       and an unweighted refinement). It reads 1.0 to 1.3 ppm RMS per batch
       in 2K Jakes and 0.25 to 0.28 in 8K. A batch more than 32 ppm from the
       median of its own fits is discarded and counted in ``SCO_BATCH``
     - The model sweep, ``trk_sco_corners`` and ``trk_sco_switch`` (RTL
       against the floating-point statistic), ``trk_sco_closed`` (closed
       loop on the model's pilots), ``acc_sco_2k_*`` and
       ``acc_sco_8k_jakes_m200`` (accept)
   * - DC-R15
     - With 16 ppm per batch a steady error of 2 ppm needs a 32-batch time
       constant, and a window of four batches after the first batch update
       still holds 88 % of the starting error
     - serious
     - With the summed statistic a batch reads about 1.2 ppm, so a steady
       gear of KP = 1/4 (floor 0.38 σ) suffices. The window is fixed in the
       specification at 60 + 2·(F + 4·M + 2) symbols after the start of
       tracking, ten batch periods long (symbols 206 to 935 at 63/2, 306 to
       1535 at 1/30)
     - The model (worst draw 1.56 ppm RMS), ``acc_sco_2k_*`` (accept), every
       SCO test prints its window
   * - DC-R16
     - Pull-in carried the single-fit error: a seed as noisy as a fit, a
       clamp on each step but not on their sum, and a release rule that
       passed on about 15 % of fits whatever the error. Band-edge pilots
       turned by 1.3 to 1.7 rad at 50 to 65 ppm off
     - serious
     - Pull-in on 8-symbol batches of the same statistic, each update
       clamped to ±100 ppm, six of them, then two batches in gear 1 at
       KP = 1/2. The output of a start with no batch-driven word is held
       until the first pull-in update whose estimate is within 1/8 sample
       of drift over four symbols, or the fourth. The numeric bound is
       |``SCO_EST`` − truth| ≤ 10 ppm from tracking symbol 60
     - The model (pull-in at worst 6.50 ppm, error after the release at
       worst 10.25 ppm), ``trk_track`` (release once per start, at the
       update the rule names), ``top_sco_jakes_ci`` (bound and first batch
       update), ``acc_sco_start_jakes_*`` (accept, seed on and off)
   * - DC-R17
     - A converged word in Jakes was thrown away by every cold
       re-acquisition (guard change, loss of lock in a fade, two failed warm
       verifies) and replaced by a seed about 65 ppm off
     - serious
     - ``SCO_EST``, ``DETECT.SCO_BATCH`` and the gear survive loss of lock, a
       mode change, a failed warm verify, a sleep and a park (in the slot,
       without the partial batch). Reset, a retune, a restart commit and
       clearing ``CTRL.ENABLE`` clear them. The seed is loaded only when no
       batch-driven word exists, and a kept word resumes in the steady gear
     - ``trk_track`` (loss of lock, cold start, retune, restored contexts),
       ``top_scan_2k``, ``acc_sco_keep_lock_lost_2k`` and
       ``acc_sco_keep_guard_2k`` (accept)
   * - DC-R18
     - The residual window started at a design event (the first batch
       update), so the 95 ppm jump before it was left out, and discarded
       batches would have moved the window later
     - serious
     - The window is counted in symbols after the start of tracking, a
       discarded batch counts as its held word, and a run with no accepted
       update in the window fails
     - Every SCO test prints its window and fails on an empty one or on one
       without a batch update (``dv/top/erd_tb_sco_window.svh``)
   * - DC-R19
     - The first update after a discarded batch carried e(n−1) through KI.
       A change of F or M in mid-batch paired the wrong references. Bursts
       shorter than a batch never finish one
     - minor
     - e(n−1) is taken as zero after every gear change, discarded batch and
       restart. A change of F or M takes effect at the next batch boundary
       with the sums cleared. The reference store is a ring of eight
       symbols, so every symbol has its four-apart fit whatever F and M. A
       burst shorter than F + 4·M + 2 data symbols only keeps its word
     - ``trk_track``. Short bursts are listed in the README known issues
   * - DC-R28
     - Found when the loop was joined with the other changes. A fixed hold
       of the output up to the fourth pull-in update (tracking symbol 36)
       cost every cold start 27 symbols against the earlier design, also
       with a seed that is 2 ppm off in AWGN, and several CI cases of 40
       symbols put out nothing
     - minor
     - The release is taken at the first pull-in update whose estimate is
       within 1/8 sample of drift over four symbols, or at the fourth.
       A seeded start in AWGN or a static channel is output from tracking
       symbol 9
     - ``trk_track`` (release at 9, 27 and 36 as the rule says, once per
       start), ``top_cold_2k`` and ``top_sco_start_static_2k_ci`` (first
       output at tracking symbol 9). In the model the error after the
       release rises from 6.50 to at most 10.25 ppm

Faults found against the specification
--------------------------------------

These faults were found by running the released block against the interface
document and the requirements, each with a case that showed it. Every row
has a test that fails on the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DC-R29
     - A warm sleep written in a guard, before the planned window opens, with
       the input stopping at the write. The sleep waited for a window that
       never opened, the ordinary dropout path flushed the three held
       symbols and ``DROPOUT`` was raised. A restart drain with a stopped
       input flushed the same way
     - serious
     - A dropout verdict ends the sleep's wait, the planned window is
       dropped and the held symbols drain. The restart wait has its own
       dropout watch. Two new properties in the sleep proof
     - ``top_sleep_guard_stop_2k`` and ``top_scan_park_guard_2k`` (accept),
       ``formal`` (``a_sleep_takes_dropout``, ``a_restart_drain_kept``)
   * - DC-R30
     - A cold acquisition whose first period holds noise (a tuner settling,
       or the tail of the noise that caused a loss of lock) took a negative
       coarse maximum at a random place, and the fine argmax over N + 1
       positions ended at the window edge. Integer search, pilot test and
       lock test passed there, and every output symbol was garbage
     - serious
     - A coarse period counts only with |γ| ≥ ¾·ρ·Φ (full band) or
       |γ| > ½·ρ·Φ (low-passed), and a fine result only with
       |γ| > ½·ρ·Φ, otherwise the search starts again. Fine timing covers
       the whole period
     - ``top_lock_lost_noise_2k``, ``top_signal_late_2k``, accept draws
       ``top_lock_lost_noise_short_2k``, ``_long_2k``,
       ``top_signal_late_5_2k``, ``cpc_2k_g4_noise7``, ``cpc_2k_g8_noise3``,
       ``cpc_2k_g8_drop``
   * - DC-R31
     - 8K GI 1/32 cold start at 125 to 180 ppm. The prefix copy lies 1.0 to
       1.6 samples from lag N, the full-band metric is negative everywhere,
       and the output matched no sent symbol at −180 ppm
     - serious
     - A second metric on the third-band low-passed products, used when
       the full-band peak fails its test
     - ``acc_sco_start_8k_g0_m180``, ``_m125``, ``_p170`` (accept),
       ``cpc_8k_g32_m180_l1``, ``cpc_8k_g32_m125_l1``, ``cpc_8k_g32_p170_l1``,
       ``cpc_8k_g4_p200``
   * - DC-R32
     - The input stopping more than 1,023 samples before a sleep drain
       ended. The owed count of the symbol timer saturated, the wake's
       verify looked in the wrong place and both verifications failed
     - serious
     - The coast starts when the drain starts, and the owed count is sized
       from the dropout time, with an assertion that it never saturates
     - ``top_sleep_slow_drain_2k`` and ``acc_sleep_slow_drain_8k`` (accept)
   * - DC-R33
     - A restore while the scanned channel's output was still held by its
       SCO pull-in kept that hold, and with a batch-driven word kept it for
       good
     - serious
     - A context load ends the hold
     - ``top_scan_restore_held_2k`` and ``top_scan_restore_batch_2k``
       (accept), ``plt_seed_stale``
   * - DC-R34
     - Blind detection with ``L_DET`` 1. A shorter guard window inside the
       true guard scores the same, and the walk kept the first of equal
       candidates
     - serious
     - A longer guard of the same size wins while its |γ|/Φ is at least
       3/4 of the kept one's
     - ``top_blind_ldet1_2k``, ``top_blind_ldet2_2k``, ``acc_blind_ldet1``,
       ``acc_blind_ldet2`` (accept), ``cpc_blind_*_l1``, ``_l2``
   * - DC-R35
     - A sleep written during a warm verify left the correlator's
       frequency window open across the sleep, and ``a_window_length``
       fired after the wake
     - serious
     - Every abort of a verify also drops the fractional estimate, and the
       pass count is latched when the estimate starts
     - ``top_sleep_verify_2k`` (accept), ``cpc_abort_2k_g8``, ``cpc_abort_2k_g16``
   * - DC-R36
     - The verify after a restore stepped the CFO word by 0.019 carriers
       the wrong way. The slot's fine position was one sample late and the
       last product of the frequency window paired samples that are not
       copies
     - minor
     - The 8 products at each end of the window are left out
     - ``cpc_shift_2k_g32_p1``, ``_m2``, ``_0``. ``top_scan_restore_mer_2k`` (accept)
       judges the first restored symbols, but its case does not show the
       fault
   * - DC-R37
     - 2K GI 1/4 in AWGN read 22.7 dB against the genie's 24.1 dB, because
       the window advance of Ng/8 puts a ramp of 0.59 rad per pilot-grid
       step on the estimate, which linear interpolation cannot follow
     - serious
     - The ramp of the advance is taken out of the estimate before the
       frequency FIR and given back after it
     - ``top_mer_2k_g4``, ``acc_mer_8k_g4`` (accept), ``che_unit_*``
   * - DC-R38
     - A controller that synchronizes each bit of ``o_pwr_req`` on its own
       saw off on the way from on to retention
     - serious
     - Every request change is one bit (off 00, retention 01, on 11), and a
       move between on and off passes through retention
     - ``top_sleep_sync_2k``, ``sbm_unit``, ``formal`` (``a_req_one_bit``)
   * - DC-R39
     - ``DETECT`` read a random pair after reset. A restart commit while
       tracking released the SCO hold twice (``a_release_once``). A reset
       of one clock fired ``a_sleep_order``, whose ``$past`` reached into
       the reset clock
     - minor
     - Control registers of the acquisition unit are reset. A forget drops
       every SCO batch up to the next start. Every assertion that looks one
       clock back is disabled in the first clock after reset
     - ``top_reset_values_seed*``, ``top_regs``, ``trk_forget``,
       ``top_reset_pulse`` (accept)
   * - DC-R40
     - A 4-sample delay step in the first five data symbols of a warm start
       was not marked. The first fits straddled it and became the step
       test's reference, the CFO loop took the step symbol's CPE of about
       π (0.045 carriers of kick, up to 4 dB lost over 15 symbols), and a
       3-sample step pushed a word still in the pull-in gear to the
       100 ppm clamp
     - serious
     - Where the fits have no reference (from every start and hold end to
       the next accepted fit) and during a hold, a change of the measured
       channel delay beyond the step window and four times its mean change
       marks the step. The fit's done waits up to 21 clocks for the
       verdict on the first four symbols of a start
     - ``top_warm_step_2k``, ``trk_track``, ``top_warm_step_sco_2k`` (accept),
       ``acc_wake_step_2k`` (accept), ``top_warm_step_late_2k`` (accept,
       control)
   * - DC-R41
     - A channel parked while its output was still held for the SCO
       pull-in was output from its first data window after the restore,
       under a word that had not pulled in (first symbol 6.7 dB)
     - serious
     - The slot keeps whether the output was still held, and the restore
       takes that hold back, so the channel's own pull-in releases it
     - ``top_scan_restore_pull_2k``, ``plt_seed_stale``, ``acq_2k_scan_*``,
       ``formal`` (``a_restore_loads_saved``), five accept cases
   * - DC-R42
     - The output release leaves the tracking unit when the releasing SCO
       update starts, and a clear in the six clocks of the loop filter
       dropped that update (found by reading the RTL, no case)
     - serious
     - Only a context load, which loads a word of its own, stops an SCO
       update in flight
     - ``trk_*`` unit tests and the top-level tests run unchanged. No test
       places a clear in those six clocks
   * - DC-R43
     - The mean change of the delay test was learned on every linked data
       symbol, so the noise symbols before a loss of lock and the changes
       of steps themselves raised it, and it survives every start. For 10
       to 20 tracked symbols after such a stretch a 4-sample step at a
       start was not marked (0.04 carriers of CFO kick, up to 4 dB lost
       over 15 symbols, in one draw ``SCO_EST`` 100 ppm off)
     - serious
     - The sequencer sends every failed lock test to the tracking unit. A
       pair teaches the mean change one delay late, only when no lock test
       failed from the delay before its first symbol to the delay after its
       second, and a change beyond four times the mean counts as four times
       the mean
     - ``trk_track``, ``top_step_hold_end_2k``, accept ``top_noise_step_2k``,
       ``top_step_warm_noise_2k``, ``acc_steps_wake_step_2k``,
       ``acc_step_restore_2k``, ``top_noise_step_minus_2k`` and the
       ``acc_delay_*`` probes of a channel that starts to fade
