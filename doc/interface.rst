Interface specification
=======================

Hadleigh-DPD is seen from outside through four groups of ports: per-channel transmit samples in and
out, one observation receiver input with its switch control, an APB4 register port and one interrupt.
Everything runs on the single clock ``clk`` (368.64 MHz) with the single synchronous active-low reset
``rst_n``. This note gives what a verifier needs to check the block from its ports. The bit-exact
arithmetic of each unit is given in the unit notes (``units/cfr.rst``, ``units/actuator.rst``,
``units/observation.rst``, ``units/solver.rst``), which are part of this specification.

Build parameters
----------------

=================  =============  =======  ==========================================
Parameter          Values         Default  Meaning
=================  =============  =======  ==========================================
``NUM_CHANNELS``   1, 2, 4, 8     4        transmitters
``POLY_ORDER``     3 to 7         5        polynomial order K
``MEMORY_DEPTH``   1 to 4         3        memory taps M
``LUT_NODES``      16, 32, 64     32       gain-table nodes
``CROSS_TERMS``    0 to 4         2        cross terms C_x of the polynomial stage
``WIDE_MODE``      0, 1           1        pairs of channels can join as one 200 MHz transmitter
=================  =============  =======  ==========================================

The polynomial stage always uses 64-node tables. A SOLVE fits n = K·M + (K−1)·E complex coefficients,
where E is the number of cross terms that its pairing enables (15 by default with none enabled, 23 with
two, 52 at most). A build with ``CROSS_TERMS`` = 0 behaves as release 1.0 in every cycle.
``WIDE_MODE`` is taken as 0 in a build with one channel. A build with ``WIDE_MODE`` = 0 behaves as
release 1.1 in every cycle, apart from the width of ``s_axis_obs_tdata`` and the ``orx_wide`` output,
which stays low.

Ports
-----

``C`` is ``NUM_CHANNELS``. Vectors of channels place channel ``c`` at bits ``[32c+31:32c]`` (samples)
or bit ``c`` (single-bit signals).

=====================  =========  ========  =========================================================
Port                   Direction  Width     Description
=====================  =========  ========  =========================================================
``clk``                in         1         clock, 368.64 MHz
``rst_n``              in         1         synchronous reset, active low
``paddr``              in         17        APB byte address
``psel``               in         1         APB select
``penable``            in         1         APB enable
``pwrite``             in         1         APB write
``pwdata``             in         32        APB write data
``pstrb``              in         4         APB write strobes (ignored, every write is a full word)
``pprot``              in         3         APB protection (ignored)
``prdata``             out        32        APB read data
``pready``             out        1         APB ready
``pslverr``            out        1         APB error
``s_axis_tx_tdata``    in         32·C      transmit sample ``{q[15:0], i[15:0]}`` per channel
``s_axis_tx_tvalid``   in         C         sample present
``s_axis_tx_tready``   out        C         high whenever out of reset
``tdd_tx_on``          in         C         TDD transmit window, sampled with the input sample
``tx_out_data``        out        32·C      output sample ``{q, i}`` to the JESD204 transport
``tx_out_valid``       out        C         output sample valid
``s_axis_obs_tdata``   in         28·(1+P)  observation samples ``{q1, i1, q0, i0}``, 14 bits each,
                                            sample 0 the earlier one (P is ``WIDE_MODE``)
``s_axis_obs_tdest``   in         3         channel tag of the observation sample
``s_axis_obs_tvalid``  in         1         observation sample present
``s_axis_obs_tready``  out        1         high whenever out of reset
``orx_sel``            out        3         observation switch position (channel)
``orx_en``             out        1         observation receiver enabled
``orx_wide``           out        1         observation receiver delivers two samples per beat
``irq``                out        1         interrupt, level, active high
=====================  =========  ========  =========================================================

Sample path
-----------

Transmit samples are 16-bit signed I and Q with full scale 1.0 at 2^15. Every channel takes one sample
per clock and never back-pressures: ``s_axis_tx_tready`` is high in every cycle out of reset. A cycle
with ``tvalid`` low is an upstream gap. It enters the pipeline as a zero sample marked invalid and
leaves at the same latency with ``tx_out_valid`` low and ``tx_out_data`` zero.

The latency is 127 cycles in a build with cross terms (the default) and 126 cycles in a build without
them, for every sample, every gap pattern and every coefficient swap. A sample presented in cycle t
(transferred at the clock edge that ends cycle t) is on ``tx_out_data`` in cycle t + 127. CFR takes 88
of these cycles, the gain table 15, the polynomial stage 18 (17 without cross terms), protection 4 and
the input and output registers one each. The extra cycle lets the leading cross term see ``|v(n+1)|``
before u(n) is formed.

``tdd_tx_on[c]`` is sampled together with the sample of channel ``c`` and travels with it. A sample that
entered with ``tdd_tx_on`` low leaves as zero with its valid bit unchanged. The ``next_tdd`` commit
and the ``tdd_on`` capture trigger act on this travelling flag.

The output of a channel is

* y = CFR stage 2 (CFR stage 1 (x)), two peak-cancellation stages (``units/cfr.rst``),
* ``v = y · G_lut(|y|)``, the interpolated gain table (``units/actuator.rst``),
* ``u(n) = Σ_m v(n−m) · G_m(|v(n−m)|)`` for m = 0 .. M−1, plus ``Σ_j v(n−d_j) · X_j(|v(n−d_j−l_j)|)`` over
  the enabled cross terms j of the active bank, the polynomial stage (cross terms below),
* then TDD gating, the power-limit gain and saturation to 16 bits.

Table envelope
~~~~~~~~~~~~~~

A table of N nodes places node k at envelope k/(N−1) of full scale, so node N−1 sits exactly at full
scale. The envelope is converted to a left node index in 0 .. N−2 and a 12-bit fraction, where a
fraction of 4096 means one. An envelope at or above full scale uses node N−1 exactly (index N−2,
fraction 4096). The conversion is a pipelined CORDIC with the gain folded into the index constant.

