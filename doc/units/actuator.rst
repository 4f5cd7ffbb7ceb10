Actuator and protection (hdp_ingress, hdp_mag, hdp_lut, hdp_mpoly, hdp_prot)
=============================================================================

Each channel runs its samples through the input register (hdp_ingress), the two CFR stages, the
interpolated gain table (hdp_lut), the memory polynomial (hdp_mpoly) and the protection stage
(hdp_prot), whose last register drives ``tx_out``. The table stages find their table position with
the envelope unit hdp_mag, and the replica actuator (hdp_replica) reuses the polynomial datapath
for the alignment stream. Every unit has a fixed latency and handles one sample per clock, so a
gap is processed like any other sample.

This note is the bit-exact specification of these units. All arithmetic is on integers. ``>>`` is an
arithmetic shift right (floor division by a power of two), ``round_k(a)`` is ``(a + 2^(k-1)) >> k``
and ``sat16(a)`` limits ``a`` to -32768 .. 32767.

Formats and latency
-------------------

=====================  ==========================  ================================
Quantity               Format                      One
=====================  ==========================  ================================
Sample I, Q            signed 16 bits              2^15
Table gain I, Q        signed 18 bits              2^15 (``COEF_ONE``)
Table index            unsigned 6 bits             node number, 0 .. N-2
Table fraction         unsigned 13 bits            4096, range 0 .. 4096
Output gain level      unsigned 5 bits             16, range 0 .. 16
Power                  unsigned 32 bits            I^2 + Q^2 in LSB^2
=====================  ==========================  ================================

A sample on a unit input in cycle t is on its output in cycle t + L.

=====================  ===========================  =======
Unit                   Constant                     L
=====================  ===========================  =======
hdp_ingress            ``LAT_INGRESS``              1
hdp_mag                ``LAT_MAG``                  9
hdp_lut                ``LAT_LUT``, with hdp_mag    15
hdp_mpoly              ``lat_mpoly(C)``, with       17 without cross terms,
                       hdp_mag                      18 with them
hdp_replica            ``lat_mpoly(C)``             as hdp_mpoly
hdp_prot               ``LAT_PROT + LAT_EGRESS``    5
=====================  ===========================  =======

The sideband (valid, tdd, swap_lut, swap_poly) leaves every unit unchanged at the same latency, except
that hdp_ingress creates it. Sideband and control registers are reset, the sample registers are not.

Ingress
-------

``s_axis_tready`` is a register set by the first clock edge that samples ``rst_n`` high, gated with
``rst_n``, so it is low in every reset cycle and high from the cycle after that edge. A sample is
accepted in a cycle with ``tready`` and ``tvalid`` high. The output register
takes the accepted sample, or zero with valid low in any other cycle, together with ``tdd_tx_on`` of
the same cycle.

The valid-sample counter is 32 bits, reset to zero, and counts accepted samples modulo 2^32. The
first valid sample after reset has index 0, and ``bank.sample_index`` shows the index that the next
valid sample will get.

Commit tagging
~~~~~~~~~~~~~~

An ``arm`` pulse in cycle a loads ``arm_at``, ``arm_sample``, ``arm_lut`` and ``arm_poly`` and sets
``armed`` from cycle a+1. From cycle a+1 on, the first input cycle that meets the condition below
carries the tag. The tagged sample gets ``swap_lut = arm_lut`` and ``swap_poly = arm_poly``. It is on
the ingress output one cycle later, in the same cycle as the one-cycle ``tag_issued`` pulse, and
``armed`` is low from that cycle.

==============  ==============================================================================
``arm_at``      The tag goes on the input cycle that
==============  ==============================================================================
AT_NOW          comes first, valid or not (cycle a+1)
AT_SAMPLE       accepts the valid sample whose index equals ``arm_sample``
AT_NEXT_TDD     has ``tdd_tx_on`` high while the previous cycle had it low
==============  ==============================================================================

