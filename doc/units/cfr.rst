Crest-factor reduction (hdp_cfr)
================================

Each transmitter has its own hdp_cfr. It contains two peak-cancellation stages in
series, and both have the same structure with their own threshold, window and
cancellation pulse. A stage finds local peaks of the envelope above its threshold,
computes for each peak the excess that would bring it down to the threshold, and
subtracts that excess shaped by a programmable 63-tap pulse centred on the peak. Four
pulse generators per stage share the pulse. The main path is delayed to the pulse
centre, so every sample leaves the unit exactly 88 cycles after it entered, whatever
the data, the gaps or the settings.

This note is the bit-exact specification of the unit. Everything below is integer
arithmetic. Shifts written ``>>`` are arithmetic (floor) shifts.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``cfg.chan[CHANNEL].cfr_threshold[s]``
     - in
     - Threshold T of stage s (0 is the first stage), unsigned 16 bits
   * - ``cfg.chan[CHANNEL].cfr_window[s]``
     - in
     - Half-window W of stage s, 4 bits
   * - ``cfg.cfr_skipped[CHANNEL]``
     - out
     - Skipped-peak count of both stages, 32 bits
   * - ``cfg.wide[CHANNEL]``, ``cfg.flush[CHANNEL]``
     - in
     - Pair joined in wide mode, and the one-cycle flush of a mode change
   * - ``pulse_wr``
     - in
     - Pulse tap writes, taken when ``channel`` equals CHANNEL (channel 2k on both lanes of a
       wide pair)
   * - ``in``
     - in
     - Sample and sideband from the ingress register
   * - ``out``
     - out
     - Sample and sideband, 88 cycles after ``in`` (58 in wide mode)
   * - ``link_out``, ``link_in``
     - out, in
     - Registers handed to and taken from the partner lane (``hdp_cfr_link_if``)

Formats
-------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Quantity
     - Format
     - Meaning
   * - x, y (I and Q)
     - signed 16
     - Sample, full scale 1.0 = 2^15
   * - p
     - unsigned 32
     - Squared envelope ``I*I + Q*Q``, at most 2^31
   * - T
     - unsigned 16
     - Threshold on the amplitude, 2^15 = full scale
   * - W
     - unsigned 4
     - Half-window, 0 reads as 1 and 9 to 15 read as 8
   * - h[k] (I and Q)
     - signed 16
     - Pulse tap k (0 to 62), one = 2^14
   * - K
     - unsigned 16
     - Excess gain ``1 - T/|x|``, one = 2^15
   * - c (I and Q)
     - signed 16
     - Excess of a peak, sample units
   * - t (I and Q)
     - signed 19
     - One generator term, sample units
   * - skipped count
     - unsigned 32
     - Saturates at 2^32 - 1

A pulse tap uses a different scale from a sample (one = 2^14), so that a centre tap of
exactly one can be written.

Stage function
--------------

Samples are numbered by the cycle n in which they enter the stage. The stage input is
first cleaned of gaps: a sample whose ``side.valid`` is low is taken as zero, whatever
its data. Gaps then go through the detector as zero samples.

Peak detection
~~~~~~~~~~~~~~

The stage is enabled when T < 2^15. A disabled stage finds no peaks. When enabled,
sample n is a peak when all of these hold:

- ``p(n) > T*T``;
- ``p(n) > p(n-k)`` for every k from 1 to W;
- ``p(n) >= p(n+k)`` for every k from 1 to W.

The comparison is strict towards earlier samples and not strict towards later ones. Of
several equal maxima within a window, the earliest is therefore the peak and the others
are not. Samples before the first one after reset count as zero.

Generator allocation
~~~~~~~~~~~~~~~~~~~~

Peaks are handled in sample order, and each is decided in one cycle, so two peaks
never compete. A generator that takes peak q is busy for peaks q+1 to q+62 and free
again for peak q+63. A new peak takes the free generator with the lowest number (0 to
3). When all four are busy the peak is skipped. It gets no pulse at all and adds one to
the skipped count. The second stage sees the uncancelled peak and may treat it.