Coefficient banks and swaps
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gain table and the polynomial stage of each channel have two banks each and their own bank
select. The active bank is read by the sample path. The other (shadow) bank is written only by the
solver. A COMMIT swaps every stage that holds a staged candidate at one sample. The swap is a tag on
one input sample, and each stage flips its bank select when that sample reaches it, so every output
sample is computed from exactly one bank per stage and the latency does not change. At the boundary,
output u(s) of the polynomial stage uses the new polynomial tables on v(s−1) and v(s−2), which the gain
table produced with its old bank. The model does the same.

Each bank has an identity flag. Reset and CLEAR set the flags of both banks of both stages. A bank's
flag is cleared only once every node of the bank (every node of every tap, for the polynomial stage)
has been written since the last reset or CLEAR, because the tables themselves are not reset. A bank
with its flag set reads as unity gain (gain table and polynomial tap 0) or zero (polynomial taps
1 .. M−1), so an identity channel passes every sample through exactly. Every job that writes a stage
writes all of its nodes.

Cross terms
~~~~~~~~~~~

A build with ``CROSS_TERMS`` C_x > 0 adds C_x cross terms to the polynomial stage, after the
generalized memory polynomial (A Generalized Memory Polynomial Model for Digital Predistortion of RF
Power Amplifiers). The structure below is this block's own. Cross term j scales the sample v(n−d_j) by
its own 64-node interpolated table X_j, indexed by the envelope of a neighbouring sample
v(n−d_j−l_j). The offset l_j lags for l_j > 0 and leads for l_j = −1.

* Each term has a pairing: enable, data delay d_j (0 to M−1) and envelope offset l_j (−1, +1, +2 or
  +3). Firmware writes the pairing of a channel in its PAIRING register.
* The pairing belongs to a polynomial bank. SOLVE stages a copy with the tables in the shadow bank,
  COMMIT swaps it with the tables, a rollback restores the previous one, and reset and CLEAR leave
  every bank with all terms disabled. A disabled term contributes zero whatever its table holds, and a
  bank with its identity flag set reads every cross table as zero.
* The bank select and the pairing are taken at the position of the output sample, one sample behind
  the look-ahead, so u(s) is the first output of the new bank for COMMIT, rollback and CLEAR in every
  build. At the boundary u(s) reads the new cross tables and pairing on the same v samples as the new
  memory tables.
* The identity flag of a polynomial bank is cleared only once every node of every memory tap and every
  cross table of that bank has been written since reset or CLEAR. Every SOLVE writes all of them, with
  the tables of disabled terms written as zero.

A SOLVE uses the pairing that was in the channel's PAIRING register when it was pushed. It takes a copy
when it is dispatched and uses only that copy for the basis, the two_pass replica, the conversion and
the staging. A write to PAIRING while a SOLVE of that channel is queued or running completes with
PSLVERR and changes nothing. A SOLVE whose pairing enables two equal terms (the same d and l), or
holds an enabled term with d outside 0 to M−1 or l outside the four offsets, completes with
BAD_COMMAND. Fields of disabled terms and of terms at or above C_x are not checked.

The cross basis of term j takes the orthogonal orders k = 2 to K of ``units/observation.rst`` on the
envelope of s(n−d_j−l_j), times s(n−d_j). It leaves out k = 1, whose column s(n−d_j) is already the
linear column of memory tap d_j and would make R singular. Its coefficient c(j, k) is stored at
cross index i = j·(K−1) + k − 2, and the cross table is X_j(node) = Σ_k c(j, k) q_k at the 64 nodes.

Observation input
-----------------

The observation receiver delivers 14-bit signed I and Q (full scale 2^13) with the channel tag on
``s_axis_obs_tdest``. ``s_axis_obs_tready`` is high in every cycle out of reset, and samples that no
capture needs are dropped. The block drives ``orx_sel`` and ``orx_en`` to route one transmitter to the
observation receiver. They change only between captures, and every switch is followed by the channel's
programmed settling time before the capture starts. The testbench switch model delivers samples tagged
with ``orx_sel`` while ``orx_en`` is high.

A capture records W = len + 140 (len + 136 without cross terms) consecutive cycles of the channel's reference tap (the input of the gain
table) and of the observation input delayed by the channel's LOOP_DELAY. Gaps in the reference are
recorded as zero samples. The capture is aborted with CAPTURE_ABORT, and leaves no valid capture, when
within the window an observation cycle has ``tvalid`` low, an observation sample carries another tag, a
reference sample carries a low TDD flag, or the channel's power limit trips. The exact memory layout
and the alignment arithmetic are in ``units/observation.rst``.

Reset
-----

There is one reset domain. While ``rst_n`` is low no port accepts a transfer: ``s_axis_tx_tready``,
``s_axis_obs_tready`` and ``pready`` are low. The ready outputs are registered, so they rise in the
cycle after the first clock edge that samples ``rst_n`` high, and a transfer presented in that cycle is
accepted.

Each ready output is its register gated by ``rst_n``, so that it is already low in the first cycle
of a reset, the cycle that ends at the first edge that samples ``rst_n`` low. A stream sample offered
in that cycle is not transferred. An APB transfer whose access phase falls in reset waits, and the block
takes it as a new transfer once reset has ended, so a write held across a reset lands after it.

The gating makes a combinational path from ``rst_n`` to the three ready outputs. We sign off every
port with the budgets below, and the integrator must meet them. Each budget counts from the clock edge
as it arrives at the block's own registers, at each corner, because the SoC flops at the ports sit on
the same clock tree. Every input must change within its window. Every output changes within its
window, so the SoC logic that samples it has 40% of the period up to the setup of its flop, and that
flop may need up to 40 ps of hold. ``rst_n`` must come straight from the last flop of a reset
synchronizer placed beside the block, with no logic between, which keeps it within its window.

.. list-table::
   :header-rows: 1

   * - Ports
     - Earliest change after the edge
     - Latest change after the edge
     - Drive or load
   * - ``rst_n``
     - 30 ps
     - 20% of the period (543 ps)
     - driven by ``DFFHQNx1_ASAP7_75t_R`` (``CLK`` to ``QN``)
   * - Every other input
     - 30 ps
     - 40% of the period (1,085 ps)
     - driven by ``DFFHQNx1_ASAP7_75t_R`` (``CLK`` to ``QN``)
   * - Every output, the ready outputs included
     - 40 ps
     - 60% of the period (1,628 ps)
     - 5.03 fF, the flop's ``D`` pin (0.63 fF) and 25 um of wire (4.4 fF)