For AT_NEXT_TDD the previous cycle may be cycle a itself, and the flag of the cycle before the first
cycle after reset counts as low. A ``disarm`` pulse clears ``armed``, and no tag goes on the sample of
that cycle. A new ``arm`` while armed replaces the pending arm, and no tag goes on the sample of the
arm cycle. An AT_SAMPLE index that has already passed waits for the counter to wrap.

Envelope (hdp_mag)
------------------

hdp_mag converts the I and Q of a sample to the index and fraction of a table of N nodes (N is
``NODES``, 16, 32 or 64). Node k sits at envelope k/(N-1) of full scale. The unit is a vectoring
CORDIC of 12 iterations with 8 guard bits, followed by one constant multiply that folds in the
CORDIC gain.

#. ``X0 = |I| * 256`` and ``Y0 = |Q| * 256``. Note that ``|-32768| = 32768``.
#. For i = 0 .. 11: if ``Yi >= 0`` then ``X(i+1) = Xi + (Yi >> i)`` and ``Y(i+1) = Yi - (Xi >> i)``,
   else ``X(i+1) = Xi - (Yi >> i)`` and ``Y(i+1) = Yi + (Xi >> i)``. X and Y are signed 26 bits and
   never overflow.
#. ``E = X12 >> 2``, the envelope times the CORDIC gain with 6 fraction bits (unsigned 23 bits).
#. ``P = (E * C + 2^(S-1)) >> S`` with C and S from the table below. P is the position in units of
   1/4096 node.
#. If ``E >= E_clamp``: index = N-2 and fraction = 4096. Otherwise index = ``P >> 12`` and
   fraction = ``P mod 4096``.

``E >= E_clamp`` holds exactly when ``P >= (N-1) * 4096``, so an envelope at or above full scale
uses node N-1. The constants are ``C = round((N-1) * 2^S / (512 * K))`` with K the gain of 12
iterations (1.646760192684695), and S the smallest shift that makes C at least 2^21. The RTL
computes them from ``K * 2^30 = 1768195293``.

======  ====  ===========  ===========
N       S     C            E_clamp
======  ====  ===========  ===========
16      27    2387816      3453479
32      26    2467410      3453493
64      25    2507207      3453500
======  ====  ===========  ===========

Against the exact position ``sqrt(I^2 + Q^2) * (N-1) / 8``, P differs from the nearest integer in
3% of random samples for N = 64 and 1% for N = 16. The largest difference seen in 400,000 random
samples was 0.62 of a fraction LSB.

The pipeline has nine registers. The eight guard bits absorb every bit that the first four
iterations shift out, so X4 and Y4 are ``4 * (a * |I| + b * |Q|)`` with integer coefficients that depend
only on the signs met in iterations 1 to 3. The first register takes X4 and Y4 formed this way, straight
from I and Q. Four registers follow with one iteration each (4 to 7) and two with two iterations each
(8 and 9, 10 and 11), then one for the two halves of the multiply and one for the rounding and the
clamp. The sample and its sideband travel with it, so the output carries them with the index and
fraction of the same sample.

The RTL carries Y in fewer bits than 26, which changes no result. A run over every input bounds ``|Y|``
below 2^21 after four and five iterations, and below 2^(26-k) after k iterations from k = 6 on. The
result of the whole unit was compared with the steps above for every input (N = 64) with no
difference.

Gain table (hdp_lut)
--------------------

The table holds ``LUT_NODES`` complex gains in each of two banks. For a sample x with index i and
fraction f from hdp_mag (N = ``LUT_NODES``), and nodes n_i and n_(i+1) of the bank it reads, each of
the I and Q parts of the gain is

``g = (n_i * 4096 + (n_(i+1) - n_i) * f + 2048) >> 12``

which equals ``n_i + round_12((n_(i+1) - n_i) * f)`` and always lies between the two nodes. The
output is

``v_i = sat16(round_15(x_i * g_i - x_q * g_q))`` and ``v_q = sat16(round_15(x_i * g_q + x_q * g_i))``

