Observation path
================

The observation path is shared by all channels. ``hdp_cap`` switches the observation receiver to one
transmitter and records its reference tap and its observation into two 4096-word memories.
``hdp_align`` finds the loop delay and gain of that capture and replays the aligned samples.
``hdp_corr`` builds the basis on the replayed samples and accumulates the correlations that the solver
asks for, one pass at a time. Only one job of one channel uses the memories at any time, because the
sequencer grants the capture buffer to one channel and runs its jobs in order.

All integer arithmetic below is exact unless a rounding is named. ``floor(v / 2^s)`` is an arithmetic
right shift, ``sat_w(v)`` clamps v to the w-bit signed range, and ``round`` means floor after adding
half. Samples use full scale 1.0 = 2^15 (reference, stream) or 2^13 (observation ADC).

Capture
-------

A CAPTURE job of channel ``ch`` with length L (64 to 3956, or 3960 in a build without cross terms)
runs in four steps.

1. Switch. When ``orx_en`` is high and ``orx_sel`` equals ``ch``, nothing is switched and the capture
   goes straight to the trigger. In a build with wide mode ``orx_wide`` must also match the mode of
   ``ch``, and no mode change of the selected pair may have occurred since the last switch (see the
   receiver switch below). Otherwise ``orx_sel`` becomes ``ch`` and ``orx_en`` becomes 1 in the cycle
   after the job is accepted, and the capture waits SETTLE cycles of that channel. A switch that
   involves wide mode adds one cycle with ``orx_en`` low ahead of this. ``orx_sel`` and
   ``orx_en`` then keep their value after the job, so a second capture of the same channel needs no
   switch. A capture that ends (abort or power-limit trip) while it waits for settling sets
   ``orx_en`` to 0, so the next capture switches and settles again. Reset clears both.
2. Trigger. With ``trig = now`` the window starts in the first cycle after the switch step. With
   ``trig = tdd_on`` it starts in the first cycle whose reference tap sample carries ``tdd = 1``. When no
   such sample is seen within WAIT_TIMEOUT cycles the job ends with TIMEOUT. The first cycle of the
   window is called c0.
3. Recording. The window holds W = L + 140 words (L + 136 in a build without cross terms). With D
   the channel's LOOP_DELAY,

   * ``ref[a]`` is the reference tap sample ``{q, i}`` of cycle c0 + a, for a = 0 .. W-1. A gap in
     the transmit input is recorded as the zero sample it became.
   * ``obs[a]`` is the observation sample of cycle c0 + a + D, with I and Q sign-extended from 14 to
     16 bits.

4. Completion. The job ends with OK after the last observation word is written, and the buffer then
   holds a valid capture of ``ch`` with length L.

The capture is aborted with CAPTURE_ABORT, and the buffer holds no valid capture, when any of the
following is seen between the acceptance of the job and its completion:

* an observation cycle of the window (c0 + D to c0 + D + W - 1) with ``tvalid`` low,
* an observation sample of the window whose ``tdest`` differs from ``ch``,
* a reference sample of the window (c0 to c0 + W - 1) with ``tdd`` low,
* ``plim_trip`` of ``ch`` high in any cycle.

A trip also puts the channel in FAULT, so the sequencer completes that command with FAULT, whatever
status hdp_cap gives.

An ``abort`` from the sequencer ends the job at once with FAULT. Observation samples outside the
window are dropped. ``s_axis_obs_tready`` is low in every cycle with ``rst_n`` low and high from the cycle after the
first clock edge that samples ``rst_n`` high.
The buffer is invalid from the acceptance of any CAPTURE job until that job completes with OK.

Wide mode
~~~~~~~~~

A capture of a wide transmitter (channel 2k while pair k is wide) runs the same four steps at two
samples per beat. CAPTURE len, the margin, LOOP_DELAY D and the window all count samples of the
transmitter, so the W = L + 140 samples of the window (L + 136 without cross terms) take W/2 beats.
The sequencer refuses an odd L in wide mode. Beat t carries samples 2t and 2t+1 of the transmitter:
the reference taps of lanes 2k and 2k+1, and the low half ([27:0]) and the high half ([55:28]) of
``s_axis_obs_tdata``.

We keep each capture memory as two 2048 x 39 macros behind the RAM wrapper, and in both modes one
macro (bank 0) holds the even sample indices and the other (bank 1) the odd ones. Sample a is word
floor(a / 2) of bank a mod 2. A narrow capture writes one bank per cycle. A wide capture writes both
banks of both memories in every beat, so it needs no extra macro. The alignment read port and the
register window read one sample per cycle at any index, and the window shows sample a at word a in
both modes.

The trigger works on beats. ``trig = now`` starts the window in the first beat after the switch step,
and ``trig = tdd_on`` in the first beat whose reference carries lane 2k's TDD flag. Lane 2k+1's flag
is not read. ``ref[0]`` is therefore always an even sample, and with c0 the first beat of the window,

* ``ref[a]`` is sample 2 c0 + a of the reference,
* ``obs[a]`` is sample 2 c0 + a + D of the observation.

The beats that fill word j of each bank are these:

==========================  ==================================  ==================================
Memory                      Bank 0, word j                      Bank 1, word j
==========================  ==================================  ==================================
ref                         lane 2k of beat c0 + j              lane 2k+1 of beat c0 + j
obs, D even                 low half of beat c0 + D/2 + j       high half of beat c0 + D/2 + j
obs, D odd                  high half of beat c0 + (D-1)/2 + j  low half of beat c0 + (D+1)/2 + j
==========================  ==================================  ==================================

An odd D starts the observation window in the high half of a beat, so the unit swaps the halves
into the banks. In one beat the high half goes to bank 0 at word j and the low half to bank 1 at
word j - 1. The observation then spans W/2 + 1 beats. The first of them contributes only its high
half (``obs[0]``) and the last only its low half (``obs[W-1]``). The job ends with OK in the cycle
after that last beat.

The aborts are those of narrow mode, taken per beat:

* a beat that holds a sample of the observation window, the two partial beats of an odd D included,
  with ``tvalid`` low or a ``tdest`` other than 2k,
* a reference beat of the window whose lane 2k TDD flag is low,
* ``plim_trip`` of channel 2k in any cycle.