A reset in the middle of any operation (a swap in flight, a capture, an alignment, a solve, an armed
commit) returns the block to the state below. No completion record is written for the commands that
were running or queued.

* Every channel is IDLE with round 0, no fault, nothing staged and no EP history.
* Both banks of both stages carry the identity flag and bank select 0, and the solver's float copies
  read as identity. Table contents are data and are not reset.
* CFR is disabled (thresholds at full scale), the power limit is disabled and the output gain is one.
  Both CFR stages of every channel read their pulse as the unit impulse, and their taps are not reset.
* The command queue and the completion FIFO are empty, the capture buffer holds no valid capture and
  no lease is held.
* The sample index of every channel is zero. Samples that were in flight leave as invalid zero samples,
  and every channel behaves as if zero gaps with a low TDD flag had preceded the first sample after
  reset.
* Every register takes its reset value from the register map.

Wide mode
---------

A build with ``WIDE_MODE`` = 1 can join channels 2k and 2k+1 (pair k) into one transmitter at two
samples per clock, 737.28 Msps, for a 200 MHz carrier. Bit k of the WIDE_MODE register selects it. The
wide transmitter is addressed as channel 2k. Channel 2k is its even lane and channel 2k+1 its odd
lane. In every cycle (a beat) the even lane carries sample 2t and the odd lane sample 2t+1 of the
transmitter's sample sequence s, where t counts the beats. Each lane keeps its own units at one sample
per clock, so a four-channel build serves four transmitters at 75 MHz, two at 200 MHz, or one of each.

Combined sequence
~~~~~~~~~~~~~~~~~

The rule that a verifier checks is this. The output sequence of a wide transmitter is, bit for bit, the
output of one narrow channel run on the combined sequence at one sample per clock, with the settings of
channel 2k and with the exceptions listed under wide rules below. The combined sequence is the sequence
of the pair's beats, each beat giving two entries, s(2t) from lane 2k and then s(2t+1) from lane 2k+1.

* Lane 2k's ``tvalid`` qualifies both samples of a beat. A beat with it low is an upstream gap and
  gives two gap entries. Lane 2k's ``tdd_tx_on`` is the TDD flag of both samples.
* Lane 2k+1's ``tvalid`` and ``tdd_tx_on`` are ignored while the pair is wide. The source must drive
  them equal to lane 2k's whenever the pair carries a wide carrier, so that a reset, which returns
  the pair to narrow mode with identity stages and CFR and the power limit off, passes the combined
  stream through unchanged on both lanes until firmware sets the bit again.
* Both lanes' outputs of a beat leave in the same cycle with equal ``tx_out_valid``. Output y(2t) is on
  lane 2k and y(2t+1) on lane 2k+1.
* Every unit sees the combined sequence: the CFR peak windows and pulses, the gain table, the memory
  taps and cross terms of the polynomial stage (lead included), the TDD gating and the output ramp
  span both lanes.
* Every stage of both lanes holds the same tables, banks, identity flags, versions and pairing. The
  solver's table and pairing writes for channel 2k go to both lanes. The pulse written through channel
  2k goes to both lanes' CFR stages.

Latency
~~~~~~~

The latency is constant within each mode. In wide mode the CFR stages take 29 cycles each instead of
44, because a peak's window closes after half as many beats.

============================  =================  =========================
Build                         Narrow (cycles)    Wide (cycles)
============================  =================  =========================
``CROSS_TERMS`` > 0           127                97
``CROSS_TERMS`` = 0           126                96
============================  =================  =========================

A sample presented in cycle c leaves in cycle c + 97 in the default build, whichever lane it is on.

Sample index and swaps
~~~~~~~~~~~~~~~~~~~~~~

The sample index of a wide transmitter counts its valid samples, two per valid beat: the even lane's
sample of valid beat t has index 2t and the odd lane's 2t+1. The next sample index of COMMIT's LATE
test is twice the number of valid beats so far.

* ``sample:T`` tags the valid beat whose beat index is T/2 rounded down. For an even T both lanes
  swap on that beat. For an odd T the odd lane swaps on that beat and the even lane on the next
  cycle, valid or gap, so samples before T use the old bank and samples from T on the new one, and
  the COMMIT completes once that next cycle has entered. WAIT_TIMEOUT applies only until the tagged
  beat has entered, so a gap after an odd T can neither hang the COMMIT nor leave the lanes on
  different banks.
* ``now`` tags the next beat, and ``next_tdd`` the first beat with a high TDD flag that follows one
  with a low flag, so both swap at an even sample.
* A rollback and CLEAR act on a beat, at an even sample, as ``now`` does.
* LATE, the timeouts and the 2^24 limit count samples and clocks as in narrow mode.

Wide rules
~~~~~~~~~~

Where a narrow rule cannot be kept at two samples per clock, wide mode follows the rule below, stated
in samples of the combined sequence. The reference model applies exactly these.

* CFR. A peak in one lane and the other lane's sample of the same beat are never both peaks, so a stage
  finds at most one peak per beat. Generator allocation is the narrow rule (a generator that takes
  peak q is free again for peak q+63), and the skipped-peak count of channel 2k counts both lanes.
  ``units/cfr.rst`` gives the implementation.
* Power limit, meters and counters. They are kept per transmitter in channel 2k and sum both lanes.
  The exact block, trip and ramp timing in samples is given in ``units/actuator.rst`` (wide mode).
* Mode change. The combined sequence starts from zero history, as after a reset (below).

Channel 2k+1 of a wide pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While pair k is wide:

* A command addressed to channel 2k+1 needs no slot and completes with BAD_CHANNEL, as a channel
  that is not built does.
* A write to one of channel 2k+1's writable registers (LOOP_DELAY, SETTLE, CFR_THRESHOLD,
  CFR_WINDOW, PULSE_ADDR, PULSE_DATA, PLIM_THRESHOLD, PLIM_CONFIG) or to its PAIRING completes with
  PSLVERR and changes nothing. Those registers read back the values they hold.
* Its STATUS, EP, SNAP_STATUS, SNAP_EP, METER_IN, METER_OUT, SAT_COUNT and CFR_SKIPPED read zero.
* Its coefficient window reads its own copies, which the mode change left as identity.

