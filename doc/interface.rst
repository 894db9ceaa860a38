Erding-OFDM interface specification
===================================

``erd_top`` is one antenna branch of the receiver. It takes complex baseband
from the digital front end at about twice the elementary sample rate and
delivers, for every OFDM symbol, a header and the equalized active carriers
with channel state information. This document is what the ports and
registers show. It is written so that the block can be verified from it
alone, and the testbench and reference model follow it.

The block has one clock, ``i_clk`` at 320 MHz, and one synchronous
active-low reset, ``i_rst_n``. The parameter ``NMAX`` selects the full
build (8192, all of 2K, 4K and 8K) or the 2K-maximum build (2048, 2K only).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock, 320 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_axis_tvalid``
     - in
     - 1
     - Input sample valid. There is no ready, so the stream is never stalled
   * - ``i_s_axis_tdata``
     - in
     - 24
     - Input sample, I in bits 11:0 and Q in bits 23:12, two's complement
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes. Every write must have all four set
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error response
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high level
   * - ``o_m_axis_tvalid``
     - out
     - 1
     - Output beat valid
   * - ``i_m_axis_tready``
     - in
     - 1
     - Output beat accepted by the sink
   * - ``o_m_axis_tdata``
     - out
     - 48
     - Output beat, header or carrier
   * - ``o_m_axis_tuser``
     - out
     - 1
     - High on a header beat
   * - ``o_m_axis_tlast``
     - out
     - 1
     - High on the last carrier beat of a symbol
   * - ``o_pwr_req``
     - out
     - 5 x 2
     - Requested power state per SRAM group
   * - ``i_pwr_ack``
     - in
     - 5 x 2
     - Power state reached per SRAM group, asynchronous
   * - ``o_retune_req``
     - out
     - 1
     - Retune request to the tuner
   * - ``i_retune_ack``
     - in
     - 1
     - Retune acknowledge from the tuner, asynchronous

Input stream
------------

Samples arrive at twice the elementary rate of the channel. The elementary
period T is 7/64 µs at 8 MHz, 1/8 µs at 7 MHz and 7/48 µs at 6 MHz. Two
valid samples are at least 8 clocks apart, which is the rate that every mode
sustains. The front end must keep its sample rate within 200 ppm of
``2/(T · W0)``, where W0 is the nominal ratio (output rate over input rate)
programmed for the bandwidth. It is 1.0 when the front end runs at exactly
2/T. A front end that stays at the 8 MHz rate on a 7 MHz channel needs
W0 = 7/8 (``RATIO_7M`` = 0x3800_0000, ``RECIP_7M`` = 0x4924_9249), and on a
6 MHz channel W0 = 3/4 (0x3000_0000 and 0x5555_5555).

A sample is taken when ``i_s_axis_tvalid`` is high, ``CTRL.ENABLE`` is set
and SRAM power is up (``STATUS.PWR_READY``). Samples at any other time,
including in reset, are ignored and have no effect.

Output stream
-------------

Every symbol leaves the block as one header beat followed by K carrier
beats, with K = 1705, 3409 and 6817 in 2K, 4K and 8K. Carriers come in
ascending carrier index, from 0 to K − 1. The usual AXI4-Stream rules hold:
a beat is transferred when ``o_m_axis_tvalid`` and ``i_m_axis_tready`` are
both high, and once ``o_m_axis_tvalid`` is asserted, it and the beat stay
unchanged until the transfer. Symbols never interleave and a symbol is never
cut short, so once a header has been presented its K carriers follow, the
last with ``o_m_axis_tlast``, whatever the sink does. Reset is the only
exception (see `Reset`_).

.. list-table:: Header beat (``o_m_axis_tuser`` = 1, ``o_m_axis_tlast`` = 0)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 19:0
     - ``INDEX``
     - Symbol index, counting transmitter symbols modulo 2^20
   * - 21:20
     - ``MODE``
     - 0 = 2K, 1 = 4K, 2 = 8K
   * - 23:22
     - ``GUARD``
     - 0 = 1/32, 1 = 1/16, 2 = 1/8, 3 = 1/4
   * - 31:24
     - ``EPOCH``
     - Configuration epoch under which the symbol was processed
   * - 32
     - ``GAP``
     - The symbol is the first after a break in the sequence
   * - 33
     - ``DROP``
     - One or more symbols were dropped for lack of output buffer space, or
       by the purge of a sleep behind a stopped sink, since the previous header
   * - 47:34
     - 
     - Zero

.. list-table:: Carrier beat (``o_m_axis_tuser`` = 0)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``I``
     - Equalized carrier, real part, signed
   * - 23:12
     - ``Q``
     - Equalized carrier, imaginary part, signed
   * - 31:24
     - ``CSI``
     - Channel state information, unsigned
   * - 44:32
     - ``CARRIER``
     - Carrier index k, 0 to K − 1
   * - 47:45
     - 
     - Zero

Carrier k lies at FFT bin b = (k − (K − 1)/2) mod N, as in DVB-T, so the
centre carrier (852 in 2K) is at bin 0. An FFT output is the sum
Σ x[n]·e^(−j2πnb/N) over the N 1x samples of the window, whose scale is 8
times the input sample value.

An equalized carrier of value 1.0 is output as 512 (2^9) on I and Q, and
values saturate at ±2047. Data carriers are taken to have unit average
power, and pilots are output at ±boost (±683 for the default boost of 4/3).
The CSI is ``min(255, round(CSI_GAIN · |Ĥ/boost|² / 2^36))``, where
``CSI_GAIN`` is the register field and round(v) = ⌊v + 1/2⌋, so halves round
up. The datapath truncates its 16-bit mantissas, so a value that lies
closer to a half than 2^−12 of itself may round either way. Ĥ is the
receiver's estimate of a pilot's FFT output with its reference sign removed,
so Ĥ/boost is the FFT output of a unit carrier. The receiver's Ĥ is not
visible at the ports, so a testbench can only check the CSI against its own
channel estimate, to within the estimation error.

Symbol index and flags
^^^^^^^^^^^^^^^^^^^^^^

The symbol index counts transmitter symbols. While the branch has symbol
timing, it goes up by one at every boundary, including those whose symbol is
not output, and a warm start or a restore counts every transmitter symbol of
its gap by the symbol timer. Its value modulo 4 is the scattered-pilot phase
of the symbol, so in symbol l the scattered pilots sit on the carriers k with
``k mod SP_SPACING = SP_SHIFT · (l mod 4)``. Two consecutive headers
therefore show indices that increase by exactly one, unless the later header
has ``GAP`` or ``DROP`` set, in which case they increase by at least one.

A cold start does not count the symbols of the break. Its index goes on only
at the boundaries that the new acquisition places, and the pilot-phase test
then adds 0 to 3 to set the phase. The first index after a cold start is
therefore higher than any index output before it (modulo 2^20) and carries
the scattered-pilot phase, but it is not an exact count of transmitter
symbols.

``GAP`` is set on the first symbol output after a cold start, a restart
commit, a loss of lock or any other break of the symbol sequence.
``DROP`` is set on the first symbol output after one or more symbols were
dropped whole by the output buffer.

Output buffer
^^^^^^^^^^^^^

The output buffer holds NMAX words of one beat each (8,192 in the full
build, 2,048 in the 2K-maximum build). A symbol takes K + 1 words, so the
full build holds four 2K symbols, two 4K symbols or one 8K symbol, and the
2K-maximum build one 2K symbol. A symbol is admitted when its first carrier
reaches the buffer and only if the whole symbol fits in the free space at
that moment. Otherwise the symbol is dropped whole, the ``OUT_DROP`` event
is counted and raised, and the next admitted symbol carries ``DROP``. Words
are freed as they are read towards the stream, so up to four beats already
read ahead no longer count. A symbol arrives about once per symbol period,
so a sink sees no drop as long as it keeps up on average and, whenever the
first carrier of a symbol arrives, at most NMAX − (K + 1) words of earlier
symbols are still in the buffer. That is 6,486 words in 2K (about 3.8
symbols), 4,782 in 4K (1.4 symbols) and 1,374 in 8K (a fifth of a symbol)
in the full build, and 342 in the 2K-maximum build.

A symbol is read out only once its last carrier is in the buffer, so a flush
can still take back the symbol being written. A flush also skips every
symbol whose pass 2 started before it. Neither counts as ``OUT_DROP``.
Symbols already complete in the buffer are kept by a flush and leave whole.

In sleep the output group (group 4) is asked to power down only once the
buffer is empty (see `Sleep and wake`_). If its sink takes nothing for 2^17
clocks while the group waits, the buffer is purged once. The purge drops
every symbol whose header has not been presented on the stream, counts each
as one ``OUT_DROP``, as a symbol that found no room, and the next admitted
symbol carries ``DROP``. Nothing of a purged symbol ever leaves the block.
The symbol whose header, or a later beat, has been presented is kept. Its
waiting beat stays on the stream unchanged, and the rest of the symbol
follows whole whenever the sink takes again. For example, a 2K sink that
stops after the 700th carrier of a symbol gets the other 1,005 carriers of
that symbol once it takes again, while a symbol behind it that had already
arrived is dropped. A symbol whose last beat is taken in the purge clock has
left whole and is not counted.