Excess
~~~~~~

For a peak with ``p >= 1`` the excess ``c = x (1 - T/|x|)`` is computed as follows. The
steps are exact integer operations in this order.

1. Normalize: s is the largest value from 0 to 15 with ``p << 2s`` below 2^32, and
   ``pn = p << 2s``. Then ``j = pn >> 24`` (64 to 255) and ``m = pn >> 14`` (18 bits).
2. Seed ROM: ``a = A[j]`` and ``b = B[j]``, 18-bit unsigned entries described below.
3. ``mt = (m * T) >> 15``.
4. Newton step, scaled by T: ``r = 8 * T * a - mt * b``. This is never negative.
5. Ratio: ``g = min((r << s) >> 20, 2^15)``. It is ``T/|x|`` with one = 2^15.
6. ``K = 2^15 - g``.
7. ``c.i = (x.i * K + 2^14) >> 15`` and ``c.q = (x.q * K + 2^14) >> 15``.

The normalized envelope is ``v = pn / 2^32``, in [0.25, 1). The ROM holds the seed y0 of
``1/sqrt(v)`` at the centre ``u = (j + 0.5) / 256`` of each of its 192 intervals, in the
two forms that the Newton step ``y1 = 1.5 y0 - 0.5 v y0^3`` needs:

- ``A[j] = floor(1.5 * 2^16 / sqrt(u) + 0.5)``;
- ``B[j] = floor(0.5 * 2^16 / u^1.5 + 0.5)``.

The table is ``rtl/hdp_cfr_rsqrt_rom.sv``, written by ``scripts/gen_rsqrt_rom.py``.
The values must be computed in double precision. ``B[112]`` is 112481, and its exact
value lies less than 1e-6 below the rounding boundary. Entries 0 to 63 are never
addressed and read as zero. Against floating point, over 200,000 random samples and
thresholds, the excess stayed within 1.8 LSB of the exact value.

Pulse terms and output
~~~~~~~~~~~~~~~~~~~~~~

A generator that takes peak q adds a term to each of the 63 output samples
``y(q-31)`` to ``y(q+31)``. Tap 31 lines up with the peak. The term of tap k is the
complex product ``c * h[k]``, rounded half up to sample units:

- ``t.i = (c.i * h[k].i - c.q * h[k].q + 2^13) >> 14``;
- ``t.q = (c.i * h[k].q + c.q * h[k].i + 2^13) >> 14``.

The output sums the delayed input and all terms exactly and then saturates:

- ``acc(n) = x(n) - sum of the terms for sample n``, at most four of them;
- ``y(n) = min(max(acc(n), -32768), 32767)`` for I and Q separately;
- ``y(n) = 0`` when the sample is a gap (valid low).

A gap that falls within a pulse therefore stays zero. With the identity pulse described
below, a detected peak leaves the stage with amplitude T, give or take the rounding.

Disabled stage
~~~~~~~~~~~~~~

With T at 2^15 or above the stage finds no peaks, so once earlier pulses have ended
``y(n) = x(n)`` for every valid sample, at the same latency.

Pulse store
-----------

Each stage has its own 63 taps, written through ``pulse_wr`` (``stage``, ``tap`` and
``data`` with data ``{q, i}``). Writes to tap 63 are ignored. The taps are not reset.
Instead each stage keeps a record of the taps written since reset, which reset empties.
While any tap is missing from the record, the pulse reads as the unit impulse, h[31]
equal to one and every other tap zero. The write that completes the record takes the
stage off the impulse, and from then on the stage uses its written taps. Taps can be
written in any order and more than once, and a partly written pulse is never applied,
so a stage can be programmed while it is cancelling peaks.

The stage keeps the impulse for three cycles after the completing write. In those
cycles a generator can still hold a word that it read before the write, and the old
contents of the last tap are not a written value.

Skipped-peak count
------------------