Mode change
~~~~~~~~~~~

A write to WIDE_MODE that changes the bit of a pair is accepted only while both channels of that pair
are IDLE and neither has a command queued or running. Otherwise the write completes with PSLVERR and
no bit changes. A write that changes no bit completes normally. Bits of pairs that are not built read
zero and ignore writes, and in a build with ``WIDE_MODE`` = 0 the register reads zero.

Let the access phase of an accepted write that changes the bit of pair k end at the edge that ends
cycle A. The new mode holds from cycle A+1, and the change then acts on both channels of the pair
only:

* both channels are cleared as CLEAR clears them (identity banks and copies, pairing of both banks
  disabled, nothing staged, no EP history, round 0, versions 0, the lease ended and a capture of
  either channel invalidated), without a completion record;
* both lanes' CFR stages read their pulse as the unit impulse until all 63 taps of the stage are
  written again;
* both lanes' sample paths return to the state that reset leaves: peak detectors, generators and the
  CFR sideband idle, every delay line read as zero history, the power-limit window empty and not
  tripped, the output gain at one, the sample index at zero and no commit armed.

Samples transferred on either lane up to and including cycle A+1 are dropped, and both lanes output
invalid zero samples until the first sample transferred from cycle A+2 on leaves. The new sequence
(combined or per lane) starts at index 0 from zero history. Other pairs are not disturbed.

Observation in wide mode
~~~~~~~~~~~~~~~~~~~~~~~~

``s_axis_obs_tdata`` carries two observation samples per beat, the earlier in bits [27:0]. A capture
of a narrow channel uses the low half only. A capture of a wide transmitter takes both samples of
every beat, tagged 2k, and ``orx_wide`` is high while such a capture's switch position is selected.
``orx_sel`` names channel 2k.

``orx_sel`` and ``orx_wide`` change only between captures. Before a capture the block switches when
``orx_sel`` would change, when ``orx_wide`` would change, or when an accepted WIDE_MODE write has
changed the pair that ``orx_sel`` names since the last switch. Every switch waits the channel's SETTLE
cycles with ``orx_en`` high at the new position before the capture can start. A switch between two
narrow positions keeps the timing of narrow mode. Every other switch (into or out of a wide position,
between two wide positions, or after a mode change of the selected pair) first drives ``orx_en`` low
for one cycle, so the receiver sees every change of rate while it is off. The cycle-by-cycle timing
is given in ``units/observation.rst``.

CAPTURE len, the capture margin, the ALIGN window, LOOP_DELAY and the capture-memory window count
samples of the transmitter. In wide mode len must be even, and an odd len completes with BAD_COMMAND.
A wide capture records W = len + 140 samples (len + 136 without cross terms) in W/2 beats, the
reference from both lanes and the observation from both halves, and the memory holds sample i of the
window at word i in both modes. An observation window that starts at an odd sample (odd LOOP_DELAY)
takes its first sample from the high half of a beat. A beat with a tag other than 2k, with
``tvalid`` low, with a low TDD flag on the reference, or a power-limit trip aborts the capture as in
narrow mode. Alignment, correlation, the solver and LMS process a wide capture as a sequence of
samples, one per clock, unchanged, and the replica regenerates the wide actuator's output exactly.

Commands
--------

Firmware drives adaptation through a 16-entry command queue. A command is two 32-bit words. Writing
CMD_WORD0 holds the first word, and writing CMD_WORD1 pushes both into the queue.

Encoding
~~~~~~~~

=========  ==========  ==========================================================================
Word       Bits        Field
=========  ==========  ==========================================================================
0          [3:0]       opcode
0          [7:4]       channel
0          [15:8]      tag, returned in the completion record
0          [31:16]     argument A (per opcode)
1          [31:0]      argument B (per opcode)
=========  ==========  ==========================================================================

===========  ======  ===================================================  ====================================
Command      Opcode  Argument A                                           Argument B
===========  ======  ===================================================  ====================================
CAPTURE      1       [12:0] len, 64 to 3956 (3960)                        [0] trig: 0 now, 1 tdd_on
ALIGN        2       [6:0] win, 1 to 64                                   unused
SOLVE        3       [1:0] stage, 0 = poly; [4] mode: 0 ila, 1 two_pass;  unused
                     [13:8] lambda exponent e, 1 to 63, lambda = 2^-e
LMS          4       [1:0] stage, 1 = lut; [13:8] mu exponent e, 4 to 31  [7:0] sweeps, 1 to 255
COMMIT       5       [1:0] at: 0 now, 1 sample, 2 next_tdd                T, valid-sample index (at = sample)
VERIFY       6       unused                                               unused
STATUS       7       unused                                               unused
CLEAR        8       unused                                               unused
===========  ======  ===================================================  ====================================

Unused bits are ignored. Opcode 0 and 9 to 15, and any field outside its range, give BAD_COMMAND. The
longest capture is 3956 samples (3960 in a build without cross terms), because the 4096-word capture
memories also hold 65 lags on each side of the search, three Farrow taps, three memory taps, and with
cross terms one lead and three lags (140 words, 136 without), whatever ALIGN later asks for. SOLVE
also checks the pairing it copies at dispatch (cross terms above).

Dispatch
~~~~~~~~

Each channel has one command slot that runs one command at a time. Commands of one channel complete in
the order they were pushed. The dispatcher takes, at most once per cycle, the oldest queued command
whose channel slot is free, so a busy channel never blocks commands of other channels behind it. A
command whose channel field is ``NUM_CHANNELS`` or more needs no slot and completes with BAD_CHANNEL
when it is the oldest command the dispatcher can take. The channel field of its completion record is
the low three bits of the field.

Checks are made when a command is dispatched, in this order: BAD_CHANNEL, BAD_COMMAND, FAULT (the
channel is in FAULT and the command is not STATUS or CLEAR), then the command's own checks below. A
failed command changes no active coefficients, clears the staged flag of the stage it was producing,
and the queue continues. The one exception to an untouched shadow is a SOLVE or LMS that a power-limit
trip aborts while it writes its result. The job writes the shadow bank node by node and then the
shadow copy in the coefficient store.

* Aborted in the table writes, the shadow bank holds some new nodes and the copy is unchanged. A
  shadow bank that was identity stays identity, since not every node was written. A shadow bank that
  held a table now holds a mixture of old and new nodes.