Symbol latency and the first output symbol
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Data are delayed by three symbols inside the block, because the channel
estimate of symbol s uses scattered pilots up to symbol s + 3. The first
symbol is output after the fourth data symbol of tracking has been
captured.

Only data symbols of tracking are output. The windows of acquisition
(integer search, pilot-phase test) and of a warm verify never leave the
block. The first symbol that leaves is set by how tracking started.

.. list-table::
   :header-rows: 1

   * - Start
     - First output symbol
   * - Cold start (enable, restart commit, loss of lock, mode change,
       ``WARM_FAIL``, a scanned channel)
     - The first data symbol of tracking, which is the first symbol whose
       pilots were all taken in tracking
   * - Warm start after sleep, a dropout or drift past the guard
     - The first data window after the verify has passed
   * - Restore of a parked channel
     - The first data window after the restored channel's verify has
       passed, or the first symbol that its SCO pull-in releases if its
       output was still held at the park

That symbol carries ``GAP``, and no earlier symbol of the same start is
output. A cold start while no batch-driven SCO word exists (``DETECT.SCO_BATCH``
= 0, so after reset, a retune, a restart commit or a start that never
reached gear 1) is also held back by the SCO loop (see `SCO batches and
gears`_). The hold ends at the first accepted pull-in update whose batch
estimate, taken before KP and the clamp, lies within ±2^30 / (32·(N + Ng))
in ``SCO_EST`` units (an eighth of a sample of drift over four symbols), or
at the fourth accepted pull-in update if none does. The limit is 14.8 ppm
in 2K GI 1/32, 12.2 ppm in 2K GI 1/4 and 3.05 ppm in 8K GI 1/4. The first
symbol output is the first data symbol resampled under the word of that
update. When no pull-in batch is discarded that is tracking symbol 9, 18,
27 or 36. Only the first release of a start counts, and later pull-in
updates never hold the output again. The seed releases nothing by itself,
but a good seed makes the first batch read small. For example, a start
with the word 2 ppm off (a seed in a static channel) is released at
tracking symbol 9, a start 65 ppm off (a seed in a Jakes channel) at 27 in
2K and at 36 in 8K, and a start with the word at 0 and the true SCO at
200 ppm at 36. The first symbols out can carry a larger error than under
a fixed hold. In the SCO model the word was at most 10.25 ppm off from
the release on (2K Jakes, started 65 ppm off), against 6.50 ppm with the
release at the fourth update. The held symbols are not counted as
dropped. A cold start with a batch-driven word and a warm start hold
nothing for the SCO loop. A warm start, a dropout or a wake that comes
while a cold start's output is still held keeps that hold, because the
word has not pulled in yet, and the output then starts at the SCO release.

A restore follows the hold of the restored channel, never that of the
scanned one. The slot keeps whether the channel's output was still held at
the park, where a release that has come counts as released even if its
first symbol has not been output, because the saved word already carries
the releasing update. A release less than 8 clocks before the save, when
the word may not carry it yet, counts as not taken. A channel that was still held pulls in again from the
restored word, and its first output symbol is the first one released by
that pull-in, as it would have been without the park. For example, a 2K
start at 180 ppm with ``TRK.SEED`` = 0, parked while ``SCO_EST`` still
reads the 100 ppm clamp, outputs nothing after its restore until a later
pull-in update of its own. A channel that was released before the park, or
whose restored word is batch-driven, holds nothing and is output from its
first data window after the verify. A restore whose verify fails falls
back to a cold start, which holds as any cold start does.

The same holds for the drain of a sleep, a park or a restart commit. A
drained symbol is estimated from the pilots already held, and before the
fourth data symbol of tracking no held symbol has pilots of all four
phases. The time interpolation weights the older of the two latest pilots
of a carrier by 0, 1/4, 1/2 or 3/4 only, so where the latest pilot comes
from before the drained symbol, that pilot is used alone. For example, the
last drained symbol s takes the pilot of each carrier from s, s − 1, s − 2
or s − 3 alone. A drain that would start earlier drops the held symbols instead,
so nothing is output from that stretch of tracking, and the next header
carries ``GAP`` as after any break.

Registers
---------

The registers sit on APB4 with 32-bit data and 12-bit byte addresses. An
access normally completes in its first access phase, with ``o_pready`` high.
There are two exceptions. While ``i_rst_n`` is low, ``o_pready`` is low and
no transfer is accepted. A read of the ``MAP`` window whose setup phase meets
a read of the same map bank by the pilot unit waits one clock, because the
unit has priority on the RAM port. An access with error has no effect and returns ``o_pslverr`` high
in its access phase. The error cases are:

* an address outside the map below, or one that is not a multiple of 4;
* a write to a read-only register;
* a write with ``i_pstrb`` other than ``4'hF``;
* a write of a refused value (given per register);
* a write to a shadow register or to the ``MAP`` window while a commit is
  pending (``STATUS.COMMIT_PENDING``);
* a write to the ``MAP`` window while the idle map bank is still held by
  symbols in flight (``STATUS.MAP_BUSY``);
* a write to a ``FIR`` coefficient of a set that either committed bank
  selects.

Reads of the write-only ``COMMIT`` register return zero without error.
Reserved bits read as zero and are ignored on write.

Register kinds
^^^^^^^^^^^^^^

*Immediate* registers act at once. *Shadow* registers are written by
firmware and used by the block only after a commit copies them into a
committed bank (see `Commit`_). A shadow register marked *restart* causes a
restart commit when its committed value changes. One marked *no break*
applies from the next symbol without disturbing the symbol sequence.
Reads of a shadow register return the shadow value.