``cfg.cfr_skipped[CHANNEL]`` counts the skipped peaks of both stages since reset and
stops at 2^32 - 1. When both stages skip in the same cycle it goes up by two. A peak of
sample n in a stage is included from cycle n + 12, with n counted at that stage's
input.

Timing
------

A sample that enters a stage in cycle n leaves it in cycle n + 44, so the unit takes
88 cycles. The sideband (``valid``, ``tdd``, ``swap_lut``, ``swap_poly``) goes through
unchanged with the same delay.

Reset clears the sideband pipeline, the detector and the generators. For the first 44
cycles after reset a stage outputs zero samples with valid low, and the samples that
entered before reset are lost. Samples that enter after reset see a history of zero
gaps. Reset does not change the taps, but it empties the record of written taps, so
each stage reads the impulse again until all 63 of its taps have been written.

The threshold and window are sampled every cycle. A sample decided while they change
can see either the old or the new value, and the same holds for a pulse tap written
while a pulse is being emitted. A pulse emitted while the stage leaves the impulse
takes each tap either from the impulse or from the written taps. Settings are exact
for every sample when they are changed while the stage has had no sample above the
lower of the two thresholds in the last 88 cycles, for example during silence or with
the stage disabled.

Implementation
--------------

One stage is a fixed pipeline. The cycle numbers below count from the cycle in which
the sample enters the stage. The excess path of cycles 3 to 10 is shared by the two
stages of the unit, as described below, and the table gives the cycles of a sample
served in its own slot.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - 0
     - Gap cleaning, I^2 and Q^2
   * - 1
     - p, candidate test ``p > T*T``, comparison with the eight previous envelopes
   * - 2
     - Normalization, ``p(n) > p(n-1)``
   * - 3
     - Request test ``p(n) >= p(n+1)``, seed ROM and ``m * T`` in the slot
   * - 4 to 6
     - The two Newton products, r, then g and K
   * - 7
     - c
   * - 8
     - Tap 0 product, its sum and rounding
   * - 9
     - Last window comparison (sample n+8 against n), peak decision
   * - 10
     - Decision and tap 0 term held to line up with a sample served one slot late
   * - 11
     - Allocation, tap 0 term into the generator, tap 1 product
   * - 12 to 73
     - Taps 1 to 62, one per cycle
   * - 43
     - Sum of x and the terms, saturation and gap zeroing into the output register

Because the pulse must start 31 samples ahead of its peak, the tap 0 term of a peak
must be in its generator 12 cycles after the peak enters, and eight of those cycles
wait for the end of the window. The tap 0 product is therefore computed for every
possible peak before the decision and used only when the sample turns out to be a
peak. A free generator holds taps 1 and 2 ready so that it can start its own products
in the cycle of the decision. Each comparison of a new envelope with the eight before
it serves both samples, as a strict test for the newer one and as the opposite test
for the older one.

No select logic sits in front of a multiplier, because each multiply already fills most
of a cycle at the slow corner. A gap clears the I^2 and Q^2 registers instead of
zeroing the multiplier inputs. Each generator loads its multiplier operand one cycle
ahead: the excess of the next sample while it is free, and the excess of its own peak
while it is busy.

Each complex product (``hdp_cfr_cmul``) adds its two partial products and the rounding
constant in the multiply cycle, where they share one adder tree. The term register of a
generator is then loaded from the product register through its select alone. With the
sum in a cycle of its own, synthesis built it as a slow carry chain that missed the
clock after placement on the four-channel build.

Shared excess path
~~~~~~~~~~~~~~~~~~

The reciprocal square root, the excess product and the tap 0 product
(``hdp_cfr_excess``) serve both stages. Only a sample with ``p(n) > p(n-1)`` and
``p(n) >= p(n+1)`` can be a peak for any window, and such a sample is never followed by
another one, so each stage raises a request at most every other cycle. The stages own
alternate cycles (slots). A request made in the slot of the other stage is served in
the next cycle from the normalized envelope that its stage holds, and the sample after
it needs no slot. Every result of a request served in its own slot is held for one
cycle, so the results reach the stage at the same cycle of the sample whichever slot
served it. A sample that is not a request may get any value, which is never used.