* Aborted in the store, the shadow bank holds the whole new table and has left identity, and the copy
  is partly written with its identity flag cleared.

In both cases the shadow window reads the copy as it is, until CLEAR, which the channel in FAULT
needs anyway. CLEAR also empties the record of written nodes, so no later job can complete a bank
that an aborted job began.

The shared engines (capture, alignment, solver) are granted round-robin among the channel slots that
request them. Every command ends with exactly one completion record.

Status codes
~~~~~~~~~~~~

====  ===============  =================================================================================
Code  Name             Returned when
====  ===============  =================================================================================
0     OK               the command did what it asks
1     ROLLED_BACK      VERIFY, SOLVE or LMS found that the unverified commit raised EP and swapped it back
2     BAD_COMMAND      unknown opcode or a field out of range
3     BAD_CHANNEL      channel field at or above ``NUM_CHANNELS``, or the odd lane of a wide pair
4     STATE            the command is not allowed in the channel's state, or SOLVE while a table
                       candidate is staged, or LMS while a polynomial candidate is staged
5     NOT_CONVERGED    LMS before the polynomial stage of the channel has converged
6     NO_CAPTURE       ALIGN, SOLVE or LMS without a valid capture of this channel in the buffer, or
                       VERIFY before any CAPTURE of this channel
7     STALE_CAPTURE    SOLVE or LMS on a capture whose recorded bank versions differ from the active ones
8     NOT_ALIGNED      SOLVE or LMS on a capture that has not been aligned, or VERIFY before any ALIGN
9     ALIGN_RANGE      ALIGN or VERIFY found no acceptable correlation peak inside the window
10    CAPTURE_ABORT    the capture of CAPTURE or VERIFY was aborted
11    SINGULAR         the equilibrated matrix has a zero diagonal or a pivot below SINGULAR_THRESHOLD
12    NOTHING_STAGED   COMMIT with no staged candidate
13    LATE             COMMIT at a sample index that is not 1 to 2^24 samples ahead
14    TIMEOUT          a trigger or a commit tag was not seen within WAIT_TIMEOUT cycles
15    FAULT            the channel is in FAULT, or entered it while the command ran
====  ===============  =================================================================================

Channel states
~~~~~~~~~~~~~~

==========  ====  ===================================================================
State       Code  Meaning
==========  ====  ===================================================================
IDLE        0     identity coefficients, no polynomial committed since reset or CLEAR
POLY        1     a polynomial has been committed and kept
TABLE       2     a gain-table candidate has been committed
TRACKING    3     successive table rounds meet the convergence test
FAULT       4     the power limit tripped
==========  ====  ===================================================================

IDLE goes to POLY on the first polynomial commit, POLY to TABLE on the first table commit, TABLE to
TRACKING when successive LMS rounds meet the convergence test, and any state goes to FAULT when the
channel's power limit trips. Only CLEAR leaves FAULT. A rollback returns the channel to the state it had
before the rolled-back commit, so a rollback of the only polynomial commit returns POLY to IDLE and a
rollback of the first table commit returns TABLE to POLY. A table test that fails moves TRACKING back
to TABLE. SOLVE is not allowed in TABLE and TRACKING, so the polynomial stage stays frozen while the
table adapts.

Command behaviour
~~~~~~~~~~~~~~~~~

CAPTURE ch len trig
   Allowed in every state but FAULT. The command waits until the channel holds the capture buffer
   lease (see below), then switches the observation receiver if needed, waits the settling time and
   waits for the trigger: ``now`` starts at once, ``tdd_on`` starts at the first reference sample whose
   TDD flag is high. A trigger not seen within WAIT_TIMEOUT cycles completes with TIMEOUT. A
   successful capture records the channel, a capture number and the active version of both stages, and
   invalidates any earlier alignment. An aborted or timed-out capture leaves no valid capture and ends
   the lease. The command remembers len and trig for VERIFY.

ALIGN ch win
   Needs this channel's valid capture (else NO_CAPTURE). Searches lags −(win+1) to +(win+1) around the
   loop delay. A peak exactly at ±win aligns. The complex gain is fitted over the samples of the
   capture that EP sums (next section). ALIGN_RANGE is returned when the best lag is one of the
   two extra lags, when the normalised correlation peak is below ALIGN_MIN_PEAK, or when either signal
   has zero energy. The energy of the observation counts only the samples that EP sums, so ALIGN_RANGE
   is also returned when EP_PEAK leaves out every sample. The command remembers win for VERIFY.

SOLVE ch stage=poly mode lambda
   Allowed in IDLE and POLY, else STATE. STATE also when a table candidate is staged. Then NO_CAPTURE,
   NOT_ALIGNED and STALE_CAPTURE are checked. When the channel has an unverified commit, the EP of the
   capture is tested first exactly as VERIFY does, and a rise rolls the commit back, completes with
   ROLLED_BACK and stages nothing. Otherwise the solver fits the postdistorter (ILA) or the
   postdistorter and then the predistorter (two_pass), and completes with SINGULAR (nothing staged) or
   OK (the result is staged in the shadow bank of the polynomial stage). Where the equilibrated matrix
   R' of the staged fit (``units/solver.rst``) has a condition number of at most 1e3, the staged
   coefficients lie within 1e-3 (relative, in the 2-norm of the coefficient vector) of the
   least-squares solution of the same correlation sums, equilibrated and regularized with the same
   lambda. Beyond that the accuracy is that of a binary32 Cholesky and is not bounded. The lease ends
   when the command completes with OK, SINGULAR or ROLLED_BACK.

LMS ch stage=lut mu sweeps
   Allowed in POLY once converged, in TABLE and in TRACKING. In IDLE, and in POLY before convergence,
   it completes with NOT_CONVERGED. The checks are made in the order NOT_CONVERGED, STATE (a
   polynomial candidate is staged), NO_CAPTURE, NOT_ALIGNED, STALE_CAPTURE. When the channel has an
   unverified commit, the EP of the capture is tested first exactly as VERIFY does, and a rise rolls
   the commit back, completes with ROLLED_BACK and stages nothing. Otherwise the solver adapts the
   gain table from its active bank by per-entry LMS over the aligned capture, ``sweeps`` times with
   step mu = 2^-e (``units/lms.rst``), writes every node of the result into the shadow bank of the
   gain table and completes with OK. The table candidate is then staged with the EP of the capture as
   its baseline. When any real or imaginary part of the adapted table is not finite or lies outside the
   18-bit table range (magnitude 4 or more), LMS completes with SINGULAR, writes nothing and stages
   nothing. The lower bound of 4 on the mu exponent keeps the update loop stable with its update delay
   for every envelope up to full scale (``units/lms.rst``). The lease ends when the command completes
   with OK, SINGULAR or ROLLED_BACK.