Register map
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 13 49

   * - Offset
     - Name
     - Kind
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - read-only
     - 0x4552_4401
     - Block identifier
   * - 0x004
     - ``CTRL``
     - immediate
     - 0
     - [0] ``ENABLE``. 1 runs the receiver. 0 stops it, flushes every
       symbol in flight and returns the synchronizer to idle. Symbols
       already complete in the output buffer are not flushed and still
       leave whole (see `Output buffer`_).
       [1] ``SLEEP``. 1 puts the block to sleep, 0 wakes it
       (see `Sleep and wake`_). [2] ``PWR_OFF``. The SRAM groups go off
       in sleep instead of to retention
   * - 0x008
     - ``COMMIT``
     - write-only
     - 
     - [0] ``REQ``. Writing 1 requests a commit
   * - 0x00C
     - ``STATUS``
     - read-only
     - 
     - [0] ``LOCK``, [1] ``TIMING_VALID``, [2] ``COMMIT_PENDING``,
       [3] ``BANK`` (active bank), [4] ``MAP_BANK`` (active map bank),
       [5] ``MAP_BUSY``, [6] ``PWR_READY``, [7] ``ASLEEP``,
       [11:8] ``ACQ_STATE``, [12] ``OUT_HELD`` (the output group is held on
       in sleep, see `Held output group`_),
       [23:16] ``EPOCH``
   * - 0x010
     - ``IRQ_STATUS``
     - write 1 to clear
     - 0
     - One sticky bit per event: [0] ``LOCK_ACQUIRED``, [1] ``LOCK_LOST``,
       [2] ``OUT_DROP``, [3] ``DROPOUT``, [4] ``DRIFT``,
       [5] ``MODE_CHANGE``, [6] ``RESTART``, [7] ``INT_FAIL``, [8] ``SLIP``,
       [9] ``PWR_TIMEOUT``, [10] ``RETUNE_TIMEOUT``, [11] ``WARM_FAIL``,
       [12] ``COMMIT_DONE``
   * - 0x014
     - ``IRQ_MASK``
     - immediate
     - 0
     - Same bit positions. ``o_irq`` is the registered OR of
       ``IRQ_STATUS & IRQ_MASK``
   * - 0x018
     - ``MODE``
     - shadow, restart
     - 0
     - [1:0] ``MODE`` (3 refused), [3:2] ``GUARD``, [5:4] ``BW``
       (0 = 8 MHz, 1 = 7 MHz, 2 = 6 MHz, 3 refused), [6] ``AUTO``. With
       ``AUTO`` set, mode and guard are detected blind and ``MODE`` and
       ``GUARD`` are not used (see `Blind detection`_). The 2K-maximum
       build runs ``MODE`` 1 and 2 as 2K, and ``DETECT`` and the headers
       then show 2K
   * - 0x01C
     - ``PILOT``
     - shadow, restart
     - 0x0000_030C
     - [4:0] ``SP_SPACING``, [12:8] ``SP_SHIFT``. Refused unless
       ``SP_SHIFT`` is 1 to 4 and ``SP_SPACING`` = 4 · ``SP_SHIFT``
   * - 0x020
     - ``BOOST``
     - shadow, restart
     - 0x0000_5555
     - [15:0] pilot boost, unsigned Q2.14 (0x5555 is 4/3). 0 refused
   * - 0x024
     - ``PRBS``
     - shadow, restart
     - 0x07FF_0005
     - [10:0] ``POLY``, [26:16] ``SEED``. ``SEED`` = 0 refused
   * - 0x028
     - ``CP_COUNT``
     - shadow, restart
     - 0
     - Continual pilots per mode list: [6:0] ``N2K`` (at most 64),
       [15:8] ``N4K`` (at most 128), [24:16] ``N8K`` (at most 256).
       Larger values refused
   * - 0x02C
     - ``CPC``
     - shadow
     - 0x0000_4E64
     - [3:0] ``L_FINE``, symbols of fine timing and CFO averaging
       (0 refused), [11:4] ``RHO``, unsigned Q0.8, [15:12] ``L_DET``
       (0 refused)
   * - 0x030
     - ``ACQ``
     - shadow
     - 0x0000_4804
     - [3:0] ``N_LOSS`` (0 refused), [11:4] ``LOCK_FRAC``, unsigned Q0.8,
       [15:12] ``MON_PERIODS``, monitor rounds another mode must win before
       a mode change is taken (0 refused)
   * - 0x034
     - ``DC``
     - shadow
     - 0x0000_000F
     - [3:0] ``DC_SHIFT``. The DC-removal pole is 2^−DC_SHIFT at the
       input rate, and 0 turns DC removal off. A faster pole than the
       default follows the carriers next to DC from symbol to symbol,
       which the channel estimate cannot follow
   * - 0x038
     - ``CSI``
     - shadow, no break
     - 0x0000_0040
     - [7:0] ``CSI_GAIN``
   * - 0x03C
     - ``CHE``
     - shadow, no break
     - 0
     - [1:0] ``FIR_SET``, the frequency-interpolator coefficient set
   * - 0x040
     - ``TRK``
     - shadow, restart
     - 0x0110_1E01
     - [6:0] ``F``, [13:8] ``M``. Refused unless 1 ≤ F ≤ 64, 2 ≤ M ≤ 32
       and (F ≤ 4 or M = 2). [23:16] ``GEAR``, locked data symbols before
       the CFO loop shifts to gear 1, where 0 keeps gear 0. [24] ``SEED``, 1
       seeds the SCO loop word at a cold start and 0 leaves it at zero
   * - 0x050, 0x054, 0x058
     - ``RATIO_8M``, ``RATIO_7M``, ``RATIO_6M``
     - shadow, restart
     - 0x4000_0000
     - Nominal interpolator ratio W0 (output rate over input rate) per
       bandwidth, unsigned Q2.30. 0 refused
   * - 0x060, 0x064, 0x068
     - ``RECIP_8M``, ``RECIP_7M``, ``RECIP_6M``
     - shadow, restart
     - 0x4000_0000
     - 1/W0 per bandwidth, unsigned Q2.30. 0 refused
   * - 0x080 + 16·mode + 8·loop + 4·gear
     - ``GAIN``
     - shadow, no break
     - CFO 2K 0x0800_1000, 4K 0x1000_2000, 8K 0x2000_4000. SCO every
       mode, gear 0 0x0000_C000, gear 1 0x0000_8000
     - [15:0] ``KP``, [31:16] ``KI``, unsigned Q0.16. Mode 0 to 2, loop 0
       (CFO) or 1 (SCO), gear 0 or 1. SCO gear 0 is the pull-in gear
   * - 0x0B0 + 4·mode
     - ``SCO_GAIN_STEADY``
     - shadow, no break
     - 0x0000_4000
     - [15:0] ``KP``, [31:16] ``KI`` of the steady SCO gear, unsigned
       Q0.16, mode 0 to 2
   * - 0x0C0 + 4·i
     - ``COUNT``
     - read-only, write clears
     - 0
     - [15:0] saturating count of event i, in the bit order of
       ``IRQ_STATUS``, i = 0 to 11. A write of any value clears the counter
       and is not an error
   * - 0x0F0
     - ``CFO_EST``
     - read-only
     - 0
     - Total frequency word of the derotator, acquisition plus tracking
       loop, signed
   * - 0x0F4
     - ``TIMING_EST``
     - read-only
     - 0
     - [13:0] fine timing estimate, see `Timing estimate`_
   * - 0x0F8
     - ``INT_EST``
     - read-only
     - 0
     - [6:0] integer CFO estimate in carriers, signed
   * - 0x100
     - ``SCO_EST``
     - read-only
     - 0
     - Sampling-clock loop word, signed Q2.30, added to the nominal ratio
       W0 of the interpolator
   * - 0x104
     - ``DELAY_EST``
     - read-only
     - 0
     - [15:0] smoothed channel delay from the end of the guard interval,
       signed, in units of 1/256 of a 1x sample
   * - 0x108
     - ``DETECT``
     - read-only
     - 0
     - [1:0] mode in use, [3:2] guard in use, [4] ``GEAR`` (CFO loop),
       [5] ``DETECTED`` (mode and guard come from blind detection),
       [6] ``SCO_BATCH`` (``SCO_EST`` is batch-driven), [7] ``SCO_STEADY``
       (SCO loop in its steady gear)
   * - 0x10C
     - ``SCO_BATCH``
     - read-only, write clears
     - 0
     - [15:0] saturating count of discarded SCO batches (rejected,
       holding a delay step or missing a pair), [31:16] saturating count
       of accepted gear-1 and steady SCO updates. A write of any value
       clears both, and an event in the clock of the write counts as the
       first
   * - 0x110
     - ``SCAN``
     - write pulses, read status
     - 0
     - Write: [0] ``PARK``, [1] ``RESTORE``, [4] ``SLOT``. Read: [0]
       ``BUSY``, [2:1] valid bit per slot, [4] slot of the last park. See
       `Background scan`_ for the refused writes
   * - 0x400 + 4·(32·set + 8·phase + tap)
     - ``FIR``
     - direct
     - see below
     - [15:0] frequency-interpolator coefficient, signed Q1.14. Set 0 to 3,
       phase 0 to 3, tap 0 to 7
   * - 0x800 + 4·i
     - ``MAP``
     - direct, idle map bank
     - not reset
     - [12:0] continual-pilot carrier index, entry i = 0 to 511

Number formats
^^^^^^^^^^^^^^

A frequency word is the phase step per 1x sample of the derotator, with
2^32 for a full turn, so a received carrier offset of ε carriers is removed
by ``round(ε / N · 2^32)``. A loop gain of 1/16 is 0x1000 in Q0.16.

Timing estimate
^^^^^^^^^^^^^^^

``TIMING_EST`` is the position of the first guard sample of a symbol within
the symbol period N + Ng, in the synchronizer's count of 1x samples. The
count starts at 0 with the first resampler output of a cold start and starts
again with every cold restart. Every cold start clears the resampler as at
power-up, and the relaunch after blind detection keeps the count. Number the front-end samples accepted after a
cold start from 0. At a ratio of 1, 1x sample j is centred on front-end
sample 2j − 22, so a guard interval that starts at front-end sample 2B reads
(B + 11) mod (N + Ng). For example, 4K at guard 1/8 with the first guard at
front-end sample 40 reads 31.

The correlator reports a timing only when the cyclic prefix is clearly
present. The coarse peak of a symbol period must reach |γ| ≥ ¾·ρ·Φ on the
full band, or |γ| > ½·ρ·Φ after the third-band low-pass (ρ = ``CPC.RHO``/256),
otherwise the next period is searched. The fine peak, taken over every
position of the period and ``L_FINE`` periods, must keep |γ| > ½·ρ·Φ,
otherwise the coarse search starts again. While the search repeats,
``STATUS.ACQ_STATE`` stays at 1 or 2, ``TIMING_VALID`` stays 0 and no event
is raised.

Carrier map and pilots
^^^^^^^^^^^^^^^^^^^^^^

Each map bank holds the continual-pilot carrier indices of all three modes
in ascending order: the 2K list from entry 0, the 4K list from entry 64 and
the 8K list from entry 192. ``CP_COUNT`` gives the length of each list.
Firmware writes the idle map bank through the ``MAP`` window, and the next
commit makes it active (see `Commit`_). A read of the ``MAP`` window returns
the entry of the bank that is idle in its access phase (see `Requests that
meet`_ for a commit during the read).

The reference sequence comes from an 11-bit register s[10:0] that is loaded
with ``SEED`` at carrier 0 of every symbol. For each carrier k from 0 to
K − 1 the reference bit is w_k = s[0], after which f = XOR(s & ``POLY``)
and s = {f, s[10:1]}. Bit i of ``POLY`` stands for the term x^i, with x^11
implied, so the default 0x005 is X^11 + X^2 + 1 and the default seed is all
ones. A pilot on carrier k is transmitted as the real value
boost · 2 · (1/2 − w_k).

Lock
^^^^

Each data symbol gives a lock metric from its continual pilots. Their
products Y(l, k)·Y*(l−1, k) are summed per sub-band, with 2, 4 and 8
sub-bands in 2K, 4K and 8K (carrier k is in sub-band ⌊SUB·k/K⌋), and the
metric is the sum of the sub-band magnitudes. A symbol passes when the metric
is at least ``LOCK_FRAC``/256 of the continual-pilot energy
½·Σ(|Y(l, k)|² + |Y(l−1, k)|²). The first pass after acquisition sets
``STATUS.LOCK`` and raises ``LOCK_ACQUIRED``. ``N_LOSS`` consecutive failures
while tracking, whether ``LOCK`` was yet set or not, clear it, raise
``LOCK_LOST``, flush the symbols in flight and restart cold acquisition with
the mode kept. With ``AUTO`` every failed lock test also flushes the symbols
in flight, because their channel estimates would use pilots of a changed
transmitter, so the next output symbol carries ``GAP``.