The second write port costs registers only: the write data of bank 1 of both memories, the word
address of bank 1 of the observation memory and the mode, swap and mode-change flags. Synthesis of
hdp_cap alone (four channels, slow corner, through its unit harness) gave these figures.

=========================  ===========  ===========  ==============
Build                      Cells        Registers    Area (um²)
=========================  ===========  ===========  ==============
``WIDE_MODE`` = 0          1,213        258          13,572
``WIDE_MODE`` = 1          1,562        334          13,616
=========================  ===========  ===========  ==============

Both builds hold the same four 2048 x 39 macros (13,415 um²).

Receiver switch
~~~~~~~~~~~~~~~

``orx_sel`` names channel 2k for a wide capture, and ``orx_wide`` is high while the switch position
of a wide capture is selected. Both change only at the edge that accepts a job. A capture switches
when any of the following holds at its acceptance:

* ``orx_en`` is low,
* ``orx_sel`` differs from ``ch``,
* ``orx_wide`` differs from the mode of ``ch``,
* an accepted WIDE_MODE change of the pair that ``orx_sel`` names has occurred since the last switch.

The unit sees the mode change as the pair's flush pulse in the cycle after the accepted write, and a
pulse in the cycle of the acceptance counts. A second capture of the same transmitter in the same mode
does not switch, and a change of the other pair's mode does not cause a switch.

A switch between two narrow positions (``orx_wide`` low before and after, and no mode change of the
selected pair) keeps the release timing of step 1, so a narrow-only system sees exactly the narrow
sequence. Every other switch takes the receiver through one cycle with ``orx_en`` low, so that it
changes rate while it is off. With the job accepted in cycle A and S the SETTLE of the captured
channel:

===============================  ==================  ==================  ====================
Switch                           orx_en low          orx_en high from    First window cycle
===============================  ==================  ==================  ====================
between narrow positions         none                A+1                 A+1+S
involving wide mode              A+1                 A+2                 A+2+S
===============================  ==================  ==================  ====================

``orx_sel`` and ``orx_wide`` take their new value in cycle A+1 in both cases. A capture that ends
while the receiver is off or settling (a trip or an abort) leaves ``orx_en`` low, as in narrow mode.
Reset clears ``orx_wide`` with ``orx_sel`` and ``orx_en``.

=================  =========  ============================================================
Port               Width      Use
=================  =========  ============================================================
s_axis_obs_tdata   56         two samples per beat, earlier sample in [27:0], 28 bits in a
                              build without wide mode
orx_wide           1          the observation receiver delivers two samples per beat
=================  =========  ============================================================

Memory layout
~~~~~~~~~~~~~

The analysis region is a = A0 .. A0 + L - 1 with A0 = 68 (65 search lags and three Farrow or memory
taps in front). Analysis index n refers to address A0 + n in both memories, so n = 0 is the first
sample the fit uses. Reading ``obs`` at lag d means address A0 + n + d, so a loop delay of exactly
LOOP_DELAY cycles appears as d = 0. The margins give every lag of -65 .. +65, three samples before
n = 0 and two after n = L - 1 a word inside the window.

A build with cross terms needs three more samples in front, for the largest lag of a cross term
(l = +3 on top of memory tap M - 1), and one more after n = L - 1, for the lead (l = -1). Its
analysis region therefore starts at A0 = 71, and the window of L + 140 words leaves the same 65 lags
on each side.

Register window
~~~~~~~~~~~~~~~

The window reads word ``a`` of the reference memory at window word address ``a`` and of the
observation memory at ``0x1000 + a``. Observation words read back sign-extended. A window read
completes with ``err = 1`` and ``rdata = 0`` when a capture job is running, when an alignment or
solver job is running (``buffer_in_use``), or when the alignment read port is active in that cycle.
Otherwise ``ack`` follows the request after three cycles.

Delay search
------------

An ALIGN job of channel ``ch`` with window ``win`` (1 to 64) needs a valid capture of ``ch``, else it
completes with NO_CAPTURE. The correlation length is Nc = ALIGN_CORR_LEN, replaced by L when it is zero
or larger than L. The squared envelopes are scaled to at most 2^15:

* ``ex(n) = floor((xi^2 + xq^2) / 2^16)`` from ``ref[A0 + n]``,
* ``ey(n) = floor((yi^2 + yq^2) / 2^12)`` from ``obs[A0 + n]``.

For every lag d from -(win+1) to win+1 the unit forms, with sums over n = 0 .. Nc-1,

* ``Sx = sum ex(n)``, ``Sxx = sum ex(n)^2``,
* ``Sy(d) = sum ey(n+d)``, ``Syy(d) = sum ey(n+d)^2``, ``Sxy(d) = sum ex(n) ey(n+d)``,
* ``V = Nc Sxx - Sx^2``, ``B(d) = Nc Syy(d) - Sy(d)^2``, ``A(d) = Nc Sxy(d) - Sx Sy(d)``.

A(d) is the mean-removed covariance and the normalised correlation is A / sqrt(V B). All three are
exact integers. Peak selection compares the normalised values through a short float form with a 16-bit
mantissa, so that no divide and no 170-bit product is needed. For an integer X > 0, ``nf(X) = (m, e)``
with e = bitlength(X) - 16 and m = floor(X / 2^e) (a left shift when e < 0), so 2^15 <= m < 2^16.
``sq(m) = floor(m^2 / 2^16)`` with its exponent raised by 16.

* A lag is a candidate when A(d) > 0 and B(d) > 0.
* Lags are visited from -(win+1) upwards. The first candidate becomes the best lag. A later candidate
  i replaces the best lag j only when ``sq(ma_i) mb_j 2^(2 ea_i + eb_j)`` is strictly larger than
  ``sq(ma_j) mb_i 2^(2 ea_j + eb_i)``, with (ma, ea) = nf(A) and (mb, eb) = nf(B). Ties keep the lower
  lag.

The job completes with ALIGN_RANGE when V = 0, when there is no candidate, when the best lag is -(win+1)
or win+1, or when the peak is below ALIGN_MIN_PEAK (p, binary32). The peak test passes when p is
negative, zero or below 2^-63 (biased exponent under 64). Otherwise mp = 2^15 + floor(fraction / 2^8)
and ep = biased exponent - 142, and the test passes when

  ``sq(ma) 2^(2 ea + 16) >= sq(mp) floor(mv mb / 2^16) 2^(2 ep + ev + eb + 32)``