COMMIT ch at
   Allowed in every state but FAULT. NOTHING_STAGED when neither stage holds a staged candidate. For
   ``at = sample`` the command completes with LATE unless (T − next sample index) mod 2^32 lies in
   1 to 2^24, where the next sample index is the index the channel's next valid input sample will
   get (the first valid sample after reset has index 0). The tag is placed on the next sample
   (``now``), on the valid sample with index T (``sample``), or on the first sample with a high TDD
   flag that follows a sample with a low flag, counted from the arming (``next_tdd``). If the tag has
   not entered within WAIT_TIMEOUT cycles the arm is dropped and the command completes with TIMEOUT,
   and the candidate stays staged. Once the tag has entered, the timeout no longer applies: the
   command completes with OK when every swapping stage has flipped, also if the channel trips its
   power limit in the meantime. The committed candidate becomes the active bank, the old active bank
   becomes the shadow marked previous, the stage's version number increments, a polynomial commit
   increments the round counter, and the commit is unverified until VERIFY or the next SOLVE or LMS
   measures it.

VERIFY ch
   Allowed in POLY, TABLE and TRACKING, else STATE. NO_CAPTURE before any CAPTURE and NOT_ALIGNED
   before any ALIGN of this channel. It recaptures with the last CAPTURE settings, aligns with the last
   ALIGN window and measures EP. Capture errors are returned as such. When the channel has an
   unverified commit and the rise test of the next section finds that EP rose, the commit is swapped
   back at the next sample and VERIFY completes with ROLLED_BACK. An unverified commit is also rolled
   back, with ROLLED_BACK, when the alignment of the recapture ends with ALIGN_RANGE, because a bank
   whose output cannot be aligned cannot be kept on air. Without an unverified commit ALIGN_RANGE is
   returned as such. Otherwise VERIFY completes with OK and only reports EP. A VERIFY therefore never reinstates a rejected
   bank. A VERIFY that rolls back ends its lease. A VERIFY that completes with OK leaves an aligned
   capture taken with the active versions, so a SOLVE may follow without a new CAPTURE.

STATUS ch
   Allowed in every state. Copies the channel's live status and EP into its snapshot registers and
   completes with OK.

CLEAR ch
   Allowed in every state. Sets identity in both banks of both stages at once, drops staged candidates,
   EP history and convergence, sets round 0 and state IDLE, clears the fault, ends the channel's lease,
   invalidates the channel's capture, sets both version numbers and the live EP to zero and ramps the
   output gain back up. The CAPTURE and ALIGN settings remembered for VERIFY are kept. Completes with
   OK.

Error power, verification and convergence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``EP = Σ|x_al − y~|² / Σ|x_al|²`` over the aligned window, in binary32, where x_al is the aligned reference
and y~ the gain-normalised observation. Both sums leave out every sample n for which one of the samples
n − 2 .. n + 2 of the window has ``|x_al|²`` above ``EP_PEAK²``, with x_al in the stream's Q15 units and EP_PEAK
in the same units (2^15 is full scale). ALIGN leaves the same samples of the capture out of both sums
of its gain, so the gain minimises the error that EP measures (``units/observation.rst``, complex
gain). Every SOLVE, LMS and VERIFY measures the EP of the bank versions that were active during its
capture, and the channel's live EP register shows the last one measured.

The peaks are left out because they make EP a poor measure of one capture. On the closed-loop PA of the
tests, two 1,024-sample captures of one steady bank give EPs up to five times apart with every sample
counted, and at most 1.8 times apart with the samples around the largest 0.1 % of the envelope left
out, while a PA whose long-run EP is four times higher is still told apart in every capture
(``units/observation.rst``, error power accuracy). EP_PEAK should sit at the 0.1 % CCDF amplitude of the
channel's signal. Its reset value suits a signal of rms 0.2 of full scale. At or above full scale no
sample is left out.

* Baseline. A candidate staged by SOLVE or LMS carries as baseline the EP of the capture it was fitted
  from. After its COMMIT it is the unverified commit of the channel.
* Verification. The first EP measured with an unverified commit active (by VERIFY, or by the next SOLVE
  or LMS before it writes anything) is compared with the baseline. If EP > baseline · (1 +
  VERIFY_MARGIN) + VERIFY_FLOOR the commit is rolled back: the previous bank is swapped in at the next sample, the
  shadow becomes empty, the version number and (for a polynomial) the round counter are restored, and
  the command completes with ROLLED_BACK. Otherwise the commit is kept and counts as verified.
* Convergence. Every kept polynomial version gets one EP, the first EP measured with it active. When
  version v gets its EP and the kept version before it has one, the channel is converged if
  ``|EP(v) − EP(v−1)| < CONV_THRESHOLD``. Rolled-back versions and failed rounds never enter the test.
  Three rounds of CAPTURE, ALIGN, SOLVE, COMMIT and VERIFY therefore give the test two chances. The
  version that identity commits (version 0 after reset or CLEAR) never gets an EP. A SOLVE that ends
  with SINGULAR records the EP it measured for the active version but does not run the test, so it
  never changes the converged flag. An LMS in POLY that measures an unverified polynomial commit runs
  the polynomial test as SOLVE would. When that test clears the converged flag the LMS still completes
  and stages its table, because its checks were made at dispatch, and a later LMS in POLY completes
  with NOT_CONVERGED. The converged flag does not change in TABLE and TRACKING.
* Table convergence. Every kept table version gets one EP in the same way, and the same test on
  successive kept table versions moves TABLE to TRACKING when it passes and TRACKING to TABLE when it
  fails. Table version 0, the identity table that the polynomial rounds ran with, never gets an EP, so
  the first test compares the second and first kept table versions.