With noise alone in both symbols, the default ``LOCK_FRAC`` of 0x80 (one half)
must let at most one symbol pair in 1,000 pass the lock test, in every mode.

Frequency interpolator
^^^^^^^^^^^^^^^^^^^^^^

Over four symbols the scattered pilots of a pattern fill every carrier that
is a multiple of S = ``SP_SHIFT``, so these carriers form the pilot grid.
The channel estimate at carrier S·j + phase (phase 0 to S − 1) is formed
from the grid positions S·(j − 3 + tap), tap 0 to 7, with coefficient
(set, phase, tap). For example, with 8/2 carrier 11 is phase 1 of j = 5 and
uses the grid carriers 4, 6, 8 to 18. At the band edges a position outside
0 to K − 1 takes the value of the nearest position inside. Phases from S on
are not used.

Sets 1 to 3 reset to zero. Set 0 resets to linear interpolation between the
two nearest grid carriers for the shift of each symbol. Every word of set 0
that firmware has not written since reset reads as the value below for the
shift of the latest estimate (3 after reset), and the word stops following
the shift once it is written. Words not listed are zero.

.. list-table::
   :header-rows: 1

   * - ``SP_SHIFT``
     - Phase 0
     - Phase 1
     - Phase 2
     - Phase 3
   * - 1
     - tap 3 = 0x4000
     -
     -
     -
   * - 2
     - tap 3 = 0x4000
     - taps 3, 4 = 0x2000
     -
     -
   * - 3
     - tap 3 = 0x4000
     - tap 3 = 0x2AAB, tap 4 = 0x1555
     - tap 3 = 0x1555, tap 4 = 0x2AAB
     -
   * - 4
     - tap 3 = 0x4000
     - tap 3 = 0x3000, tap 4 = 0x1000
     - taps 3, 4 = 0x2000
     - tap 3 = 0x1000, tap 4 = 0x3000

Tracking
--------

Once acquisition ends, two loops follow the transmitter. Both use the loop
filter Δu(n) = KP·e(n) + KI·e(n−1), in which only u accumulates, so a gain
commit or a gear shift never steps the derotator phase, its frequency word
or the interpolator ratio. Gains come from the ``GAIN`` registers of the
bank named in each symbol's tag, per mode, loop and gear.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Loop
     - Error
     - Output and bound
   * - CFO, every data symbol
     - Gear 0: common phase error against the previous symbol. Gear 1: the
       least-squares intercept of the pilot phase against the symbol four
       earlier, wrapped into ±π and divided by four
     - Added to the derotator frequency word, saturated at ±2^31/N
       (half a carrier)
   * - SCO, once per batch
     - The phase slope of the four-apart pilot products summed per pilot
       position over the batch, as a drift over four symbols divided by
       4·(N + Ng). Batches of 8 data symbols in the pull-in gear and of
       F + 4·M data symbols after it (see `SCO batches and gears`_)
     - ``SCO_EST``, added to W0 with the opposite sign of the measured
       drift, saturated at ±300 ppm (±322,123)

The CFO loop starts in gear 0. It shifts to gear 1 after ``TRK.GEAR``
consecutive locked data symbols, and returns to gear 0 when lock is lost and
at every break of the symbol sequence (restart, sleep, dropout, drift past
the guard, mode change). The SCO loop has three gears of its own, counted
in accepted batches, and ``TRK.GEAR`` does not move it. A cold start clears
the CFO word. It clears the SCO word only when no batch-driven SCO word
exists, because the SCO is set by the two crystals and survives every
event but a retune. A warm start keeps both, so the block wakes with the
frequency and ratio it slept with.

A cold start then seeds the SCO loop word before tracking starts, in two
steps. The two windows of the integer search are one symbol apart, so at
the chosen offset their continual-pilot products Y(l, k)·Y*(l−1, k) turn
across the band by 2π·k·δ/N, where δ is the timing drift between the windows
in 1x samples. We take the phase step from the first to the last sub-band
that holds continual pilots, summed over neighbouring sub-bands so that
steps beyond half a turn still unwrap. That step divided by the distance
between the mean carriers of the continual pilots in those two sub-bands
gives δ, and the seed is the ratio correction δ/(N + Ng) in Q2.30, with the
sign that ``SCO_EST`` takes for that drift.
It is loaded into ``SCO_EST`` as soon as the search passes its reliability
test. The integer windows still carry the full offset, whose
inter-carrier interference at the band edges (0.17 carriers at 200 ppm in
2K) limits this seed to about 15 ppm in 2K at 25 dB. The two windows of
the pilot-phase test are captured at the seeded ratio, and the slope of
their continual-pilot products (the mean step between neighbouring
sub-bands, times the number of links) refines the seed with the same
conversion. The refined word is loaded before the first data window of
tracking.

The seed is made only when ``TRK.SEED`` is 1 in the bank of the second
integer-search window, and the refinement only when it is 1 in the bank of
the pilot-phase windows. A seed never outlives its launch. It is loaded
only while ``DETECT.SCO_BATCH`` is 0, so only at a cold start after reset,
a retune or a restart commit, or after a start that never reached gear 1.
A batch-driven word is never replaced by a seed. The seed only sets where
the pull-in gear starts, and nothing relies on its stated accuracy, which
holds in a static channel only. With ``TRK.SEED`` = 0 the loop word stays
at zero after such a cold start and the pull-in gear starts from there.
Either way the output is held back until a pull-in update releases it (see
`Symbol latency and the first output symbol`_). The pilot-phase
windows still pass through the CPE path, and only their slope is ignored.
Because ``TRK`` is a restart register, a change of ``SEED`` causes a
restart commit, and the new value applies to the cold start that follows. Firmware can clear the field to make
the window drift on purpose (the slip tests at 200 ppm run this way), but
normal operation keeps the reset value.

.. list-table::
   :header-rows: 1

   * - Case (``make`` target)
     - Seed against the true ratio
     - Refined word against the true ratio
   * - 2K GI 1/32, 25 dB AWGN, +200 ppm (``top_sco_start_2k_p200``)
     - 7.3 ppm off
     - 1.6 ppm off
   * - 2K GI 1/32, 25 dB AWGN, −200 ppm (``top_sco_start_2k_m200``)
     - 16.0 ppm off
     - 0.7 ppm off

A seed needs continual pilots in at least two sub-bands. The seed and the
refinement are each held to ±300 ppm, and a warm start or a restore makes
neither, because the loop words are kept or restored. In a
frequency-selective channel the sub-band phases are weighted by the
channel power, which moves the seed (19 ppm in ``plt_modes`` with a random
four-tap channel) but hardly the refinement, whose step is small (0.8 ppm
in the same case).

SCO batches and gears
^^^^^^^^^^^^^^^^^^^^^

The SCO loop takes one error per batch of data symbols. Inside a batch the
loop word does not change, so every pilot of the batch was resampled at the
same ratio and the loop's own drift needs no removal. For every data symbol
s of the batch whose partner s − 4 is also in the batch, and for every
scattered pilot k of s, the product Y(s, k)·Y*(s − 4, k), with the ramp of
the net tagged window shift between the two windows removed as for the fit,
is added to the sum S(i) of its pilot position i. The positions are the
carriers that hold a scattered pilot in any symbol of the four-symbol
cycle, in ascending order (every third carrier in the standard pattern, 569
in 2K, 1,137 in 4K and 2,273 in 8K), and x(i) is the carrier of position i
counted from the centre of the band. A common phase of a product drops out
of the slope and is not removed.

At the end of the batch the slope is found in three passes over the sums.

#. A coarse slope b0 = arg(Σ S(i)·S*(i − G)) / (x(i) − x(i − G)), with G = 16
   positions in 2K, 32 in 4K and 64 in 8K (48, 96 and 192 carriers in the
   standard pattern).
#. An intercept a0 = arg(Σ S(i)·exp(−j·b0·(x(i) − x̄))), with x̄ the mean
   carrier of the positions.
#. The residuals r(i) = arg(S(i)) − a0 − b0·(x(i) − x̄), each wrapped into
   (−π, π], refine the slope to b = b0 + Σ (x(i) − x̄)·r(i) / Σ (x(i) − x̄)².

The batch error is the drift −b·N/(2π) over four symbols divided by
4·(N + Ng), in ``SCO_EST`` units and with its sign, against the word under
which the batch was taken. The lag G keeps the band-edge unwrap within half
a turn. A lag of one position, or 16 in 8K, leaves the coarse line so rough
that a short batch loses turns at the band edges, and 128 in 8K wraps at a
300 ppm residual. The coarse slope reads a residual of up to 2,080 ppm in
2K GI 1/4 and 520 ppm in 8K GI 1/4, above the 500 ppm that a 200 ppm front
end and a word at its limit can leave. The sums are not weighted, because
weighting by |S(i)| was worse in fading.