where the products and sums are exact. A sample is clipped when either part saturates.

The pipeline after hdp_mag is: node read, difference, interpolation, partial products, sums with the
rounding constant, saturation (6 registers, 15 with hdp_mag).

Polynomial stage (hdp_mpoly)
----------------------------

The polynomial stage computes

``u(n) = sum over m = 0 .. M-1 of v(n-m) * G_m(|v(n-m)|)``

with M = ``MEMORY_DEPTH`` and one 64-node table per tap in each of two banks. One hdp_mag (N = 64) runs
on v, and tap m uses the sample, index and fraction of v(n-m), which are those of v(n) delayed by m
cycles. Tap m interpolates g_m from its table exactly as the gain table does and forms the exact
products ``p_m,i = v_i * g_i - v_q * g_q`` and ``p_m,q = v_i * g_q + v_q * g_i``. The output is

``u_i = sat16(round_15(sum of p_m,i))`` and ``u_q = sat16(round_15(sum of p_m,q))``

with the tap sum exact and one rounding. The sample registers are not reset, so after a reset the
memory taps of the first M-1 samples reach back to whatever the pipeline held. A model should start its
tap history with the samples that entered after reset and compare from the M-th valid output on, or
hold reset for at least the port-to-port latency.

The pipeline after hdp_mag is: node read, difference, interpolation, partial products, tap sums,
sums of tap pairs, total with the rounding constant, saturation (8 registers, 17 with hdp_mag).

The datapath is the module hdp_mpoly_core, with a parameter for one or two banks, so that the replica
computes the same numbers. The cross taps are the module hdp_mpoly_cross inside it.

Cross taps
~~~~~~~~~~

A build with C = ``CROSS_TERMS`` > 0 adds C cross taps. Cross tap j has its own 64-node table X_j in
each bank and a pairing (enable, d_j, l_j) in each bank. The output becomes

``u(n) = sum over m of v(n-m) * G_m(|v(n-m)|) + sum over enabled j of v(n-d_j) * X_j(|v(n-d_j-l_j)|)``

with the same interpolation, exact products and sums, and one ``sat16(round_15(.))`` of the whole
sum. A tap whose pairing is disabled contributes zero whatever its table holds, and a bank whose
identity flag is set reads every cross table as zero.

We treat a pairing field outside the legal ranges (d_j of M or more, or l_j not one of -1, +1, +2,
+3) as a disabled term. SOLVE refuses such a pairing before it reaches the stage, so this only
decides what a hand-made shadow write does.

The lead l_j = -1 needs the envelope of v(n+1) before u(n) is formed. We do not delay the memory
taps for it. They read as in a build without cross terms, and the cross taps read one cycle later,
when hdp_mag already shows v(n+1). At that cycle the envelope line holds v(n+1) to v(n-M-2), so tap j
takes its index and fraction at position 1 + d_j + l_j of the line (0 to M+3). The data line holds
v(n) to v(n-M+1) three cycles later, when tap j takes v(n-d_j), or a zero sample when the term is
disabled, into a register ahead of its complex multiply. Both selects come from registered pairing
bits, so they are static while a bank is in use.

The cross products reach the sum one cycle after the memory products. Memory taps are summed as
before, to one total with the rounding constant, which then meets the sums of cross tap pairs in one
added stage:

========  ================================================================
Register  Cross taps (the memory taps of the output read one cycle earlier)
========  ================================================================
1         bank, identity flag and decoded pairing of the memory read
2         node words at position 1 + d_j + l_j of the envelope line
3         difference
4         interpolated gain, and v(n-d_j) or a zero sample
5         partial products
6         tap products
7         sums of cross tap pairs, beside the memory total with rounding
8         memory total plus cross pairs
9         saturated output
========  ================================================================

This makes 9 registers after hdp_mag, 18 in all, for every C from 1 to 4. Every stage holds at most
one multiply of 16 by 9 bits or a sum of three operands, as in the release-1.0 pipeline.