with (mv, ev) = nf(V) and ma, mb of the best lag. The reset value of ALIGN_MIN_PEAK is 0.5.

Fractional delay
----------------

The fraction is found in two steps. A coarse value comes from the envelope covariances around the
best lag, and rounds of three probe passes over the complex signals then refine it. The envelope
parabola alone is biased for band-limited signals and noisy over 256 samples. On the closed-loop PA its
error reached 46/256 sample, which raised EP by up to 294 times (see the measured figures below).

Coarse fraction. With c- = A(d-1), c0 = A(d) and c+ = A(d+1) of the best lag d, num = c+ - c- and
den = 2 (2 c0 - c- - c+). In 1/256 of a sample, ``mu0 = 0`` when den <= 0, else
``mu0 = sign(num) floor(|num| 256 / den)`` clamped to -128 .. 128.

Probes. A probe round has a centre c and the first round is centred on mu0. For each probe fraction
p in c - 32, c and c + 32, in this order, the unit loads the Farrow weights of p and makes one pass
over n = 0 .. Nc-1 with y = obs[A0 + n + d]. With x_p the reference filtered with the weights of p,
the pass forms

* ``C(p) = sum x_p(n) conj(y)`` as in the gain pass below,
* ``E = sum yi^2 + yq^2``,
* ``S(p) = sum xi^2 + xq^2`` of x_p,

over every sample, whatever EP_PEAK holds, and the residual ``J(p) = S(p) E - |C(p)|^2``. J(p) is
E times the error energy that is left after the best complex gain, so it is never negative, and near
its minimum it is a parabola in p.

Vertex. With J-, J0 and J+ of the three probes of a round, ``num = J- - J+`` and
``den = J- + J+ - 2 J0``. The round gives the fraction m as follows.