.. list-table::
   :header-rows: 1
   :widths: 16 22 20 42

   * - Gear
     - Batch
     - Reset gains (KP, KI)
     - Leaves the gear
   * - 0, pull-in
     - 8 data symbols
     - 0.75, 0 (``GAIN``, SCO gear 0)
     - After 6 accepted batches. Every update KP·e is clamped to ±100 ppm
       (±107,374) before it is added
   * - 1
     - F + 4·M data symbols
     - 0.5, 0 (``GAIN``, SCO gear 1)
     - After 2 accepted batches. The first accepted update sets
       ``DETECT.SCO_BATCH``
   * - Steady
     - F + 4·M data symbols
     - 0.25, 0 (``SCO_GAIN_STEADY``)
     - Stays. ``DETECT.SCO_STEADY`` is set

The update is Δu = KP·e(n) + KI·e(n − 1) with the gains of the gear and
mode, and e(n − 1) is cleared at every gear change, after every discarded
batch and at every restart of the batches. The gains are the same in every
mode. The batch counts, the pull-in batch length and the clamp are fixed.

An update from a batch whose last data symbol is s takes effect on the ratio
of data symbol s + 2, and the next batch begins with that symbol, the first
one resampled under the new word. Symbol s + 1 belongs to no batch, so a
batch period is its length plus 2. The first batch of a start begins with
the first data symbol of tracking. A change of F or M takes effect at the
next batch boundary, and that batch starts with cleared sums. A mode,
pattern or map change and every break of the symbol sequence clear the sums
and start a new batch at the next data symbol.

The fits of the four-apart pairs still run on every data symbol, for the
delay-step mark below and for the rejection of full batches. Each fit of a
gear-1 or steady batch (its F + 4·M − 4 pairs) is binned, as its drift over
four symbols divided by 4·(N + Ng) in ppm, into 64 bins of 8 ppm from −256
to +256 ppm, values outside going to the end bins. The batch median m is the
centre of the bin in which the cumulative count first reaches half the
number of fits, rounded up. A batch whose error e lies more than 32 ppm from
m is rejected. Pull-in batches have too few fits for a median and are
bounded by the clamp instead. A rejected batch and a batch that holds a
symbol marked as a delay step, or one of the three after it, is discarded.
It gives no update and is counted in ``SCO_BATCH``, its sums are cleared,
and the next batch begins with the next data symbol. A batch in which a
symbol from batch symbol 4 on has no fit (a pilot of the pair missing) is
discarded and counted the same way.

The word is batch-driven once ``DETECT.SCO_BATCH`` is set. That bit and
``SCO_EST`` survive loss of lock, a mode change, a failed warm verify, a
sleep and a park (the word, the bit and the gear are kept in the context
slot, the sums of a partial batch are dropped). After any of these the SCO
loop starts a new batch in the steady gear, with no pull-in. Reset, a retune
and a restart commit clear the bit and the gear, so the next cold start
pulls in again from the seed or from zero. Clearing ``CTRL.ENABLE`` clears
them as well, because firmware may retune a disabled branch. From a restart
commit, a retune or a clear of ``CTRL.ENABLE`` up to the next cold start or
restore, no SCO batch updates the loop or is counted in ``SCO_BATCH``, and
the output is not released again. A batch in flight at that moment is
dropped.

The SCO is judged over a window that starts 60 + 2·(F + 4·M + 2) data
symbols after the start of tracking and lasts 10·(F + 4·M + 2) data
symbols, ten full batch periods, in every mode. ``SCO_EST`` is read once per
data symbol. A discarded batch in the window counts as the word it left in
place, and a run with no accepted update in the window fails. After a cold
start from anywhere within ±300 ppm of the truth, |``SCO_EST`` − truth| must
stay within 10 ppm from data symbol 60 of tracking on.

.. list-table::
   :header-rows: 1

   * - F/M
     - Window (data symbols of tracking)
     - First gear-1 batch
   * - 63/2 (fading)
     - 206 to 935
     - Symbols 54 to 124, its update from symbol 126
   * - 1/30 (AWGN, the reset ``TRK``)
     - 306 to 1,535
     - Symbols 54 to 174, its update from symbol 176

A step of the channel delay must not reach either loop. The four-symbol
fit reads a delay step exactly as it reads sampling drift, and a 48-sample
step in 2K GI 1/32 would look like 5,700 ppm. A fit whose drift is larger
than 4·(N + Ng)·800·10⁻⁶ samples in magnitude therefore marks a delay step.
The front end stays within 200 ppm and the loop word within 300 ppm, so a
sampling offset never leaves more than 500 ppm of drift. The limit is 6.76
samples in 2K GI 1/32 and 32.77 samples in 8K GI 1/4. The CFO loop is not
updated on the marked data symbol or on the three after it, because their
pairs straddle the same step, no fit of these four symbols becomes the
reference of the tests below, and an SCO batch that holds any of them is
discarded. Slips are known shifts whose ramp is removed before the fit, so
they never mark a step.

Smaller steps are judged against the step window W = 4·(N + Ng)·250·10⁻⁶
samples, which is 2.11 samples in 2K GI 1/32, 2.56 samples in 2K GI 1/4 and
10.24 samples in 8K GI 1/4. A fit that differs by more than W from the last
accepted fit (one neither marked nor held) marks a step. This test has no
reference from a start up to the first accepted fit, and none from the end
of a hold up to the next one, because the first fit after a hold is
accepted without it. A start is every start of tracking (cold, warm after a
dropout, a wake or drift past the guard, and a restore), every flush of
the symbols in flight and every load of the SCO seed. Over these stretches, and during every hold, the channel
delay that the channel estimator measures for each data symbol is tested
instead. With the tagged window shift of the symbol added back, a delay that
differs from that of the previous data symbol by more than W, and by more
than four times the mean absolute change from symbol to symbol, marks a
step, and a step found during a hold starts the hold again. The mean change
is kept as eight times its value, S ← S + min(|change|, S/2) − S/8 in 1/256
sample, on every data symbol that follows the previous one when the lock
tests of both symbols passed, through every start. S takes each change at
the next data symbol's delay, once both lock verdicts are known. A change beyond four
times the mean therefore counts as four times the mean, and neither the
symbols of noise before a loss of lock nor a step itself raises S by more
than 3/8 of its value per symbol.
Reset sets S to 8,192 (a mean change of 4 samples), which falls below the
step window of a clean channel after about 15 tracked symbols. The first data symbol
after a start has no previous delay and is not tested, and neither is a
symbol whose index does not follow the previous one. Outside these
stretches the fits alone decide. For example, a 4-sample step at the third
data symbol of a warm start holds that symbol and the three after it, and
the fit of the next symbol, whose pair lies wholly after the step, becomes
the reference.

A step smaller than W still enters the batch that holds it as drift,
unless the batch fails its rejection test, and so does the remainder of a
step close to a multiple of N/D for the pair spacing D (12 or 16), because
such a step turns every pilot pair by whole turns. In a fading channel the
measured delay also moves between neighbouring symbols with no step at all,
by 3.2 samples RMS and up to 10.5 samples in the 2K GI 1/4 Jakes case of
``top_sco_jakes_ci``. The mean change then raises the delay test's limit to
about 10 samples, so a smaller step in such a channel is left to the fits.
In the first tracked symbols after reset the limit starts at 16 samples and
falls to W in a clean channel after about 15 symbols.

The window follows the channel. The channel estimator measures the delay of
every data symbol from the phase slope of its scattered pilots, and the
tracking unit smooths it with a factor of 1/8 per symbol (``DELAY_EST``).
The delay counts from the end of the guard interval as the current symbol
timing places it, not from the window start, which lies Ng/8 samples
earlier. A single path at the acquired timing reads 0 in every mode and
guard, and a path 10.5 samples later reads 2688. The field covers ±128
samples. When the smoothed delay has moved by one 1x sample or more from
its value at the start of tracking, the synchronizer slips (drops) or
stuffs (repeats) up to 4 samples at the next symbol boundary, counts
``SLIP``, and the next symbol's window starts that much later or earlier. A
window shift changes no output and raises no flag. When the delay moves by
more than half the guard interval, ``DRIFT`` is raised, the symbols in
flight are flushed and timing is found again by a warm verify (see
`Recovery`_).

The delay is measured on every scattered pilot of the symbol with
``SP_SHIFT`` 2, 3 and 4, and on every third one with ``SP_SHIFT`` 1, so the
pilots used lie D carriers apart. A path is measured correctly only while
its phase step between neighbouring pilots stays within half a turn, which
holds for delays within ±N/(2·D) samples of the end of the guard interval.
A path beyond that range wraps by N/D samples to the other end (a path 90
samples late in 2K with D = 12 reads about −80.7 samples).

.. list-table::
   :header-rows: 1

   * - ``SP_SHIFT``
     - D (carriers)
     - 2K (samples)
     - 4K (samples)
     - 8K (samples)
   * - 1, 3
     - 12
     - ±85.3
     - ±170.7
     - ±341.3
   * - 2
     - 8
     - ±128
     - ±256
     - ±512
   * - 4
     - 16
     - ±64
     - ±128
     - ±256