=====================  =========  ============================
Build                  hdp_mpoly  Port to port (``lat_total``)
=====================  =========  ============================
``CROSS_TERMS`` = 0    17         126
``CROSS_TERMS`` = 1-4  18         127
=====================  =========  ============================

The largest tested build (K = 7, M = 4, C = 4, an 8-term sum) has the same 127 cycles.

Table storage
-------------

Every interpolated table (the gain table, each polynomial memory or cross tap and each replica tap)
is one hdp_lut_table. Its nodes are held in two 1R1W arrays of 36-bit entries (I and Q of 18 bits),
one for the even and one for the odd nodes, so that both nodes of an interpolation are read in the
same cycle. For left node n the even array is read at (n+1)/2 and the odd array at n/2, and the two
words are swapped when n is odd. The bank is the top address bit, so each array holds BANKS x NODES/2
entries. A write goes to the array of its node's parity, at the shadow bank.

The read is registered in every build: the address is applied in the read cycle and the words are
used one cycle later. The identity flag and the parity of n are registered alongside, and an identity
bank replaces both words by the identity value. This is why the gain table has 15 cycles and not 14.
A write and a read never meet on one address, because the write goes to the other bank (or, in the
one-bank replica, returns the old word, as a flop table did).

The arrays go through the RAM wrapper hdp_ram_1r1w, which picks flops or one of the platform's
register files by placed area. A macro counts with its halo of 2 um on every side, and a flop bit
counts 0.45 um², measured by synthesis of the gain table in flops at 16 and 32 nodes (the flop with
its write and read multiplexers). The candidates are:

======================  =============  ===================
Storage                 Size (um)      Area with halo (um²)
======================  =============  ===================
fakeregfile_32x46       6.08 x 16.8    209.7
fakeregfile_64x64       8.36 x 28.0    395.5
fakeregfile_128x64      8.36 x 33.6    464.7
flops                                  0.45 per bit
======================  =============  ===================

Every build of the tested set gains from the register files, so no table stays in flops. An array
would stay in flops below about 465 bits (12 entries), which no build has.

==========================================  ========================  ==============  ==============
Table (entries per array)                   Storage per table         Area with halo  Area in flops
==========================================  ========================  ==============  ==============
gain table, 16 nodes, two banks (16)        2 x fakeregfile_32x46     419             518
gain table, 32 nodes, two banks (32)        2 x fakeregfile_32x46     419             1,037
gain table, 64 nodes, two banks (64)        2 x fakeregfile_64x64     791             2,074
polynomial tap, 64 nodes, two banks (64)    2 x fakeregfile_64x64     791             2,074
cross tap, 64 nodes, two banks (64)         2 x fakeregfile_64x64     791             2,074
replica tap, 64 nodes, one bank (32)        2 x fakeregfile_32x46     419             1,037
==========================================  ========================  ==============  ==============

The polynomial stage has one table per memory tap (1 to 4) and per cross tap (0 to 4), and the
replica the same number.

Banks, swaps and identity
-------------------------

The gain table and the polynomial stage each have a bank select (reset to 0) and an identity flag for
each bank (both set by reset). The same rules apply to both stages. The polynomial tables of all taps
share one select and one pair of flags.

* A sample reads its table in the cycle it leaves hdp_mag, LAT_MAG cycles after it entered the stage.
  It reads bank ``select XOR tag``, where tag is ``swap_lut`` (gain table) or ``swap_poly``
  (polynomial). The select takes that value at the end of the cycle. The tagged sample and every later
  one therefore read the new bank, and all taps of one polynomial output read the same bank.
* ``bank.lut_active`` and ``bank.poly_active`` show the select. ``lut_swapped`` and ``poly_swapped``
  pulse for one cycle in the first cycle that shows the new select, which is cycle
  t + LAT_MAG + 1 for a tagged sample that entered the stage in cycle t.
* A bank whose identity flag is set reads as identity: every node equals ``COEF_ONE`` in the gain table
  and polynomial tap 0, and zero in taps 1 .. M-1. An identity stage passes every sample unchanged.