The rise test is computed in binary32 as ``limit = fma(baseline, VERIFY_MARGIN, baseline)``, then
``limit = limit + VERIFY_FLOOR``, and the commit rolls back when EP > limit. The reset values come
from the same measurement as EP_PEAK. Two captures of one steady bank differed by at most 1.81 times,
so a margin of 0.875 keeps a steady bank, and a bank three times worse still lands above the limit.
The floor of 1e-7 covers the absolute terms of the EP sums and the converter (together about 4e-8). The convergence test is
``d = fma(EP(v−1), −1, EP(v))`` in binary32 and passes when ``|d| < CONV_THRESHOLD``.

Before convergence the EP of one bank can differ between two 1,024-sample captures by more than
VERIFY_MARGIN allows, so VERIFY can roll back a refit that is better than the bank it replaced. After
ROLLED_BACK the previous bank is active again, and firmware repeats the round (CAPTURE, ALIGN, SOLVE,
COMMIT and VERIFY), which refits from that bank. Firmware repeats one round at most twice and treats a
third rollback of the same round as a real worsening. On the closed-loop PA of the tests, 1.6 % of the
window pairs of a one-round-old bank roll back its better refit, so three such rollbacks in a row on
independent captures happen by chance about once in 250,000 rounds (``testplan.rst``, rollback in the
three-round test). Bring-up on the longest capture makes these rollbacks rarer, at about three times the
time of a round.

Capture buffer lease
~~~~~~~~~~~~~~~~~~~~

There is one capture buffer. A CAPTURE or VERIFY leases it to its channel before it captures. The lease
ends when that channel completes a SOLVE or LMS on it, on CLEAR of the channel, when the channel
captures again, after a failed capture, after a VERIFY that rolls back, or when another channel is
waiting and the owner has had no buffer command (CAPTURE, ALIGN, SOLVE, LMS, VERIFY) queued or running
for LEASE_TIMEOUT cycles. On FAULT the running job of the channel is aborted and the lease ends only
when the capture, alignment and solver engines have all reported that they stopped. Waiting channels
are granted the buffer round-robin. A capture by another channel invalidates the buffer for the old
owner, whose later ALIGN, SOLVE or LMS completes with NO_CAPTURE.

Requests that meet
~~~~~~~~~~~~~~~~~~

============================================  ===================================================================
Case                                          Outcome
============================================  ===================================================================
push and pop of the command queue in one      both happen, the count is unchanged
cycle
push to a full queue                          PSLVERR, the command is dropped, the sticky overflow flag and
                                              IRQ_OVERFLOW are set
completion FIFO full                          channel slots hold their finished results until firmware pops a
                                              record; records are written in the order the slots finish
two slots finish in the same cycle            the lower channel's record is written first
two channels want an engine                   round-robin grant
two channels wait for the buffer              round-robin once the lease ends
capture window access during a capture,       PSLVERR, reads zero
ALIGN, SOLVE, LMS or VERIFY
coefficient window access while the solver    PSLVERR, reads zero
runs any job
PAIRING write while a SOLVE of that channel   PSLVERR, the register keeps its value; a write to another
is queued or running                          channel's PAIRING completes normally
PAIRING write in the cycle that a SOLVE of    the write is refused, because the SOLVE is queued from the
the channel is pushed or completes            push and running until its record is written
lease held but no job running                 window accesses complete normally
CLEAR while a COMMIT of the channel is armed  CLEAR waits in the queue behind the COMMIT, which completes first
                                              (OK or TIMEOUT)
reset while a commit is armed or a tag is in  the arm and the tag are lost, both stages return to identity with
flight                                        bank select 0
power-limit trip during a job of the channel  the job is aborted and completes with FAULT, the lease ends once
                                              the engines have stopped. A capture that had completed before the
                                              trip, a VERIFY's own included, stays valid. Only a capture that
                                              the trip aborts leaves none
power-limit trip while a COMMIT tag is in     the swap completes and COMMIT completes with OK; the channel is
flight                                        then in FAULT
SOLVE while a table candidate is staged,      STATE, the staged candidate is kept
or LMS while a polynomial candidate is
staged
shadow write while a commit is armed          never happens: SOLVE and LMS of the same channel wait behind the
                                              COMMIT in the queue
power-limit trip in the cycle of a CLEAR      the trip wins and the channel stays in FAULT
power-limit trip after a rollback tag has     the rollback completes and the command completes with ROLLED_BACK
entered
a CAPTURE of another channel is granted the   the old buffer tag is invalid from the grant, before the capture
buffer                                        starts
============================================  ===================================================================

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Reads of unmapped addresses return zero,
writes to them and to read-only registers are ignored, and neither raises PSLVERR. A value written out
of its range is clamped: CFR_WINDOW fields to 1 .. 8, ALIGN_CORR_LEN to 64 .. the longest capture
(3956, or 3960 without cross terms), and a PULSE_ADDR tap of 63 becomes 0. Register accesses
complete with ``pready`` high in the access phase. Window reads insert wait states until the data
returns.

Global registers
~~~~~~~~~~~~~~~~

=======  ==================  ======  ===========  ===============================================================
Offset   Name                Access  Reset        Description
=======  ==================  ======  ===========  ===============================================================
0x000    ID                  RO      0x48445031   block identifier
0x004    BUILD               RO      build        [3:0] NUM_CHANNELS, [7:4] POLY_ORDER, [11:8] MEMORY_DEPTH,
                                                  [18:12] LUT_NODES, [22:20] CROSS_TERMS, [24] WIDE_MODE
0x008    VERSION             RO      0x00010001   release, [31:16] major and [15:0] minor (1.1)
0x010    CMD_WORD0           RW      0            first command word
0x014    CMD_WORD1           WO      0            second command word, a write pushes the command
0x018    QUEUE_STATUS        RO/W1C  0            [4:0] queued commands, [12:8] completion records,
                                                  [16] sticky overflow (W1C)
0x01C    COMPLETION          RO      0            a read returns the oldest record and removes it:
                                                  [3:0] status, [7:4] opcode, [10:8] channel, [23:16] tag,
                                                  [31] valid. Empty FIFO reads zero