The field itself saturates at ±128 samples, and a delay between that and
the edge of the range reads as the saturated value.

Blind detection
---------------

With ``MODE.AUTO`` set, every cold acquisition starts by detecting the
mode and guard. The correlator runs every (N, guard) pair of the build at
once for ``L_DET`` symbol periods of the longest mode. Among the pairs whose
peak position stays stable, the pair with the largest normalized metric
peak wins. A window shorter than the transmitted guard and inside it
correlates as well as the guard itself, so of two guards of the same mode
the longer one also wins while its peak |γ| over Φ is at least 3/4 of the
other's. This holds for every ``L_DET`` from 1 to 15. The full
build detects all twelve pairs, the 2K-maximum build the four 2K pairs.
``DETECT`` shows the pair in use, and headers carry it.

While tracking, the correlator keeps running as a monitor. When another pair
wins ``ACQ.MON_PERIODS`` consecutive detection rounds, ``MODE_CHANGE`` is
raised, the symbols in flight are flushed and cold acquisition runs again.
The next header carries ``GAP`` and the new mode. With ``AUTO`` clear the
monitor is off and mode and guard come from ``MODE``.

No bound is given for the time the monitor takes. A round in which no pair
qualifies names none, and a round that names the pair in use starts the
count again, so a transmitter change often fails ``N_LOSS`` lock tests before
the monitor has seen enough rounds. The branch then raises ``LOCK_LOST`` and
detects again. To count the change all the same, the branch keeps the pair it tracked last.
When a cold acquisition with ``AUTO`` starts tracking in another pair,
``MODE_CHANGE`` is raised as tracking starts. So every change of mode or guard
raises ``MODE_CHANGE`` exactly once, from the monitor or from the
re-acquisition, whichever comes first. A monitor verdict and a loss of lock
in the same clock count as one ``MODE_CHANGE`` and no ``LOCK_LOST``.

The kept pair is dropped by a monitor verdict, because that change has been
counted, and by a restart commit, by clearing ``ENABLE``, by a park and by a
restore, because the next acquisition then follows firmware. Sleep, a
dropout, drift, failed warm starts and an FFT overrun keep it. For example,
a 2K transmitter moving from GI 1/32 to GI 1/8 fails ``N_LOSS`` lock tests
(``LOCK_LOST``), and ``MODE_CHANGE`` follows when the cold acquisition tracks
at GI 1/8. Had the detection found GI 1/32 again, nothing more would be
raised.

Sleep and wake
--------------

Time slicing is driven by ``CTRL.SLEEP``. Setting it while the block tracks
stops window capture at the next boundary. We count from the boundary clock,
the clock in which a ``COMMIT`` write is still taken at that boundary. A
``SLEEP`` write whose access phase is at least two clocks before the
boundary clock stops capture there. A later one, up to the opening of the
window planned at that boundary, waits until the window has opened, so the
symbol that starts at the boundary is still captured and drained. If the
input stops before that window opens, the wait ends at the dropout verdict
(no input sample for 1024 clocks), the planned window is not captured, the
held symbols are drained and ``DROPOUT`` is not raised. A sleep, park,
restore, restart commit or dropout that ends a warm verify also drops the
fractional CFO estimate that the verify started.
The three held symbols are then drained through pass 2 with the pilots
already held, and each drained symbol starts only when the output buffer has
room for all of it, so a slow sink loses nothing. A sink that takes nothing for 2^17 clocks lets the waiting
symbol go, and the output buffer drops it with ``DROP`` on the next header.
After the drain the SRAM groups go to retention, or off with
``CTRL.PWR_OFF``, one at a time in the order 0 to 4. Group 4 holds the
output buffer, and the last drained symbol can only be read once its pass
has ended. Group 4 is therefore asked to sleep only after the last beat of
the last symbol in the buffer has been taken. For example, an 8K symbol of
6,818 beats behind a sink taking one beat per 8 clocks keeps group 4 on for
about 54,500 clocks after the drain. ``STATUS.ASLEEP`` is set when all five
have acknowledged, or when groups 0 to 3 have and group 4 is held (see
`Held output group`_). Input is ignored while asleep, and the
loop words, the timing and the symbol timer stay in flops.

Clearing ``SLEEP`` powers the groups up in the order 0 to 4 and starts a
warm start. The synchronizer predicts the symbol boundary from the clocks
per symbol that it measured while tracking, verifies that the correlation
peak lies within ±Ng/2 of the prediction, estimates the fractional CFO again
in the same symbol and checks the pilot phase. The first data window of the
new burst starts at most 4 symbol periods after input resumes, and its
header carries ``GAP``. Its index counts every transmitter symbol of the
gap, by the symbol timer. If the input has not returned by the end of the
wake, the verify waits for it. No ``DROPOUT`` is raised and no verification
fails before the input returns. Two failed verifications raise ``WARM_FAIL``
and start cold acquisition. Setting ``SLEEP`` while the block is not tracking
puts it to sleep at once, and the wake is then a cold start.

A warm sleep needs two symbol boundaries after the write before the drain
can start, and the boundaries come from input samples. When a time-sliced
burst ends, the front end may stop the input in the same clock as the
write, or at any time before the second boundary. Once no input sample has
come for the dropout time of the ``DROPOUT`` event, counted from the last
sample, we give up the wait. Only the window still being captured is
abandoned, in the window unit and at the FFT input. A window that was
captured whole is kept, even if its transform is still running. Once the
FFT holds no window, the held symbols are drained as after the second
boundary, because a drain uses only the pilots already held and needs no
input. The SRAM groups then go down as after any drain. No ``DROPOUT`` is
raised, because firmware asked for the sleep. The symbol timer coasts from
the last sample through the gap, so the wake is still a warm start and the
first data window after it carries ``GAP``.

For example, the input of ``top_sleep_burst_end_2k`` stops halfway through
sent symbol 30, while its window is being captured. That window is
abandoned, symbols 27 to 29 are drained, and every symbol of the burst up to
29 leaves the block. The block is asleep after the dropout time, three
drain passes with their read-out and the power handshake.

A power acknowledge that takes longer than 4096 clocks raises
``PWR_TIMEOUT`` once and the block keeps waiting, asleep or waking.

Held output group
^^^^^^^^^^^^^^^^^

If the sink takes nothing for 2^17 clocks while group 4 waits for the
buffer to empty, the buffer is purged (see `Output buffer`_). An empty
buffer then lets group 4 go down at once. Otherwise the symbol on the stream
is kept, and the sleep completes without group 4. ``STATUS.ASLEEP`` is set
once groups 0 to 3 have acknowledged, group 4 stays on, and
``STATUS.OUT_HELD`` reads 1. Group 4 goes to retention, or off, once the last
beat of the held symbol has been taken, and ``OUT_HELD`` then clears.
Note that a sink that never takes again keeps group 4 on for good. We accept
that cost, because the stream rules let nothing else end a presented symbol.
There is one purge per sleep. The other cases are these.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Sink takes again
     - The held symbol leaves whole and nothing after it. Group 4 then goes
       to its sleep state, ``OUT_HELD`` clears and ``ASLEEP`` stays set
   * - Sink takes some beats and stops again
     - No second purge. Group 4 stays held until the symbol has left
   * - ``CTRL.SLEEP`` cleared while held
     - ``OUT_HELD`` clears and the wake goes on as after any sleep. Group 4
       is on already, so its request does not move. The held symbol keeps
       leaving as the sink takes it. The first symbol of the new burst
       carries ``GAP``, and ``DROP`` if the purge dropped a symbol. A symbol
       of the new burst that finds no room behind the held one is dropped at
       admission as usual
   * - ``CTRL.PWR_OFF`` changed while held
     - The walk starts again from group 0 with the new state, and group 4
       is held as before, with no second purge
   * - ``CTRL.ENABLE`` cleared while held
     - The flush keeps the symbols complete in the output buffer, so the
       held symbol keeps leaving and the sleep and the hold go on unchanged
   * - Reset while held
     - As every reset (see `Reset`_). The held symbol is lost,
       ``o_m_axis_tvalid`` falls and every request goes off

Background scan
---------------

Firmware can park the live channel, let the branch acquire another one and
come back. Writing ``SCAN.PARK`` with a slot number stops window capture at
the next boundary and drains the held symbols as for sleep, then saves the
acquisition frequency word, both loop words, the CFO gear, the SCO gear with ``DETECT.SCO_BATCH``, whether the output is still held for the SCO loop, the mode and guard, the integer offset, the timing, the measured
clocks per symbol, the predicted position and the symbol index into the
slot. After a restore ``INT_EST`` reads the restored channel's integer
offset again. The slot's own
symbol timer keeps running, so it goes on predicting the parked channel's
boundaries. Once the drained symbols have left the output buffer (or after
2^17 clocks of a sink that takes nothing), the branch asks the tuner to
retune (see
`Tuner handshake`_) and, once the acknowledge rises, acquires the new
channel cold, with the mode of ``MODE`` or detected blind with ``AUTO``. Its
offsets, timing, mode and guard are read in ``CFO_EST``, ``TIMING_EST``,
``INT_EST``, ``SCO_EST`` and ``DETECT``.