* The tables are not reset. Each bank therefore keeps a record of the nodes written into it (every
  node of every memory tap and every cross tap, for the polynomial stage), and its identity flag is
  cleared by the write that completes the record. A bank leaves identity only once every node has been
  written since the last reset or clear, by one job or by several.
* ``bank.clear[CHANNEL]`` sets both identity flags of both stages, empties their records, disables
  every cross term of both polynomial pairings and leaves the select alone.

Table writes come from ``tbl_wr``. The gain table of channel c takes a write with ``valid`` high,
``replica`` low, ``channel = c``, ``stage = STAGE_LUT`` and ``node < LUT_NODES``. The polynomial stage
takes one with ``replica`` low, ``channel = c``, ``stage = STAGE_POLY`` and ``tap < MEMORY_DEPTH``. A
write presented in cycle w is registered and lands at the end of cycle w+1 in the bank that the sample
path does not read in cycle w+1 (the shadow), and records its node in that bank. A sample reading in
cycle w+2 or later sees it. In a swap cycle the write goes to the bank that was active until then,
which no sample reads again. A clear in the same cycle as a landing write wins, so the flags are set
and the records are empty.

In a build with cross terms, a write with ``cross_term`` high goes to cross tap ``tap`` and needs
``tap < CROSS_TERMS``. A build without them ignores ``cross_term`` and ``pairing_wr``, as release 1.0
did. A pairing write is ``pairing_wr`` high with ``replica`` low and ``channel = c``.
``valid`` and ``stage`` are not looked at, so the pairing may come with a node write or alone. It is
registered like a node write, lands at the end of cycle w+1 in the shadow bank and is seen by samples
reading in cycle w+2 or later. A clear in the landing cycle wins here too.

The cross taps run one cycle behind the memory taps of the same output, and everything they read is
taken from that earlier cycle: the bank, its identity flag and its pairing. A cross table write lands
one cycle after the memory tables' write (end of cycle w+2), in the same bank, so the cross taps never
read a bank while it is written. We rely on this for every swap, clear and write in flight, because u(s)
must be the first output of the new bank for COMMIT, rollback and CLEAR alike.

Replica (hdp_replica)
---------------------

The replica is hdp_mpoly_core with one bank and the same M and C. It takes writes with ``valid`` and
``replica`` high, ``stage = STAGE_POLY`` and ``tap < MEMORY_DEPTH`` (``tap < CROSS_TERMS`` with
``cross_term`` high), whatever the channel field, with the same one-cycle delay. It keeps its own
pairing, written by ``pairing_wr`` with ``replica`` high, so a two_pass job can give it the job's
pairing while the channel's banks keep theirs. Its identity flag is cleared once every node of every
memory and cross tap has been written since reset or ``set_identity``, which sets the flag, empties
the record and disables every cross term. The solver's replica load writes all 64 nodes of every
tap and the pairing. Because there is only one bank, a write lands in the table that samples read, so the loader must
finish before the samples that should use the new table reach the read (LAT_MAG cycles after
``in_valid``). ``in_data`` is used as it is whatever ``in_valid`` is, and ``out_valid`` is ``in_valid``
delayed by ``lat_mpoly(C)`` cycles. Fed with the same samples as a channel's polynomial stage (gaps as
zero), the same table contents and the same pairing, the replica gives the same output.

Protection (hdp_prot)
---------------------

The protection stage passes the sample through five registers. A sample that entered with its tdd flag
low or its valid bit low is replaced by zero in the first register, and its valid bit is kept. Gaps
therefore leave as zero even where the memory taps of the polynomial stage give them a tail. The second register applies
the output gain level G (0 .. 16, reset to 16) of that cycle:

``y = (x * G + 8) >> 4``

for I and Q separately, which is exact pass-through at G = 16. The fifth register drives
``tx_out_data`` and ``tx_out_valid``, which is the valid bit of the sample. It is reset to zero and
takes zero for a sample with its valid bit low, so the samples in flight at a reset leave as invalid
zero samples.