0x020    IRQ_STATUS          W1C     0            [0] completion written, [1] queue overflow,
                                                  [2] channel entered FAULT, [3] completion FIFO became full,
                                                  set in the cycle after bit 0 of the record that makes the
                                                  count 16
0x024    IRQ_ENABLE          RW      0            enables for IRQ_STATUS bits
0x030    CONV_THRESHOLD      RW      0x3A800000   binary32, 2^-10
0x034    SINGULAR_THRESHOLD  RW      0x37800000   binary32, 2^-16
0x038    VERIFY_MARGIN       RW      0x3F600000   binary32, relative, 0.875
0x03C    WAIT_TIMEOUT        RW      0x00100000   cycles
0x040    LEASE_TIMEOUT       RW      0x00010000   cycles
0x044    ALIGN_CORR_LEN      RW      256          [12:0] correlation length of the delay search, 64 to the longest capture
0x048    ALIGN_MIN_PEAK      RW      0x3F000000   binary32, minimum normalised correlation peak, 0.5
0x04C    VERIFY_FLOOR        RW      0x33D6BF95   binary32, absolute EP allowance of the rise test, 1e-7
0x050    EP_PEAK             RW      0x00002E00   [15:0] amplitude above which EP leaves samples out, 2^15 is
                                                  full scale
0x054    WIDE_MODE           RW      0            [k] pair k (channels 2k and 2k+1) is one wide transmitter
                                                  (wide mode)
0x080    PAIRING             RW      0            cross-term pairing of channel c at 0x080 + 4c, term j in byte j:
                                                  [8j] enable, [8j+3:8j+1] d, [8j+6:8j+4] l (signed)
=======  ==================  ======  ===========  ===============================================================

PAIRING of a channel that is not built, and the bytes of terms at or above ``CROSS_TERMS``, read zero
and ignore writes. Bit 8j+7 reads zero. A build without cross terms has no PAIRING registers, and the
addresses read zero. A PAIRING write is refused with PSLVERR while a SOLVE of the channel is queued or
running (cross terms).

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. An event in the same cycle as a W1C
write of its bit leaves the bit set.

Channel registers
~~~~~~~~~~~~~~~~~

Channel ``c`` has a block at 0x100 + 0x40·c. Channels at or above ``NUM_CHANNELS`` read zero.

=======  =================  ======  ==========  ===================================================================
Offset   Name               Access  Reset       Description
=======  =================  ======  ==========  ===================================================================
0x00     STATUS             RO      0           [2:0] state, [15:8] round, [16] converged, [17] fault,
                                                [18] polynomial staged, [19] table staged, [20] commit armed,
                                                [21] lease held, [22] valid capture, [23] aligned
0x04     EP                 RO      0           binary32, last EP measured
0x08     SNAP_STATUS        RO      0           STATUS at the last STATUS command
0x0C     SNAP_EP            RO      0           EP at the last STATUS command
0x10     LOOP_DELAY         RW      0           [15:0] cycles from the reference tap to the observation input
0x14     SETTLE             RW      256         [15:0] cycles to wait after an observation switch
0x18     CFR_THRESHOLD      RW      0x80008000  [15:0] stage 1, [31:16] stage 2 amplitude threshold, 2^15 is full
                                                scale; at or above full scale the stage is disabled
0x1C     CFR_WINDOW         RW      0x00000404  [3:0] stage 1, [11:8] stage 2 peak half-window, 1 to 8
0x20     PULSE_ADDR         RW      0           [5:0] tap 0 to 62, [8] stage (0 is stage 1)
0x24     PULSE_DATA         WO      0           writes {q[31:16], i[15:0]} to the tap at PULSE_ADDR, then the tap
                                                advances by one (62 wraps to 0)
0x28     PLIM_THRESHOLD     RW      0xFFFFFFFF  power-limit threshold, mean power per sample over the window
0x2C     PLIM_CONFIG        RW      0           [3:0] block size 2^b samples, [8] limit enable,
                                                [15:12] meter window 2^(p+8) samples
0x30     METER_IN           RO      0           latched input power
0x34     METER_OUT          RO      0           latched output power
0x38     SAT_COUNT          RO      0           saturated samples
0x3C     CFR_SKIPPED        RO      0           peaks skipped because every pulse generator was busy
=======  =================  ======  ==========  ===================================================================

The formats of the meters, the power limit and the counters are given in ``units/actuator.rst``, and
the pulse format in ``units/cfr.rst``.

A CFR stage keeps the unit impulse as its pulse until all 63 of its taps have been written through
PULSE_DATA since reset, in any order, so a partly written pulse is never applied. CLEAR does not change
the pulses. Once a stage has left the impulse, a tap written while the stage emits a pulse takes effect
for that pulse with either its old or its new value.

Memory windows
~~~~~~~~~~~~~~

=================  =========  ===============================================================================
Byte address       Access     Contents
=================  =========  ===============================================================================
0x10000 – 0x13FFC  RO         reference capture memory, word a at 0x10000 + 4a, {q, i}
0x14000 – 0x17FFC  RO         observation capture memory, word a at 0x14000 + 4a, {q, i} sign-extended to 16 bits
0x18000 + 0x1000c  RO         coefficient readback of channel c, binary32 words:
                              0x000 + 8j polynomial active copy, re then im of coefficient j = (k−1)·M + m,
                              0x100 + 8j polynomial shadow copy,
                              0x200 + 8i gain table active copy, node i,
                              0x400 + 8i gain table shadow copy, node i,
                              0x600 + 8i cross coefficient i of the active copy,
                              0x700 + 8i cross coefficient i of the shadow copy,
                              0x800 pairing of the active bank, 0x804 pairing of the shadow bank,
                              in the PAIRING format
=================  =========  ===============================================================================

The coefficient window of a channel that is not built reads zero without an error. A copy with its
identity flag set reads as identity (coefficient j = 0 is 1.0 and the others zero, every
table node 1.0, every cross coefficient zero and the pairing zero). Cross coefficients of a disabled
term read zero. Writes to a window complete with PSLVERR. A window access while a job is writing or
reading that memory completes with PSLVERR and reads zero (see the table of requests that meet).

Interrupt
---------

``irq`` is a level output. Firmware normally enables IRQ_COMPLETION, pops every record from COMPLETION,
then clears the bit by writing one to it.