Note that the wait for an empty output buffer ends 2^17 clocks after the
last drain pass even if the buffer still holds symbols, and nothing purges
them, because only a sleep does. Those symbols of the
parked channel, headers included, then leave after the retune request,
whenever the sink takes again. Firmware that must cut the stream exactly at
the retune request has to keep its sink taking during a park.

A park stops capture at a boundary only if its access phase is at least
three clocks before the boundary clock (see `Sleep and wake`_). After a
later one the symbol that starts at the boundary is still captured and
drained.

Like a warm sleep, a park needs two symbol boundaries after the write before
its drain can start, and the boundaries come from input samples. When the
input stops as the park is written, or before the second boundary, we give up
the wait once no input sample has come for the dropout time of the
``DROPOUT`` event, counted from the last sample. This works as in the sleep
wait (see `Sleep and wake`_). Only the window still being captured is
abandoned, in the window unit and at the FFT input, and once the FFT holds no
window the held symbols are drained. ``DROPOUT`` is not raised. The symbol
timer coasts from the last sample at the measured rate, and the slot is saved
once the drained symbols have left the output buffer and the coast has caught
up, so the slot's timer still predicts the parked channel's boundaries and
symbol index. The park then goes on as after any drain, with the retune
request. Every symbol whose window was captured whole before the input
stopped therefore leaves the block before the request. After the last
sample the request waits for the dropout time, the FFT of a window still in
transform and three drain passes with their read-out, at most about 14,400
clocks in 2K and 56,400 in 8K with a sink that takes a beat in every clock.
When the input stops in a guard, before the next window opens, the pass 2 of
the symbol ahead of the three held ones can still be in flight, and its read-out
adds about 3,400 clocks in 2K and 13,600 in 8K.
For example, in ``top_scan_park_stop_2k`` the park is written halfway
through the window of sent symbol 32 as the input stops. That window is abandoned, symbols 29 to
31 are drained, and the request rises 10,802 clocks after the write.

Clearing ``CTRL.ENABLE`` ends a park that waits for its boundaries, for the
FFT or for its drain, with the input running or stopped. The symbols in
flight are flushed as by any disable, the slot is not written and its valid
bit stays as it was, no retune request is made, and ``SCAN.BUSY`` reads 0
from the second clock after the access phase of the ``CTRL`` write. Once
``ENABLE`` is set again the branch acquires cold with the mode of ``MODE``,
on whatever the tuner still delivers. A park whose drain has ended has
written its slot and raises its request in the next clock, so a disable from
then on does not cancel it. The tuner handshake then completes, as in the
tuner wait of a sleep: the request stays high until the acknowledge comes,
``RETUNE_TIMEOUT`` is raised as usual, ``BUSY`` stays set until the
acknowledge falls, and the slot stays valid. The branch stops at once, and an
acknowledge that comes after the disable starts nothing, even if ``ENABLE``
has been set again and the branch is acquiring. A restore that waits for the
tuner is handled in the same way. It loads nothing and leaves its slot valid
for a later restore. Every request therefore ends with its acknowledge, as
`Tuner handshake`_ requires.

Loss of lock, a mode change and drift are judged only while the branch
tracks, so none of them can end a park. A restart commit taken while a park
waits does not end it either. ``RESTART`` is counted, the held symbols drain
under the bank that their epoch names, and the cold start after the tuner's
acknowledge runs under the new bank.

While a park or a restore waits for its drain or for the tuner,
``STATUS.ACQ_STATE`` reads 11 (scan). Once the tuner has acknowledged a
park, ``ACQ_STATE`` follows the cold acquisition of the scanned channel
(1 to 8), and ``STATUS.LOCK`` with ``ACQ_STATE`` = 8 tells firmware that the
scanned channel has locked. ``LOCK`` is set only in state 8. A dropout or a
drift on the scanned channel is handled as on a live one, so ``ACQ_STATE``
reads 9 while that channel is verified again. Whether the branch is parked is read in
``SCAN``. The valid bit of the slot is set when the park drain ends and
stays set until a restore loads the slot, and ``BUSY`` is set while a park
or restore runs, up to the fall of the acknowledge.

A sleep that is written while a park waits for its boundaries or its drain is
held until the drain has ended. While a park or a restore waits for the tuner, ``CTRL.SLEEP``
is taken at once as a sleep outside tracking, so the wake is a cold start with
the mode of ``MODE``. The tuner handshake goes on by itself. The request stays
high until the acknowledge comes, ``RETUNE_TIMEOUT`` is raised as usual, and
``BUSY`` stays set until the handshake ends, so every park and restore is
refused until then. An acknowledge that comes after the sleep was taken
starts nothing. A park keeps its slot valid, and a restore loads nothing and
leaves its slot valid for a later restore. With a tuner that never answers,
the block is therefore asleep once the SRAM groups have acknowledged, as
after any sleep outside tracking.

.. list-table::
   :header-rows: 1

   * - Step
     - ``ACQ_STATE``
     - ``SCAN`` valid bit of the slot
   * - ``PARK`` written, drain and retune request
     - 11
     - 0, then 1 at the end of the drain
   * - Tuner acknowledged, scanned channel acquired
     - 1 to 8
     - 1
   * - ``RESTORE`` written, waiting for the tuner
     - 11
     - 1
   * - Slot loaded, warm verify
     - 9
     - 0

Writing ``SCAN.RESTORE`` stops the branch at once (symbols in flight are
flushed, no window is captured), so nothing of the scanned channel is ever
output as the restored service. The branch asks the tuner back, and only
after the acknowledge rises does it load the slot, 2 clocks after the
synchronized acknowledge and 4 clocks after the pin, and start a warm verify
at the slot timer's next predicted boundary. Verify failures count only from
then. A verify that passes ends at the third boundary after its start, and
the first data window is planned at that boundary. That boundary comes at
most 4 symbol periods after the slot is loaded, moved by the timing
correction of the verify (within ±Ng/2), and the window opens in its usual
place after it. The first header after the restore carries ``GAP``, and its index
counts every transmitter symbol of the gap. A channel that was held at its park is
output only from its own SCO release (see `Symbol latency and the first output
symbol`_). Two failed verifications start cold acquisition in the parked mode and
guard.

A write of ``SCAN`` gets ``PSLVERR`` if it sets both ``PARK`` and
``RESTORE``, if it parks while the branch is not tracking with a measured
symbol rate (8 symbol periods tracked since the cold start), is disabled, or has a sleep or restart request open, and if it
restores while a park or restore is busy, from an empty slot, or while the
block is asleep, going to sleep or waking (``CTRL.SLEEP`` set or
``STATUS.ACQ_STATE`` = 10). Other
branches of the chip have their own handshakes and are not affected.

Recovery
--------

Every break of the symbol sequence is detected, counted and recovered
without firmware.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Event
     - Detected by
     - Action
   * - ``LOCK_LOST``
     - ``N_LOSS`` consecutive lock failures while tracking, locked or not
     - Flush, cold acquisition with the mode kept (or detected again with
       ``AUTO``), ``GAP``
   * - ``MODE_CHANGE``
     - With ``AUTO``, the monitor, or a cold acquisition that tracks in
       another pair than the one last tracked (see `Blind detection`_)
     - After a monitor verdict flush, cold acquisition with detection,
       ``GAP``. After a re-acquisition nothing more
   * - ``DRIFT``
     - Smoothed delay beyond ±Ng/2
     - Flush, warm verify, ``GAP``
   * - ``DROPOUT``
     - No input sample for 1024 clocks while symbol timing is valid,
       outside the wait of a sleep, a park or a restart drain
     - The symbol being captured is abandoned, flush, warm verify when
       input resumes, ``GAP``. In acquisition, cold acquisition again
   * - ``WARM_FAIL``
     - Two failed warm verifications
     - Cold acquisition, ``GAP``
   * - ``INT_FAIL``
     - Integer search whose answer fails its reliability test
     - Search again from the next boundary, cold acquisition after the
       fourth failure
   * - ``RESTART``
     - Restart commit
     - Drain under the old bank, cold acquisition under the new bank,
       ``GAP``
   * - ``OUT_DROP``
     - Output buffer admission, or output group powered down with symbols in
       the buffer
     - Each such symbol is dropped whole, ``DROP`` on the next header
   * - ``PWR_TIMEOUT``
     - Power acknowledge later than 4096 clocks
     - Keep waiting
   * - ``RETUNE_TIMEOUT``
     - Tuner acknowledge later than 2^18 clocks
     - Keep waiting, parked

After ``DRIFT`` the symbols in flight are flushed and the synchronizer
starts a warm verify around the boundary that its symbol timer predicts,
as after a wake. The verify looks for the correlation peak within ±Ng/2 of
that boundary. A timing that moved well past the guard fails it twice,
``WARM_FAIL`` is raised and cold acquisition starts. For example, after an
80-sample timing step in 2K GI 1/32 (2.5 guards) the first data window
comes 28.9 symbol periods after ``DRIFT``.