Power limit
~~~~~~~~~~~

The limiter watches the output. The power of a valid output sample is I^2 + Q^2 and that of a gap is
zero. Powers reach the limiter two cycles after the sample is on ``tx_out``. Each block is 2^b
consecutive powers (b = ``plim_block_log2``, 0 to 15), and the window is the sum W of the last 16
complete blocks (fewer after a restart). After each block, W is compared with the threshold T
(``plim_threshold``) as

``W > T * 2^(b+4)``

that is, the mean power per sample over a full window above T. With ``plim_enable`` high this trips
the limiter six cycles after the last power of the block reached it. ``plim_trip`` then goes high and
stays high until ``clear``. The enable is taken in the cycle of each comparison, four cycles after the
last power of the block, so a limiter switched on while W is above the threshold trips at its next
comparison. While tripped, G falls by one per cycle, so the output is zero within 16 samples. While
not tripped and below 16, G rises by one per cycle, so after a ``clear`` the gain ramps back to one
in 16 cycles. ``clear`` also empties the window and restarts the block count. It cancels the
comparisons still in the pipeline, those of blocks whose last power reached the limiter up to four
cycles before the ``clear``, so only a trip decided in the cycle of the ``clear`` survives it, and
``plim_trip`` then stays high.
Changes to b take effect at the next block boundary and should be followed by a clear.

The window is kept as a running sum, to which each block adds its own power less that of the block
16 places before it. We add the low and the high half of that sum in consecutive cycles, with the
carry between them, and compare the whole sum in the cycle after, so no carry chain spans all 51
bits. A block can end in every cycle (b = 0), so the low half is held for one cycle to line up with
its high half.

Meters and saturation counter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================  =========================================================================
Output                  Content
======================  =========================================================================
``cfg.meter_in[c]``     mean power of the channel input, the samples on the ingress output
``cfg.meter_out[c]``    mean power of the samples on ``tx_out``
``cfg.sat_count[c]``    valid samples clipped in hdp_lut or hdp_mpoly, counted once per sample
======================  =========================================================================

Each meter sums the powers of 2^(p+8) consecutive cycles (p = ``meter_log2``), gaps counting zero, and
latches ``sum >> (p+8)`` when a window ends. The power of a sample reaches the meter two cycles after
the sample is on the ingress output (``meter_in``) or on ``tx_out`` (``meter_out``). The first window
starts in the cycle that ends at the first clock edge that samples ``rst_n`` high, one cycle before
``tready`` rises, and the windows follow each other from there. A window whose last power reaches the
meter in cycle e shows its mean from cycle e + 2, so a METER_IN or METER_OUT read whose address
phase falls in that cycle returns it. The meters read zero until the first window ends and are not
affected by ``clear``.

The saturation counter is 32 bits, stops at 2^32-1, and is zeroed by reset and by ``clear``. A sample
counts once even when it is clipped in both stages. The clip flag of hdp_lut rides through hdp_mpoly
on the ports ``out_sat`` and ``in_sat`` beside the sample.

Wide mode
---------

In a build with ``WIDE_MODE`` = 1 each lane of a pair keeps its own gain table, polynomial stage and
protection stage at one sample per clock. While the pair is wide (``cfg.wide``), lane 2k carries the
even samples and lane 2k+1 the odd samples of the transmitter, and the two lanes together compute
exactly what one narrow lane computes on the combined sequence, with the power limit below as the only
wide rule. The latency of every unit is the same in both modes.

Tables and banks
~~~~~~~~~~~~~~~~

Both lanes hold the same tables. While the pair is wide, lane 2k+1 takes the table and pairing
writes addressed to channel 2k and acts on ``bank.clear`` of channel 2k, and ignores those of
channel 2k+1. Each lane swaps on the tag that arrives with its samples, so for an odd swap sample T
the odd lane reads the new bank one cycle before the even lane.