This costs one cycle, which the output takes back by forming the sum and the
saturation in a single cycle (43). The peak decision is held one cycle to meet its
tap 0 term, and the skipped flag is formed from the decision before that hold and from
the generators' state of the next cycle, so the skipped count keeps its timing.

Register files
~~~~~~~~~~~~~~

The pulse store and most of the delay matching sit in 64 x 64 register-file macros
with one write port and one registered read port (``hdp_cfr_regfile``).

Each stage keeps its taps in two macros, one for generators 0 and 1 and one for
generators 2 and 3. A word holds taps 2w and 2w+1, so a generator needs one read every
other cycle, and the two generators of a pair own the read port in alternate cycles.
A generator keeps the word it read, and takes an even tap straight from the macro
output when the word arrives in the cycle the tap is needed. Four generators thus get
four taps per cycle from two read ports. A free generator reads the word of taps 4 and
5 in each of its slots, so that it is ready for a start in either phase, and taps 0 to
3 are also kept in flops because they are needed before the first read returns. A tap
write goes to both macros of the stage, with the write mask selecting the half word,
and reaches every generator at most three cycles later.

The main path of both stages, from cycle 7 to the output sum, is a 36-sample circular
buffer in one macro, whose 64-bit word holds a sample of each stage. The read address
trails the write pointer by 35 because the read is registered. Cycles 1 to 7 and the
sideband, which is reset, stay in flops.

Area
~~~~