The integer search of a cold acquisition takes two windows planned at two
consecutive boundaries. When its answer fails the reliability test,
``INT_FAIL`` is raised and two new windows are planned from the first
boundary after the failure. In every mode and guard the answer comes in the
symbol period after the second window, so the failures of one acquisition
come exactly three boundaries apart. The answer takes less than a quarter of
the shortest symbol period, even with the longest lists that ``CP_COUNT``
allows. The fourth failure since the cold start begins cold acquisition
again in the clock of its event, with blind detection first if
``AUTO`` is set. For example, with a carrier map that the
transmitter does not use, ``INT_FAIL`` counts 4 in 23.3 symbol periods
and the branch never tracks until firmware commits the right map.

Commit
------

Writing 1 to ``COMMIT.REQ`` sets ``STATUS.COMMIT_PENDING``. The commit is
taken at the next symbol boundary at which the idle bank is not held by any
symbol in flight. A symbol boundary is the start of a symbol's guard
interval, as placed by the synchronizer. While the block has no valid
symbol timing (``STATUS.TIMING_VALID`` = 0, for example while disabled,
idle or early in cold acquisition) the commit is taken at once, in the first
clock in which the idle bank is free. This keeps a block that cannot find
symbols, for instance because it is set for the wrong bandwidth, open to
reconfiguration.

A commit requested while the block sleeps does not wait for the wake. After
a warm sleep the symbol timer keeps placing boundaries and ``TIMING_VALID``
stays set, so the commit is taken at the next boundary. After a cold sleep
it is taken at once. A restart commit taken in sleep makes the wake a cold
start.

Taking a commit does the following in one clock:

1. every shadow register is copied into the idle bank, which becomes active;
2. ``EPOCH`` increments, wrapping at 256;
3. the active map bank flips if the idle map bank was written since the last
   commit, and stays otherwise;
4. ``COMMIT_PENDING`` clears and ``IRQ_STATUS.COMMIT_DONE`` is set.

The commit is a restart commit if a *restart* field differs from the bank
that was active before, or if the map bank flipped. Window capture then
stops, because the symbol that starts at the boundary belongs to the new
epoch. The held symbols of the old epoch are drained as for sleep, from the
second boundary after the commit, under the old bank that their header's
epoch names. If the input stops before the second boundary, the wait ends
once no input sample has come for 1024 clocks, the window still being
captured is abandoned, and the held symbols are drained once the FFT holds
no window. ``DROPOUT`` is not raised. Then the histories are cleared and acquisition restarts cold
under the new bank. ``RESTART`` is counted and raised, and the first symbol
output under the new epoch carries ``GAP`` with a higher index (see
`Symbol index and flags`_).
``STATUS.ACQ_STATE`` reads 1 during the drain. While the drained symbols
hold the old map bank, ``MAP_BUSY`` is set, a ``MAP`` write gets
``PSLVERR`` and a new commit stays pending. Other commits apply from the symbol that
starts at the boundary, and the sequence goes on without a break. Every
symbol is processed under exactly one bank, the one its header's epoch
names.

While a commit is pending, writes to shadow registers and to the ``MAP``
window are refused with ``PSLVERR``. Without that rule a firmware update
that overlaps a slow commit would be torn, and a bank would run with half
of one update and half of the next.

After reset both banks and the shadow registers hold the reset values,
bank 0 and map bank 0 are active, and ``EPOCH`` is 0.

Requests that meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - ``COMMIT`` write whose access phase is in the boundary clock
     - Taken at that boundary
   * - ``CTRL.SLEEP`` write whose access phase is two or more clocks before
       the boundary clock
     - Capture stops at that boundary
   * - ``CTRL.SLEEP`` write later, before the window planned at that
       boundary opens
     - The symbol that starts at the boundary is captured and drained
   * - ``SCAN.PARK`` write whose access phase is three or more clocks
       before the boundary clock
     - Capture stops at that boundary
   * - ``SCAN.PARK`` write later, before the window planned at that boundary
       opens
     - The symbol that starts at the boundary is captured and drained
   * - Commit taken in the clock of a ``STATUS`` read
     - The read returns the state before the commit
   * - Event in the clock of a write of 1 to its ``IRQ_STATUS`` bit
     - The bit stays set
   * - Event in the clock of a write to its ``COUNT`` register
     - The counter reads 1 afterwards
   * - Two events of one kind in one clock
     - Cannot happen, every event is one pulse from one place
   * - ``MAP`` write and a unit read of the other map bank
     - Independent, because they address different banks
   * - Commit that flips the map bank in the setup phase of a ``MAP`` read
     - The read returns the new idle map bank
   * - Commit that flips the map bank in the access phase of a ``MAP`` read
     - The read returns the idle map bank before the commit
   * - ``CTRL.ENABLE`` cleared while a park waits for its boundaries, the FFT
       or its drain
     - The park ends, nothing is saved or requested, ``SCAN.BUSY`` falls
   * - ``CTRL.ENABLE`` cleared while a park or restore waits for the tuner
     - The handshake completes, the slot stays valid, the acknowledge
       starts nothing
   * - Restart commit taken while a park waits
     - The park goes on, its cold start runs under the new bank
   * - ``CTRL.SLEEP`` written while a park waits for its boundaries or drain
     - Held until the drain has ended

Interrupt
---------

``o_irq`` is high while any bit of ``IRQ_STATUS & IRQ_MASK`` is set, one
clock after the bit or mask changes. Firmware clears a bit by writing 1 to
it.

SRAM power handshake
--------------------

The memories form five groups, each with its own request and acknowledge.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Group
     - Name
     - Contents
   * - 0
     - cpc
     - Correlator lag lines and fine-timing accumulator
   * - 1
     - fft
     - FFT buffers
   * - 2
     - est
     - Pilot store, channel estimator grid, tracking reference store
   * - 3
     - sbm
     - Three-symbol delay
   * - 4
     - out
     - Output buffer

``o_pwr_req[g]`` and ``i_pwr_ack[g]`` carry the power state of group g in two
bits, coded as below (``pwr_state_e`` in ``erd_pkg``, ``ERD_PWR_*`` in
``erd_regs.h``).

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Group
   * - Off
     - 2'b00
     - Unpowered, contents lost
   * - Retention
     - 2'b01
     - Contents kept, no access
   * - On
     - 2'b11
     - Powered and accessible
   * - None
     - 2'b10
     - Never driven

Outside reset every change of a request is a change of one bit. A move
between on and off passes through retention: the block requests retention,
waits until the acknowledge reads retention, and only then requests the end
state. A controller that samples the two bits apart therefore sees only the
state a request leaves or the one it enters, and it can act on every new
value without a sampling rule. The power controller outside the block moves
the group and then sets the acknowledge equal to the request, in the same
codes. The acknowledge
may come from another clock domain and is synchronized inside. The block
changes a request only when the acknowledge equals it, and it accesses a
group only while both read on. After reset every request is off. The block
then requests on for the groups one at a time in the order 0 to 4, each
after the previous one has acknowledged. Input is accepted once all five
acknowledge on (``STATUS.PWR_READY``). In sleep the groups go to
retention, or off with ``CTRL.PWR_OFF``, in the same order 0 to 4,
each once the group before it reads the new state, and a wake brings them
back on in that order. The contents of a group that was off are lost, and
the block rebuilds them after the wake. The request of group 4 leaves on
only while the output buffer is empty, so a held output group (see
`Held output group`_) stays requested and acknowledged on through the sleep,
and the walk moves no other request while it waits. A new sleep or wake
request starts the walk again from group 0. An acknowledge that takes longer than 4096
clocks, counted from the last change of any request or acknowledge, raises
``PWR_TIMEOUT`` once, and the block keeps waiting. Each step through
retention is a wait of its own, so a move between on and off can raise it
twice.

Tuner handshake
---------------

``o_retune_req`` asks the tuner to retune for a background scan, and
``i_retune_ack`` answers it with a four-phase handshake: the request rises,
the acknowledge rises, the request falls, the acknowledge falls. The
acknowledge is synchronized inside. The request rises only while the
acknowledge reads low and falls only after it reads high. Each edge of the
acknowledge should come within 2^18 clocks of the request's edge. An edge
that the synchronizer shows in the 2^18-th clock, counting the clock of the
request's edge as the first, is still in time. A later edge raises
``RETUNE_TIMEOUT`` once. The request stays high and the branch
stays parked until the acknowledge comes, and the handshake then completes
normally.

Reset
-----

The block has one clock domain, so ``i_rst_n`` resets all of it. While
``i_rst_n`` is low:

* ``o_m_axis_tvalid``, ``o_irq`` and ``o_retune_req`` are low and
  ``o_pwr_req`` is off for every group, from the first clock edge in reset
  (this drop from on to off is the one request change of two bits, so a
  controller that samples the bits apart can see 2'b10 or retention for a
  moment, and the contents are lost either way);
* ``o_pready`` is low, so no APB transfer completes;
* input samples are ignored.

In the first clock after ``i_rst_n`` rises, an APB access completes normally
and sees the reset values, except that a read of the ``MAP`` window whose
access phase began in reset waits one clock, because its RAM read starts only
after reset. An input sample in that clock is ignored, because power is not
up yet. Every symbol that was in flight when reset came is lost, and
after power-up the block starts cold, without a header for any earlier
symbol.