In the polynomial stage a write that lands in that cycle goes, in both lanes, to the bank that the
odd lane has just left, because a paired even lane takes its write bank from the odd lane. The even
lane reads that bank for the last time in the same cycle, and the RAM wrapper returns the old word
for a read of the address being written, so both lanes keep equal banks, identity flags, records
and pairings. The gain table has no link between its lanes and each lane writes the shadow bank it
sees, so a gain-table write must not land in that one cycle, or the lanes would write different
banks. No other part of the gain table changes, because it keeps no state across samples.

Polynomial taps
~~~~~~~~~~~~~~~

Each lane keeps its delay lines as in narrow mode, holding the lane's samples one per beat. A tap
that needs sample v(n-j) of the combined sequence reads a line of its lane for an even j and the
partner's line for an odd j, through one two-way multiplexer per tap position:

======================  ==================================  ==================================
Position j (head = 0)   Even lane (n = 2t)                  Odd lane (n = 2t+1)
======================  ==================================  ==================================
even j                  same lane, position j/2             same lane, position j/2
odd j                   odd lane, position (j+1)/2          even lane, position (j-1)/2
======================  ==================================  ==================================

The memory taps read positions j = m of the index line and j = m + 6 of the data line (three beats
of gain pipeline). The cross taps read their envelope one beat after the memory taps, at position
j = 2 + d + l of the index line, so the lead v(n+1) of the odd lane is the even lane's head of the
next beat, and that of the even lane is the odd lane's sample of the same beat. Every tap of an
output uses the tables, bank, identity flag and pairing of the lane that forms it, taken when its
memory taps read. Every line position that a partner reads is a register of the partner's line.

The links between the lanes are these, each driven from registers of the lane that exports it:

========================  ==============================================================
Link                      Content
========================  ==============================================================
``hdp_mpoly_link_if``     data line and envelope line (index and fraction), bank select
                          and the swap tag at the line head, and for the checkers the
                          identity flags and both pairings
``hdp_prot_link_if``      I^2 and Q^2 of the output and of the channel input, the
                          registered clip flag, and the odd-sample gain level
========================  ==============================================================

Protection
~~~~~~~~~~

The power limit, its window, the meters and the saturation counter of the transmitter are kept in
lane 2k and sum both lanes. Lane 2k+1 keeps its limiter, meters and counter in reset while the
pair is wide, so ``plim_trip[2k+1]``, ``meter_in``, ``meter_out`` and ``sat_count`` of channel 2k+1
stay zero. TDD gating and the output registers work per sample as in narrow mode.

We state the limiter on a position axis of the combined sequence that counts cycles, not valid
samples. The sample of lane L (0 for the even lane, 1 for the odd lane) in cycle c has position
2c + L, so a gap beat takes two positions. On this axis the wide limiter is the narrow limiter with
the numbers below.

==================================================  ==============  ==============
Rule                                                Narrow          Wide
==================================================  ==============  ==============
output at position n scaled by the level of         n - 4           n - 8
power of the output at n reaches the limiter at     n + 2           n + 4
block length in powers                              2^b             2^max(b, 1)
window test                                         W > T 2^(b+4)   W > T 2^(max(b,1)+4)
``plim_trip`` rises after the last power, e, at     e + 6           e + 11
meter window in powers                              2^(p+8)         2^(p+8)
==================================================  ==============  ==============

* Both powers of a beat reach the limiter in the same cycle, two cycles after the beat is on
  ``tx_out``. A block of 2^b powers is 2^(b-1) beats, and b = 0 acts as b = 1, a block of one beat.
* Blocks start at even positions, because reset, the flush of a mode change and ``clear`` each
  restart the block count at a beat.
* The trip is decided on the beat that carries the last power of a block, which is always the odd
  sample of that beat (position e), and ``plim_trip[2k]`` is high from position e + 11, the even
  sample six beats later. Lane 2k+1 gives no trip.