The figures below are cell areas of one unit (two stages) from a one-channel synthesis
at the slow corner with the parts kept as modules (``make synth-units
SYNTH_CHANNELS=1`` with the unit's modules added to ``SYNTH_UNITS``). A macro counts
its area as the synthesis library gives it, 229.3 um² for a 64 x 64 register file. Its
footprint is 8.36 x 28.0 um (234.1 um²), and 395.5 um² with the 2 um halo that placement
keeps around it, which are the figures of the actuator note. The flop versions of the pulse
store and of the delay line, and one excess path per stage, were measured the same way
and are given for comparison.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Flops, excess path per stage (um²)
     - Now (um²)
     - Macros now
   * - Peak detection and window
     - 408
     - 409
     - 0
   * - Reciprocal square root (normalization, seed ROM, Newton step)
     - 644
     - 334
     - 0
   * - Tap 0 product
     - 510
     - 252
     - 0
   * - Excess product, slots and alignment
     - in the last row
     - 297
     - 0
   * - Pulse store
     - 2,613
     - 1,410
     - 4
   * - Eight generators
     - 2,422
     - 2,402
     - 0
   * - Delay matching (main path and sideband)
     - 887
     - 466
     - 1
   * - Allocation, output sum, settings, skipped count
     - 540
     - 266
     - 0
   * - Total
     - 8,025
     - 5,835
     - 5

The record of written taps was added later. Against the same synthesis without it, it
costs 34 um² per stage, which the pulse store row and the total include.

With the halo the five macros take 1,978 um² instead of 1,147 um², so the unit
occupies about 6,700 um² before routing.

We also looked at sharing more widely and found little else to take:

- Sharing the excess path across channels does not fit its rate. With a half-window
  of 1 a stage can have a possible peak every other sample, so the eight stages of
  four channels can ask for four results per cycle.
- The generators must each form a term per cycle while busy, and the peak detector
  compares every new envelope with the eight before it, so neither can be
  time-shared.
- One macro per generator instead of one per pair needs eight macros per unit
  (1,835 um², 3,164 um² with the halo) against 2,613 um² for the flop stores, so it
  gains nothing once the halo is counted.

In the one-channel layout of hdp_top at the slow corner, taken to global routing before
these changes, the worst CFR path (a generator's tap product) had about 0.44 ns of
slack. The layout has not been run since.

Wide mode
---------

In a build with ``WIDE_MODE`` = 1 the units of channels 2k and 2k+1 can run as the even and
odd lanes of one transmitter, lane 2k taking sample 2t and lane 2k+1 sample 2t+1 of the
combined sequence in beat t. The output of the pair is then, bit for bit, what one narrow
unit would give for the combined sequence: the same peaks, the same allocation (a generator
that takes peak q is free again for peak q+63), the same excess and terms, and the same
skipped peaks. Both lanes use the settings and the pulse of channel 2k. A beat with
``side.valid`` low gives two gap entries, and the ingress makes the valid flags of both
lanes equal while the pair is wide.

The skipped count of channel 2k counts the peaks of both lanes. Lane 2k+1 keeps a count of
its own, which the registers do not show. A peak of sample n in a stage is included from
beat n/2 + 12 (rounded down), with the beat counted at that stage's input.

A flush (``cfg.flush[CHANNEL]``) acts on the unit exactly as a reset does, the record of
written taps included, so the new sequence starts from zero history and the pulse reads as
the unit impulse until all 63 taps are written again.

Latency
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Mode
     - Stage (cycles)
     - Unit (cycles)
     - Output sum
     - Main-path delay
   * - Narrow
     - 44
     - 88
     - cycle 43
     - 36
   * - Wide
     - 29
     - 58
     - cycle 28
     - 21

A peak's window closes after half as many beats, and the sum of sample 2b+L is formed in
beat b + 28. Detection and the excess path keep their narrow cycles relative to the beat of
the peak (excess from cycle 3, decision at 10, allocation and start at 11). The shorter
latency comes from the register-file read offset of the main path and the sideband taps
alone.

Detector
~~~~~~~~

Each lane compares its newest envelope p(2t+L) in cycle 2 with the eight samples before it
in the combined sequence, reading both lanes' registered envelope lines:

.. list-table::
   :header-rows: 1

   * - Distance k
     - Lane 0 (sample 2t)
     - Lane 1 (sample 2t+1)
   * - even
     - own line, beat t - k/2
     - own line, beat t - k/2
   * - odd
     - partner line, beat t - (k+1)/2
     - partner line, beat t - (k-1)/2

The tests at even distances and the threshold test are those that the narrow detector makes
in cycle 1, registered, so only the four odd distances take comparators of their own. The
eight results are registered and handed to the partner. A candidate of lane L in beat t
takes its backward tests in cycle 2 and its forward tests over the next five beats, two per
beat, from both lanes' registered results (distances 2j - L and 2j + 1 - L in beat t + j).
The decision is complete in cycle 8 and is delayed to cycle 10. Because a peak at 2t needs
p(2t) >= p(2t+1) and one at 2t+1 needs p(2t+1) > p(2t), a stage finds at most one peak per
beat.

Excess path
~~~~~~~~~~~

A lane's excess path is shared by its stages in alternate slots, which a wide stage cannot
accept, since it can ask once per beat (peaks at samples 0, 2 and 4). While the pair is
wide, lane 2k's path serves stage 1 of both lanes and lane 2k+1's path serves stage 2. In
every beat the path takes the larger sample of the beat, the even one on a tie, which is
the only one of the two that can be a peak. It is served at the cycles of a narrow request
served one slot late, from the normalized envelope and the sample of the lane that holds
it. The excess (cycle 9) and the tap 0 term (cycle 11) go to the generators of that stage
in both lanes.

Generator pairs
~~~~~~~~~~~~~~~

Generator g of lane 0 and generator g of lane 1 form pair g. Both lanes run the same
allocation from both lanes' registered decisions, so they start the same pair in the same
cycle s = t + 11 for a peak q = 2t + L. Each generator forms one product per beat, starting
in cycle s, and its term is summed two cycles after the product:

.. list-table::
   :header-rows: 1

   * - Peak
     - Lane 0 products
     - Lane 1 products
     - Term in cycle s+1
   * - Even
     - h1, h3, .., h61
     - h2, h4, .., h62
     - lane 1, tap 0 term from the excess path
   * - Odd
     - h0, h2, .., h62
     - h1, h3, .., h61
     - none

Lane 0 forms h0 of an odd peak with its own multiplier, which rounds as the tap 0 product
does. The busy span is kept in samples. A pair is busy for 31 beats after its start and
then free, except that after an even peak it is already free in the 31st beat for an odd
peak. This is the narrow rule (free for a peak at 2t + L when q + 63 <= 2t + L), and it lets
a pair take its next peak in the beat after its last product:

- after an even peak the last products fall in cycle s + 30, and an odd peak q + 63 starts
  in s + 31;
- after an odd peak lane 0 forms h62 in cycle s + 31, and an even peak q + 63 starts in
  s + 32, whose term in cycle s + 33 is the one an even peak leaves empty on lane 0.

Pulse store
~~~~~~~~~~~

A generator that steps two taps per beat cannot use the narrow words (taps 2w and 2w+1), so
the spare rows 32 to 63 of each 64 x 64 register file hold a second layout. Row 32 + 16h + w
holds taps 4w + h and 4w + h + 2 of parity h, so each generator still reads one word every
other cycle and the two generators of a pair of read ports keep alternating. While the pair
is wide, tap writes go to this layout only.

A free generator reads word 1 (taps 4 and 6, or 5 and 7) of the parity of the next peak's
first tap, so taps 0 to 3 in flops are enough in wide mode too. The one tap needed in the
start cycle is tap 4 of an even peak in lane 1, and it comes from the free read one or two
cycles before the start. The read two cycles before takes its parity from the decision of
the beat before, whose odd sample lies just before the even peak and is never a peak, so the
parity is right.

Cross-lane signals
~~~~~~~~~~~~~~~~~~

Every signal that crosses to the partner leaves a register of its own lane:

.. list-table::
   :header-rows: 1

   * - Signal
     - Cycle
     - Use in the partner
   * - ``power`` (newest five envelopes of each stage)
     - 2
     - backward tests, and the larger sample of the beat
   * - ``not_below`` (eight tests of each stage)
     - 3
     - forward tests
   * - ``peak``, ``peak_aligned``
     - 10, 11
     - first tap, allocation
   * - ``shift``, ``index``, ``mant``, ``x_late``
     - 3, 7
     - excess of the partner's sample
   * - ``excess``, ``tap0_term_i``, ``tap0_term_q``
     - 9, 11
     - results of the stage that this lane serves
   * - ``skipped``
     - 11
     - count of channel 2k

Area
~~~~

We synthesized two lanes of the unit joined by their links, as hdp_top joins them, with the
synthesis script of ``make synth`` at the slow corner, the clock of ``syn/hdp_top.sdc`` and
40 % of the period on each port. The areas include the five macros of each lane. The
differences between the builds without wide mode are those of two syntheses of the same
logic.

.. list-table::
   :header-rows: 1

   * - Build
     - One lane (um²)
     - Two lanes (um²)
   * - Before wide mode
     - 5,483
     - 10,976
   * - ``WIDE_MODE`` = 0
     - 5,456
     - 11,018
   * - ``WIDE_MODE`` = 1
     - (no partner)
     - 11,305

A one-channel build has no partner and builds without wide mode. Wide mode thus costs about
330 um² per pair, 660 um² for the four-channel block, and needs no new macro or register-file
row. With the parts kept as modules the pair grows by 343 um², split as follows:

.. list-table::
   :header-rows: 1

   * - Part (both lanes, both stages)
     - Added (um²)
   * - Peak detection (odd-distance comparators, forward chain)
     - 114
   * - Sixteen generators (wide tap counters, schedule, busy rule)
     - 146
   * - Two excess paths (sample of the beat, partner operands)
     - 40
   * - Pulse store (wide layout addresses)
     - 0
   * - Stages, allocation, links and skipped count
     - 43

No layout has been run with wide mode.

Verification
------------

The unit bench in ``dv/unit/cfr`` runs ``hdp_cfr`` against its own Python model of this
note and compares every output sample, the sideband and the skipped count. It covers
isolated and clustered peaks (more than four within 63 samples), peaks at the window
edges, equal neighbours, gaps, disabled stages, full-scale inputs, random traffic and
reset in the middle of traffic.

A second test writes the 63 taps of stage 1 one at a time, two to four cycles apart as
over APB, while a tone above the threshold gives a peak about every 21 samples. It
repeats this from reset with the completing write placed 60 to 81 cycles after a peak,
so that it falls on the last taps of a pulse, and then rewrites single taps. Every
output sample must equal the model with each tap of each pulse taking its old or new
value, and no output bit may be unknown.

The bound checker compares the shared delay line with a shift register, and every tap
that a busy generator reads with a shadow copy of the pulse from three cycles after
the last write. It checks that a stage is off the impulse only with a full record, and
that a busy generator of such a stage never reads a tap in the three cycles after its
first write since reset. It also checks that no stage requests the shared excess path
in two adjacent cycles.

The crest-factor test uses 16,384 samples of a multicarrier signal: 12 carriers of
16-QAM, each at 1/72 of the sample rate with raised-cosine roll-off 0.1, spaced by
0.016 of the sample rate (70.8 MHz occupied at 368.64 MHz), scaled to -12 dBFS rms and
rounded to 16 bits (``multicarrier(seed=3)`` in the bench). The pulse is a windowed sinc
(Kaiser, beta 6) with cut-off 0.1 of the sample rate, which covers the occupied band,
scaled so that tap 31 is one. The thresholds are 7.8 dB (first stage) and 8.0 dB (second
stage) above the input rms, both with W = 4. PAPR is read at 0.1 % of the CCDF of
``|y|^2``, and the added EVM is ``sqrt(sum |y - x|^2 / sum |x|^2)``, both on the RTL
output. The same figures were measured on both simulators.

.. list-table::
   :header-rows: 1

   * - Result
     - Target
     - Measured
   * - Input PAPR at 0.1 % CCDF
     -
     - 8.52 dB
   * - Output PAPR at 0.1 % CCDF
     - 8.0 dB or less
     - 7.83 dB
   * - Added EVM
     - 2.5 % or less
     - 2.24 %
   * - Skipped peaks
     -
     - 0

This is the unit bench's own case (``test_cfr.test_crest_factor``). The crest-factor target of the
block is measured at the top level on NR OFDM carriers, as the test plan describes.

Wide-mode tests
~~~~~~~~~~~~~~~

The bench also holds a wide pair (two lanes built with ``WIDE_MODE`` = 1 and joined by their
links) and compares both lanes' outputs, the sideband and channel 2k's skipped count with
``cfr_model.py`` run on the combined sequence. While the narrow tests run, lane 1 of the pair
is held narrow and takes the same stimulus as the narrow build, and every output bit of the two
must agree. The wide tests (``test_cfr_wide``) cover:

- isolated peaks at even and odd samples, and every half-window from 1 to 8 with equal and
  nearly equal maxima at distances 1 to 10 across the lanes;
- neighbours of equal envelope and different phase within a beat and across beats;
- written pulses of both stages applied to peaks of both parities;
- four overlapping pulses and a fifth peak at q + 61 to q + 64, from both parities of q, in
  each stage, with the skipped count read after every case;
- peaks on three successive even samples and on alternating lanes, in both stages at once;
- random settings and traffic with gap beats and resets, dense peaks with skips in both lanes,
  and a flush with peaks and pulses in flight;
- the pulse of stage 1 written one tap at a time under a tone, with the completing write 28 to
  45 beats after a peak, where each tap of each pulse may take its old or new value (a pulse
  takes its taps up to 42 beats after its peak);
- the crest-factor case of the narrow bench at two samples per beat (7.83 dB, as in narrow
  mode).

The bound checker follows the mode. In wide mode it checks the latency of 58 cycles and the
main-path delay of 21, that a stage finds at most one peak per beat, that the excess path
serves the lane of the peak, and the allocation and skips against a shadow of the rule in
samples.