* When den <= 0, m is the probe of least residual. J0 wins a tie, then J- wins over J+.
* Otherwise both are cut by one shift ``s = max(0, bitlength(|num| OR den) - 58)`` to
  ``n' = floor(|num| / 2^s)`` and ``d' = floor(den / 2^s)``. The offset is 32 when d' = 0, else
  ``min(floor((32 n' + d') / (2 d')), 32)``, which rounds the vertex 16 num / den.
* ``m = c + sign(num) offset``.

Repeated rounds. A round whose m lies on an outer probe (m = c - 32 or m = c + 32) may have its
minimum beyond that probe, so we probe again around it. With c' = m clamped to -128 .. 128, the unit
starts a new round centred on c' when both of the following hold:

* c' differs from c,
* fewer than five rounds have run.

The new round makes all three passes again, c' included. Otherwise the job keeps the m of the last
round as mu. This holds for every way m can reach an outer probe: a side probe of least residual
when den <= 0, d' = 0, and an offset of 32, rounded or clamped. Every probe and mu therefore lie in
-160 .. 160, and up to four repeats cover the whole of it from mu0 = 0.

On the closed loop the coarse fraction of a 1,024-sample capture can miss the best delay by up to
78/256. A single round left all but 32/256 of such a miss in the fraction, and the EP of the capture
was then 9 to 82 times its least EP, enough for VERIFY to roll back a good refit.

The aligned reference is x_al(n) = x(n - mu/256). All quotients come from the restoring divider,
which the coarse fraction, the vertex and the gain share. The residual products use the search
multiplier, which is idle by then.

Farrow weights
~~~~~~~~~~~~~~

When mu >= 0 the base is b = n and U = mu, otherwise b = n + 1 and U = mu + 256, so U is 0 .. 255 for
every fraction of -160 .. 160, probes included. The
four cubic Lagrange weights, Q14 (one = 2^14), for the samples x(b+1), x(b), x(b-1), x(b-2) are

* ``t_m1 = U (U-256) (U-512)``, ``w_m1 = floor(-t_m1 * 10923 / 2^26)``,
* ``t_0 = (U+256) (U-256) (U-512)``, ``w_0 = floor(t_0 / 2^11)``,
* ``t_1 = (U+256) U (U-512)``, ``w_1 = floor(-t_1 / 2^11)``,
* ``t_2 = (U+256) U (U-256)``, ``w_2 = floor(t_2 * 10923 / 2^26)``.

10923 is 2^16 / 6 rounded. The weights are computed once per probe and once for mu, and the filter
applies them to every sample, so the Farrow polynomial in U is never evaluated per sample:

  ``x_al = sat18(floor((w_m1 x(b+1) + w_0 x(b) + w_1 x(b-1) + w_2 x(b-2) + 2^13) / 2^14))``

for I and Q separately. The replica output r goes through the same filter and gives r_al.

Complex gain
------------

With the lag d and the weights of mu fixed, one more pass over the whole capture, n = 0 .. L-1, forms,
with y = obs[A0 + n + d] in ADC units and x_al in stream units,

* ``C = sum x_al(n) conj(y)`` (re = xi yi + xq yq, im = xq yi - xi yq),
* ``E = sum yi^2 + yq^2``.

Both sums leave out exactly the samples that a LANE_EP sum over the same L samples leaves out (see EP
peaks). Sample n is left out when any m = n - 2 .. n + 2 with 0 <= m < L has
``xi^2 + xq^2 > EP_PEAK^2``, with x = x_al(m) as the 18-bit stream value and EP_PEAK as a 16-bit
unsigned integer. The comparison is exact, and EP_PEAK of 0x8000 or more leaves out nothing. The gain
pass runs over the capture length and not over Nc for the same reason, because the gain then
minimises the error over exactly the samples that EP sums. EP_PEAK is read for every sample, so a
write during the pass applies to the samples that follow it.

The job completes with ALIGN_RANGE when E = 0, which includes a capture whose every sample is left
out. Otherwise each part of the gain is
``g = sign(C) min(floor((|C| 2^11 + E) / (2 E)), 2^17 - 1)``, the rounded quotient as an 18-bit
signed value with one = 2^10 in stream-per-ADC units. A truncated gain added about 5% to the EP of a
converged channel. Because the ADC full scale is a quarter of the stream full scale, g = 4 x 2^10
when the observation equals the reference in full-scale units. The aligned observation is

  ``y~(n) = sat18(round((g y(n + d)) / 2^10))`` with re = gr yi - gi yq and im = gr yq + gi yi.

The job then stores d, mu, the weights and g with the buffer and completes with OK. A new capture
invalidates them, and the stream still runs but carries no meaning.

Stream
------

The stream carries stream index i = n + 3 (n + 6 with cross terms), so a request with ``start`` s
and ``count`` c returns the samples n = s - 3 .. s - 3 + c - 1 (n = s - 6 .. s - 6 + c - 1) in order,
one per cycle, with ``last`` on the final one. Each
sample carries x_al(n), r_al(n) and y~(n), 18-bit signed, Q15. The replica is fed with the unshifted
reference from eight samples before the first one needed, so its memory taps hold real samples. The
replica has the latency of the actuator's polynomial stage, 18 cycles with cross terms and 17
without, and the observation is read that much later. A new
request is accepted (``ready``) once the reads of the previous one have finished, and the samples of
both follow one another. The replica runs with the tables the solver wrote through ``tbl_wr`` with
``replica = 1``.

The alignment engine reports ``busy`` from the acceptance of a stream request until its last read,
as it does during an ALIGN job, because the stream reads the capture memories. The capture window is
refused meanwhile. ``abort`` acts only on an ALIGN job. A stream always runs to its end, and the
solver waits for the pass that started it before it ends an aborted job, so the capture buffer lease
is never released while a stream reads.

Basis and accumulation
----------------------

A pass of ``count`` samples asks the stream for s = 4 - M and c = count + M - 1, so the first M - 1
samples only fill the memory taps and the sums run over n = 0 .. count-1. hdp_corr counts the
samples it receives and ends the pass on the c-th one, or on ``last`` should that come first, so a
stream that does not mark its end cannot hold the correlator. The basis signal is
s = x_al when ``basis_on_x`` is set, else y~.

In a build with cross terms the pass asks for c = count + M + 3 samples from the same s, that is
n = 1 - M - 3 .. count. The first M + 2 samples only fill the taps, and the last one (n = count) is
the lead, which feeds the envelope of the cross columns and is not summed. The sums still run over
n = 0 .. count-1, and the last summed sample carries the end of the pass. A ``last`` that comes
earlier ends the pass on that sample.

Envelope and polynomials
~~~~~~~~~~~~~~~~~~~~~~~~

``hdp_mag`` with 64 nodes takes s saturated to 16 bits per component and gives index and frac. With
R = 4096 index + frac, ``r15 = floor((R * 266305 + 2^20) / 2^21)``, so r15 = 32768 at full scale and
``r = r15 / 2^15 = min(|s|, 1)`` to within the envelope error. The orthogonal polynomials

  ``q_k(r) = sum over l = 1..k of c(k,l) r^(l-1)``, ``c(k,l) = (-1)^(l+k) (k+l)! / ((l-1)! (l+1)! (k-l)!)``

are evaluated by Horner in Q16. With h = c(k,k) 2^16, for l = k-1 down to 1,
``h = floor(h r15 / 2^15) + c(k,l) 2^16``, and q_k = h. The coefficients are integers of at most
13,860 in magnitude (order 7), so h fits 32 bits.

=====  ==========================================
k      c(k,1) .. c(k,k)
=====  ==========================================
1      1
2      -3, 4
3      6, -20, 15
4      -10, 60, -105, 56
5      15, -140, 420, -504, 210
6      -21, 280, -1260, 2520, -2310, 792
7      28, -504, 3150, -9240, 13860, -10296, 3003
=====  ==========================================

The basis is ``psi_k(n) = sat18(floor((s(n) q_k + 2^15) / 2^16))`` per component, in Q15, and
``psi_j(n) = psi_k(n - m)`` with j = (k-1) M + m. Because ``r |q_k(r)| <= 1`` on [0, 1] and q_k(1) = 1,
every psi_k is bounded by ``|s|``, so the block shift of every order is zero and psi keeps the sample
format.

Cross columns
~~~~~~~~~~~~~

A pass carries the pairing of its job. The enabled terms are numbered e = 0, 1, .. in the order of
their term index j, and order k = 2 .. K of the e-th enabled term (delay d, offset l) is basis column
j' = K M + e (K - 1) + k - 2. Column j' is

  ``chi_j'(n) = sat18(floor((s(n - d) q_k(n - d - l) + 2^(15 + t_k)) / 2^(16 + t_k)))``

per component, where q_k(n - d - l) is the Q16 Horner value above on the envelope of
s(n - d - l), the same value that psi uses for that sample. The order k = 1 is left out, because
s(n - d) is the memory column of tap d. A column above the last enabled term is never asked for.

At r = 0, ``|q_k|`` reaches k (k + 1) / 2, which is 28 at order 7, while ``|s|`` is at most about one. Each
order therefore gets its own shift t_k, the least t with 2^t >= k (k + 1) / 2, which keeps the column
within ``|s|`` and in the 18-bit format:

=====  ===  ===  ===  ===  ===  ===
k      2    3    4    5    6    7
t_k    2    3    4    4    5    5
=====  ===  ===  ===  ===  ===  ===

The shift is undone exactly in the float conversion below, so the solver sees the sums of the
unscaled columns ``s(n - d) q_k(|s(n - d - l)|)`` and its coefficients keep the meaning of the interface
specification.

The lead makes the basis of sample n wait until n + 1 has been enveloped. In a build with cross
terms the memory columns, x_al, r_al, y~, the flags and the EP verdict of sample n therefore leave
the basis one cycle later than the envelope of the same sample, which is exact because the samples of
a pass arrive back to back.

Lanes
~~~~~

Each of the four lanes takes one operation per pass. With a = psi_a(n) and b = psi_b(n):

=========  ===========================================  ===========================================
Operation  re term per sample                           im term per sample
=========  ===========================================  ===========================================
LANE_R     ar br + ai bi                                ar bi - ai br
LANE_P     ar ti + ai tq, t = r_al(n)                   ar tq - ai ti
LANE_EP    floor((ei^2 + eq^2) / 4), e = x_al - y~      xi^2 + xq^2, x = x_al(n)
           (0 for a sample left out)                    (0 for a sample left out)
LANE_OFF   0                                            0
=========  ===========================================  ===========================================

The terms are added exactly into 48-bit signed accumulators. A term is below 2^35 and count is at most
3960, so no sum can overflow. The block shift S is 2 for the re part of LANE_EP. For LANE_R it is
t_a + t_b, and for LANE_P it is t_a, where t is the shift of a cross column and zero for a memory
column. Both parts of a sum take the same S except for LANE_EP, whose im part has S = 0.

EP peaks
~~~~~~~~

A LANE_EP sum leaves out sample n when any summed sample m = n - 2 .. n + 2 (with 0 <= m < count) has
``xi^2 + xq^2 > EP_PEAK^2``, with x = x_al(m) as the 18-bit stream value and EP_PEAK as a 16-bit
unsigned integer. The comparison is exact. Warm-up samples and samples beyond count - 1 are never
peaks. When EP_PEAK is 0x8000 or more, no sample is left out, even one whose x_al lies beyond full
scale. EP_PEAK 0 leaves out every sample within two of a summed sample that is not zero. The other lane
operations and LMS passes ignore EP_PEAK. The gain pass of ALIGN leaves out the same samples of the
whole capture (see Complex gain).

We flag peaks at the head of the basis pipeline and hold the last four flags, so the verdict for
sample n is ready once the flag of n + 2 is known, six cycles after n entered. It then travels beside
the basis to the lanes, and a lane whose operation is LANE_EP loads zero operands for a sample that
is left out. The basis takes longer than those six cycles at every order, so no pass takes a cycle
more. EP_PEAK is read for every sample, so a write during a pass applies to the samples that follow
it.

The window counts cycles rather than samples. This is exact because the samples of a pass arrive
back to back and the next pass starts at least 25 cycles later, and the bound checker asserts both.

Float results
~~~~~~~~~~~~~

At the end of a pass every accumulator Acc is converted to the binary32 value nearest to
Acc 2^(S - 30), ties to even, so a result is the mathematical sum with samples in full-scale units.
Zero converts to +0.0. No sum can overflow, underflow or become subnormal. ``done`` pulses once per pass
with the four results, in the order the passes were accepted.

LMS passes
~~~~~~~~~~

A pass with ``lms`` set feeds table adaptation. It builds no basis and forms no sums. With ``first`` n0
and ``count`` c it asks the stream for s = n0 + 3 and c samples, with no warm-up. Every sample is pushed
on ``sample_valid`` and ``sample`` ten cycles after it arrives, in analysis order and one per cycle. The
push holds x = x_al(n), e = x_al(n) - y~(n) per component (19 bits, exact), and the node and fraction of
x_al(n) from a separate hdp_mag with ``LUT_NODES`` nodes, on x_al saturated to 16 bits per component as
the gain table indexes its input. ``done`` pulses one cycle after the last push, and the four results
are zero. An LMS pass takes a pass slot and is accepted under the same rule as a correlation pass, so
two passes of either kind can be in flight. Because the push path is shorter than the basis and lane
pipeline, the bound checker asserts that ``done`` still follows the order of acceptance.

===================================================  ======
LMS pass (16, 32 and 64 nodes)                       Cycles
===================================================  ======
Acceptance to the first push                         42
Acceptance to ``done``, count 16                     58
Passes of 16 back to back, acceptance to acceptance  48
Sweep of 64 passes of 16 (1,024 samples)             3,082
===================================================  ======

Throughput
~~~~~~~~~~

A pass needs count + M - 1 stream samples. The stream of each pass starts with 25 warm-up reads
(eight samples of history and the replica latency), so a pass occupies count + M + 32 cycles. With
cross terms a pass needs count + M + 3 samples and 26 warm-up reads, so it occupies count + M + 37
cycles. A new
pass is accepted as soon as the last stream sample of the previous one has arrived, while that pass is
still in the basis and lane pipeline, so only the stream start-up lies between passes.

The delay search reads the capture once per group of eight lags. Each group needs Nc + 7 reads, and
the peak logic evaluates the finished group while the next one is read. A group starts right behind
the previous one when the peak logic is idle at the last read of that group. Otherwise it waits until
the peak logic has taken the previous sums, so that no sums are overwritten for a short Nc.

After the search, ALIGN makes one to five probe rounds of three passes of Nc + 25 reads, each pass
followed by about 40 cycles of residual products, and one gain pass of L + 25 reads. Each pass starts
five cycles after its weights are loaded, and the repeat decision of a round takes one cycle. Only a
capture whose fraction lands on an outer probe pays for the repeated rounds. The two products of each sum are added in a register stage ahead of the accumulators,
because a three-operand add into the 48-bit sums was the latest path of the four-channel build. That
stage costs one cycle per pass.

The gain pass flags the peaks of x_al as its samples leave the Farrow filter, and C and E take the
products of sample n three cycles after S does, once the flag of n + 2 is known. The verdict needs no
cycle per sample, but the sums of every probe and gain pass are ready three cycles later, which adds
12 cycles to an ALIGN of one probe round. The window counts cycles, which is exact because the reads
of a pass never pause and passes lie far apart, and the bound checker asserts both.

After an abort, ALIGN is not ready again until the reads of the aborted job have left the pipeline
(eight cycles).

Measured cycle counts
~~~~~~~~~~~~~~~~~~~~~

The unit bench measures these figures, from acceptance to ``done``, at order 5 and depth 3 without
cross terms.

==========================================================  ==============  ==========
Job                                                         Measured        Budget
==========================================================  ==============  ==========
ALIGN, win 64 (131 lags), Nc 256, L 1024                    6,661           7,000
Repeated probe round, Nc 256                                974 to 988      1,100
34 passes of count 1024, back to back                       36,001          37,000
One pass of count 1024 (mean over the 34)                   1,059           about 1,050
==========================================================  ==============  ==========

The ALIGN figure varies by a few cycles with the data, because the search multiplier skips zero
16-bit chunks of its operands. The probes and the gain pass over the whole capture added 1,729 cycles
to the 4,915 of the envelope fraction alone, the stage ahead of the gain sums four more, the
repeat decision one more and the peak window of the gain pass twelve more.
``test_align_probe_rounds`` measures the repeated rounds, at win 8 and L 256, against captures of one
round. One polynomial round of 1,024 samples took at most 56,692 cycles from CAPTURE to commit-ready
in ``test_adapt.test_three_rounds`` (``make test``), within the 60,000 of the adaptation-time
target. That test polls the completion FIFO every 32 cycles, so it did not resolve the four cycles of
the sum stage. Nor did it resolve the peak window of the gain pass, which adds 12 cycles to an ALIGN
of one probe round and 9 to each repeated round, and the design with it took at most 56,692 cycles
again.

Precision of the cross columns
------------------------------

The order shift t_k keeps a cross column inside the 18-bit format at every envelope, so the column
gives up t_k bits of resolution against a memory column. We measured what this costs the fit on the
stimulus of the top-level pairing test. Its samples are independent, with an envelope uniform on
[0, 0.97], and pass through the PA model with memory taps (1, 0.3 - 0.15j, 0.12 + 0.08j). The fits
use 512 samples, lambda 2^-20 and the pairing d = 0 with l = +1 and l = -1 (n = 23). Each fit is
compared with lstsq on the double-precision basis of the same y~, built from the exact envelope and
polynomials.

On the capture that the bench aligns, the stored words of tap 0 and of the first cross term are
these:

=========================  =====  ==================================  ===================
Columns                    Shift  rms in LSB (bits)                   Peak, of 131,071
=========================  =====  ==================================  ===================
psi_1 to psi_5             0      15,287 to 9,166 (13.9 to 13.2)      29,532 to 16,171
chi of order 2             2      6,088 (12.6)                        18,237
chi of order 3             3      3,826 (11.9)                        17,499
chi of orders 4 and 5      4      2,194 and 2,399 (11.1 and 11.2)     13,791 and 19,271
=========================  =====  ==================================  ===================

A cross column therefore keeps 11 to 12.6 significant bits, against 13.2 to 13.9 for a memory
column. Its peak stays below 15% of the format, because t_k is sized for ``|s| = 1`` at a neighbour
envelope of zero, which the signal does not reach together, and the format keeps two bits above full
scale.

The fits below give the distance of the coefficients from lstsq on the double-precision basis, and
the distance of the fitted output (the double-precision basis times the coefficients) from that of
lstsq. The first two rows use the correlator's binary32 sums and the model's equilibrated solve. The
other rows are model fits of four more captures of the same stimulus, of captures whose envelope
reaches only 0.8 (so that the memory columns alone reach a similar condition number), and of
band-limited 16-QAM at eight samples per symbol.

==============================================  ==  ================  =================  =================
Fit                                             n   Condition number  Coefficients       Output
==============================================  ==  ================  =================  =================
Correlator sums, memory columns                 15  35                7.3e-6             \-
Correlator sums, with the cross columns         23  1,366             3.2e-5             \-
Model, memory columns                           15  27 and 26         3.9e-6 and 7.9e-6  1.7e-6 and 2.3e-6
Model, with the cross columns                   23  603 to 1,917      5.3e-5 to 3.2e-4   7.6e-6 to 3.0e-5
Same, cross columns unshifted                   23  603 to 1,917      7.6e-6 to 3.7e-5   2.3e-6 to 4.6e-6
Same, unshifted and saturated to 18 bits        23  603 to 1,917      7.1e-3 to 1.5e-2   1.6e-3 to 3.1e-3
Model, memory columns, envelope up to 0.8       15  2,407 and 4,419   1.7e-4 and 2.5e-4  6.7e-6 and 8.2e-6
16-QAM, memory columns                          15  8.3e8 and 1.4e9   1.2e-3 and 1.5e-3  1.9e-6 and 2.2e-6
16-QAM, with the cross columns                  23  9.9e9 and 2.4e10  1.5e-2 and 2.1e-2  1.2e-5 and 1.7e-5
16-QAM, cross columns unshifted                 23  9.9e9 and 2.4e10  1.8e-3 and 2.4e-3  2.9e-6 and 3.6e-6
==============================================  ==  ================  =================  =================

We draw these conclusions:

* The shifts cost precision. The cross-term fits lie 2 to 11 times further from lstsq than they
  would with unshifted columns.
* On the pairing stimulus that cost is at most 3.2e-4, a third of the 1e-3 that the requirement
  allows, and a memory-only fit of similar condition number lies as far from lstsq. The cross-term
  fit is therefore not worse than the memory-only fit at the same conditioning, and we keep the
  fixed shifts.
* The pairing check at the top level forms its reference cross columns at Q15 without a shift and
  saturates them to 18 bits, as in the sixth row. With independent neighbours, ``|q_4|`` and
  ``|q_5|`` reach 10 and 15 where the neighbour envelope is small, so values up to 14.5 are clamped
  at 4.0 (0.4 to 0.7% of the cross values on these captures). That reference lies 7e-3 to 1.5e-2
  from lstsq on the double-precision basis, so a miss of a few 1e-3 against it says nothing about
  the correlator.

On 16-QAM the envelope of a neighbour follows the sample's own, so a cross column with d = 0 and
l = +1 or -1 stays within ``|s|`` and the shift discards bits that the values do not need. There the
cross-term coefficients lie about ten times further from lstsq than the memory-only ones, while the
unshifted columns would match them. Those captures are far outside the well-conditioned range of the
requirement, because such columns nearly repeat the memory columns of tap 0, and the fitted output
still lies within 1.7e-5 of that of lstsq. A scale per column chosen from the data would recover
those bits. We have not built it.

``make test`` measures every figure here in ``dv/unit/obs_xt`` (``test_cross_fit_precision``). The
test runs all 299 R and P sums of the n = 23 problem through the correlator, checks them bit for bit
against the model and requires both correlator fits to lie within 1e-3 of lstsq on the
double-precision basis. The model rows are logged and not checked.

Error power accuracy
--------------------

We measured EP on the closed-loop PA of the top-level testbench with ``make test BENCHES=dv/top
ONLY=test_ep_accuracy`` (test ``ep_spread_steady_bank``, about 380,000 cycles and ten minutes of
simulation). Two rounds bring channel 2 up, the bank is then held, and 20
VERIFYs run at random intervals, followed by 10 more with the PA drive raised by 3.5%. After each
VERIFY the test reads the capture through the window and computes EP again in double precision from
the loop's own signals. The reference is the least EP over delay and complex gain, with the periodic
source delayed through its spectrum (best EP). The shares are differences between these EPs:

* delay: the ideal delay at the block's mu against the best delay, both with the least-squares gain,
* Farrow: the Farrow output at mu against the ideal delay at mu,
* gain: the block's rounded gain against the least-squares gain,
* EP lane: the floor of each squared error to a multiple of four against exact sums,
* converter: the ADC words against the PA output before the ADC.

The test requires in every capture a block EP within 1e-4 of the model's (relative), within 25% of
the best EP and at lag 0, and it requires the worse PA to have at least three times the steady
long-run EP. The before column is the same test on the design with the envelope fraction alone and a
truncated gain (16 VERIFYs). Its bring-up converged on a different bank, and its Farrow and gain
shares were taken at the refined fraction, so only the first two rows and the fraction row compare
directly. Shares are given as a fraction of the best EP.

=========================================  ==============================  ==========================
Steady bank, captures of 1,024              Before                          After
=========================================  ==============================  ==========================
Block EP, min to max (median)               4.9e-6 to 1.5e-3 (2.3e-5)       3.0e-6 to 8.7e-6 (4.5e-6)
Best EP of the same captures                3.5e-6 to 2.9e-5 (4.9e-6)       2.9e-6 to 8.7e-6 (4.3e-6)
Block EP over the best EP, mean (max)       +2,650% (294 times)             +1.8% (+16%)
mu against the best delay, in 1/256         -15 to +46                      -0.9 to +1.0
Delay share, mean                           \-                              +1.7%
Farrow share, mean                          -0.7%                           -0.9%
Gain share, mean                            +4.3%                           +1.5%
EP lane share, mean                         \-                              -0.6%
Converter share, mean                       +0.2%                           +0.5%
=========================================  ==============================  ==========================

The coarse fraction still misses the best delay by -25 to +9/256, which the probes remove. What is
left is the spread of the signal itself. The best EP of every window of the PA record (windows every
64 samples) shows it, and it comes mostly from the few samples beyond the PA's reach. Leaving out the
samples within two of a reference peak above the 0.1% CCDF amplitude removes most of it. The worse
PA has 4.4 times the steady long-run EP over all samples and 5.7 times without the peaks.
The block leaves these samples out of both EP sums (see EP peaks), with EP_PEAK at the 0.1% CCDF
amplitude. The block EPs in the first table were measured with every sample counted.

=========================================  ==============================  ==========================
Windows of the steady bank's record         All samples                     Without peaks
=========================================  ==============================  ==========================
Long-run EP                                 6.3e-6                          3.7e-6
1,024 samples, min to max (p95)             2.8e-6 to 3.2e-5 (3.0e-5)       2.7e-6 to 5.0e-6 (4.6e-6)
3,960 samples, min to max (p95)             3.2e-6 to 1.3e-5 (1.2e-5)       3.2e-6 to 4.1e-6 (4.1e-6)
Ratio of two separate 1,024 windows, p95    5.4                             1.4
Ratio of worse to steady windows, p5        1.0                             3.9
=========================================  ==============================  ==========================

With all samples no VERIFY_MARGIN and VERIFY_FLOOR pair keeps false rollbacks of the steady bank
under 5% and rolls back the worse PA in 95% of window pairs. The best pairs give about 6% and 87%
(margin 0.25 with floor 1e-5), or 7% and 92% (margin 1.0 with floor 2e-6). With captures of 3,960
samples, margin 0.25 with floor 1e-5 gives 0% and 86%. With the peaks left out, margin 1.0 and
floor 0 give 0% and 100%.

Checkers
--------

The bound checkers hold these properties in simulation:

* at most one channel holds the observation grant,
* an observation word is written only under the grant, with a valid sample whose tag equals the
  granted channel, and so is the second word of a wide beat,
* ``orx_sel`` and ``orx_wide`` hold while a capture runs, ``orx_sel`` names the captured channel
  throughout, and every capture write falls in a cycle with ``orx_en`` high and ``orx_wide`` equal
  to the mode of the capture,
* a wide capture writes only for an even channel, and only a wide capture writes a second
  observation word or swaps the halves,
* an alignment job reads only a valid buffer of its own channel,
* every read of the capture memories falls in a cycle with the alignment engine ``busy``,
* ``last`` comes exactly with the c-th sample of a pass, and no stream sample arrives outside a pass,
* stream and pass requests stay asserted until ``ready`` and their fields are stable meanwhile,
* ``done`` of a pass follows an accepted pass, one for one,
* an LMS pass pushes exactly one sample per requested sample, ten cycles after it arrives, nowhere
  else, and gives ``done`` one cycle after the last push, and dones follow the order of acceptance,
* ``s_axis_obs_tready`` is low in every cycle with ``rst_n`` low and high otherwise, but for the
  first cycle after a reset.
* the samples of a correlation pass arrive in consecutive cycles, and no stream sample follows the
  last one within four cycles,
* the EP peak verdict of every sample equals the peaks of its five-sample window, recomputed from
  x_al and EP_PEAK,
* a LANE_EP term of a left-out sample is zero in both parts,
* the reads of a gain pass follow one another without a pause until its last read or an abort, only
  the final gain pass leaves out peaks, and the samples of a gain pass start at least four cycles
  after those of any earlier pass,
* the peak verdict of every sample of the final gain pass equals the peaks of its five-sample window,
  recomputed from x_al and EP_PEAK, and a left-out sample adds nothing to C and E.

The grant and write properties are also proved by SymbiYosys (``formal/obs_grant.sby``) on the capture
controller with two channels and captures shorter than eight words. The two channels form one pair
whose mode and flush are free inputs, so the proof covers narrow and wide captures and mode changes
at any time. The ``prove`` task (PDR) proves them for every depth and the ``bmc`` task checks them to
depth 40.

Unit bench
----------

``dv/unit/obs`` runs hdp_cap, hdp_align, hdp_corr and the replica in a flat harness, with the job,
window, table-write and pass interfaces driven from Python. Its model (``obs_model.py``) follows this
note and takes the envelope and the table interpolation from the project's reference model. Every
stream sample and every pass result is compared bit for bit, and the pass results are also compared
with double-precision NumPy sums of the same basis. ``dv/unit/obs_k7m4`` repeats the alignment and
correlation tests and the EP window edges at order 7 and depth 4. ``test_obs_reset`` resets the
harness for one and for two cycles at every cycle of the last gain pass of an ALIGN, and for the first
edge alone at power-up, with the checkers on. After each reset it checks the reset state of the
alignment unit and that the next capture and ALIGN equal the model.

``dv/unit/obs_xt`` builds the harness with two cross terms and repeats the capture and alignment
tests and ``test_gain_window_edges`` on the larger window. ``test_cross_columns`` runs R and EP lanes over cross and memory columns
for three pairings (d = 0 with l = +1 and -1, d = 2 with l = +3 and d = 1 with l = +2, and one term
behind a disabled term 0) on both basis signals, bit for bit against the model, and checks the
squared norm of each cross column against the double-precision basis (2e-3). ``test_cross_target``
runs P lanes of cross columns against a loaded replica, and ``test_cross_pass_cycles`` times 75
passes of 1,024 samples, the passes of one ILA round at n = 23.

=================================  ===============================================================
Test                               Checks
=================================  ===============================================================
test_capture_tdd_trigger           trigger on the first tdd sample, both memories word for word,
                                   window refused during the capture
test_capture_aborts                observation gap, foreign tag and power-limit trip abort,
                                   ALIGN after an aborted capture gives NO_CAPTURE
test_align_integer_edges           delays 0 and +-win align, delay win + 1 gives ALIGN_RANGE
test_align_far_outside             delay 40 with win 4 gives ALIGN_RANGE, also with a high peak limit
test_align_fraction_and_gain       fractional delays within 1/128 sample, complex gain and phase against
                                   the true values
test_align_fraction_probes         fractions near half a sample, and probes without curvature
test_align_probe_rounds            wideband captures with coarse misses beyond 32/256, every probe
                                   fraction of every round against the model, mu within 4/256 of the
                                   true delay, cycles of a repeated round
test_align_zero_capture            zero observation and zero reference give ALIGN_RANGE
test_align_abort                   abort in the search, and the next ALIGN is not disturbed
test_reset_mid_capture             tready in and after reset, empty buffer, capture in the first
                                   cycle out of reset
test_corr_passes                   every lane operation, basis on y~ and on x_al, loaded replica
test_pass_holds_buffer             a pass with no solver job: busy over every stream read, window
                                   refused, then capture, ALIGN and pass of another channel
test_full_scale_pass               a pass of 3,960 samples with sums near 2^47, on a capture that
                                   follows the one ALIGN measured
test_cycle_counts                  the cycle counts of the table above
test_lms_blocks                    LMS passes of count 1, at both ends of the capture and of 512
                                   samples, every push bit for bit
test_lms_full_scale                x_al at and beyond full scale (node N-2, fraction 4096)
test_lms_back_to_back              two LMS passes in flight, LMS and correlation passes mixed
test_lms_reset                     reset in the middle of an LMS pass
test_lms_random_blocks             random blocks, then a sweep of 64 blocks of 16
test_ep_peak_levels                EP_PEAK from 0 to 0xFFFF on one capture, 0x8000 and up equal to
                                   all samples, 0 and 1 give zero sums, other lanes unchanged
test_ep_window_edges               peaks in the warm-up samples, at n = 0, at count - 1 and beyond
                                   it, left-out samples against the peak positions
test_ep_back_to_back               passes of 3 to 256 samples back to back with peaks near their ends
test_gain_without_peaks            a PA that clips its peaks, gain over the samples EP keeps against
                                   the gain over every sample, y~ of the whole capture bit for bit
test_gain_window_edges             peaks at n = -1, 12 and L, compressed samples at the edges of each
                                   five-sample window, against windows of reach 1 and 3 and one that
                                   counts peaks outside the capture
test_gain_every_sample_left_out    EP_PEAK 0 and 1 give ALIGN_RANGE, a level that keeps a few
                                   samples aligns on their gain
=================================  ===============================================================

``dv/unit/obs_lms_16`` (16 nodes) and ``dv/unit/obs_lms_64`` (order 7, depth 4, 64 nodes) repeat the
block, full-scale and back-to-back LMS tests.

``dv/unit/cap`` runs hdp_cap alone in a four-channel build with wide mode, with the mode and flush of
each pair driven from Python. Its model (``cap_model.py``) follows the capture section of this note in
samples. It takes the switch decision, the first beat of the window, the completion cycle and status,
and every word of both memories from the inputs that the bench logged in each cycle. Each test checks
the outcome, the receiver position in every cycle and every captured word through the read port,
with some words also through the window.

=================================  ===============================================================
Test                               Checks
=================================  ===============================================================
test_narrow_capture                narrow captures of channels 1 and 3 (tdd and now), low half
                                   only, ``orx_wide`` low throughout
test_wide_even_delay               pair 0 wide, loop delays 0, 2, 6 and 40, and a tdd trigger
test_wide_odd_delay                pairs 0 and 1 wide, loop delays 1, 3, 9 and 41 (halves swapped)
test_wide_longest_capture          3956 samples, all 4096 words, loop delays 3 and 4
test_wide_aborts                   foreign tag on the first partial beat, gap on the last partial
                                   beat, TDD low on the last reference beat, power-limit trip of
                                   channel 0, and the beats just outside the window, which must
                                   not abort, with the TDD flag of lane 1 ignored
test_trip_while_settling           a trip during the settling of a wide switch gives CAPTURE_ABORT
                                   and ``orx_en`` low with ``orx_wide`` kept, and the next capture
                                   switches and settles again
test_switch_rule                   ten captures across both pairs: change of channel, of rate and
                                   of the selected pair's mode (also a change and its undo), no
                                   switch on the other pair's change or on a repeated capture, the
                                   low cycle of every wide switch and none between narrow ones
test_read_any_index                300 random reads of the read port and 80 window reads of a wide
                                   capture with an odd loop delay
=================================  ===============================================================