* The level steps once per position. With ``plim_trip`` high at position n the level of n+1 is one
  below that of n (not below 0), otherwise one above (not above 16). The trip flag changes only at
  even positions, so the odd sample of a beat is scaled one step past the even sample, and the output
  reaches zero 16 positions (8 beats) after the trip, or returns to one 16 positions after a
  ``clear``.
* Each meter adds the powers of both lanes over 2^(p+7) beats and latches ``sum >> (p+8)``.
* The saturation counter of channel 2k counts the clipped valid samples of both lanes, up to two per
  beat, and stops at 2^32-1.

Cost
~~~~

We synthesized one pair of gain tables, polynomial stages and protection stages (M = 3, C = 2, 32
gain-table nodes, with ``cfg.wide`` driven from a port so that nothing is pruned) with and without
``WIDE_MODE``. The wide logic is multiplexers on existing registers, two four-operand power sums,
the wide block and window lengths and a few flags, and adds no path that limits the clock.

===================  ==============
Build of one pair    Area (um²)
===================  ==============
``WIDE_MODE`` = 0    17,250
``WIDE_MODE`` = 1    17,632
===================  ==============

The two pairs of the four-channel build therefore add about 760 um² in these units.

Mode change
~~~~~~~~~~~

``cfg.flush`` of a lane acts as a synchronous reset of every unit of that lane: the sideband in
flight is dropped, both selects return to bank 0, both identity flags are set, the written records
and the pairings are emptied, and the limiter, trip, gain ramp, meters and counter start again as
after reset. The sample registers are not cleared. They are refilled from upstream, which delivers
zero samples until the first sample of the new stream, so the lines hold zero history by the time
that sample reaches them.

Checks
------

The bound checkers (``rtl/checkers/hdp_{ingress,lut,lut_table,mpoly,prot}_chk.sv``) assert that
``tready`` is low in reset, that the bank select changes only on a tagged sample, that shadow writes
never land in the bank being read, and that each unit keeps its latency and sideband. For the table
storage they keep their own record of the nodes written into each bank since the last reset or clear
and assert that no sample reads a node outside that record from a bank that is not identity, that a
bank is identity until its record is full, and that every array access carries the bank of its sample
or write on the top address bit.

In a build with ``WIDE_MODE`` = 1 the polynomial checker also asserts, while a pair is wide, that the
two lanes read different banks only in the cycle of an odd swap sample with the odd lane ahead, that
their selects differ for one cycle at most, and that their identity flags and pairings are equal. The
protection checker asserts that the odd sample of a beat is scaled one step past the even sample and
that the odd lane does not trip.

``hdp_mpoly_cross_chk.sv`` adds the cross taps. It asserts that they read with the bank, the identity
flag and the decoded pairing that the memory taps of the same output read one cycle earlier, that the
product of a disabled term and every product of an identity bank are zero, that reset and clear leave
both pairings disabled, that the pairing of the bank in use changes only by a clear, that pairing and
cross table writes land in the bank that is not read, and that no enabled term reads a node outside
its own record from a bank that is not identity.

``formal/bank_swap.sby`` proves the swap rules by k-induction on the polynomial stage at depth 1 and
3 and on the gain table, with the table arrays in the register-file models: the select changes exactly
on a tagged sample, every tagged and later sample reads the new bank, the swap pulse marks the change,
a shadow write never lands in the bank being read, the identity flag of the bank in use changes only
by a clear, a bank leaves identity only once every node has been written, and every array read and
write carries its bank on the top address bit. All memory taps of one output read in the same cycle
with one bank, so without cross terms every output sample is computed from one bank.

The task ``mpoly_cross`` proves the same rules at M = 2 and C = 2, and with them the cross-tap rules
of the checker above as immediate assertions, at depth 8. The cross read of each output uses the bank,
identity flag and pairing of its memory read, this holds stage by stage up to the output register,
and the pairing rules hold, so every output sample is computed from the tables and the pairing of one
bank. The product rules are checked in simulation only, because the prover drops the
datapath.
