Architecture
============

Hadleigh-DPD sits between the baseband and the JESD204 transport of a 4T4R radio unit. Every
transmitter has its own sample-rate path: two peak-cancellation stages, the gain table, the
memory-polynomial actuator and the protection logic. Everything that does not have to run at sample
rate exists once and is time-shared by the channels: observation capture, alignment, correlation, the
binary32 solver, the sequencer and the registers.

.. code-block:: text

   s_axis_tx[c] -> ingress -> hdp_cfr (2 stages) -x-> hdp_lut -v-> hdp_mpoly -u-> hdp_prot -> tx_out[c]
                                                  |
                                          reference tap x[c]
                                                  |
   s_axis_obs --(tdest)--> hdp_cap --> ref and obs RAM 4096x32 --> hdp_align --> hdp_corr --> hdp_solve
                             |                                    (replica)              |
                        orx_sel, orx_en                                       shadow-table writes
   APB --> hdp_regs <--> hdp_seq (command queue, channel states, lease, commits, rollback)

Units
-----

=============  ==================================================================  ================
Unit           Function                                                            Note
=============  ==================================================================  ================
hdp_ingress    input register, TDD sampling, valid-sample index, commit tagger     units/actuator
hdp_cfr        two peak-cancellation stages with four pulse generators each         units/cfr
hdp_mag        pipelined CORDIC envelope to table index and fraction                units/actuator
hdp_lut        interpolated complex gain table, two banks                          units/actuator
hdp_mpoly      memory polynomial as M interpolated 64-node tables and up to four   units/actuator
               cross-term tables, two banks with their pairing
hdp_prot       TDD gating, power limit and ramp, meters, saturation count          units/actuator
hdp_cap        observation grant, switch control, capture into two RAMs            units/observation
hdp_align      delay search, fractional delay, Farrow filters, gain, replica       units/observation
hdp_corr       orthogonal basis, four complex MAC lanes, binary32 results, LMS     units/observation
               samples
hdp_solve      complex binary32 FMA, microcoded Cholesky, solves, conversion,      units/solver,
               per-entry LMS                                                       units/lms
hdp_seq        command queue, dispatch, channel states, lease, commit, rollback    units/control
hdp_regs       APB4 registers, windows, interrupt                                  units/control
=============  ==================================================================  ================

Units are connected by SystemVerilog interfaces with modports (``rtl/hdp_*_if.sv``). The top level
``hdp_top`` has flat ports only and instantiates one ingress, CFR, gain table, polynomial stage and
protection unit per channel.

Sample-path latency
-------------------

The latency is a fixed number of register stages, the same for every sample, gap pattern and swap.

=====================  ==============================  ==============================
Stage                  Narrow (cycles)                 Wide (cycles)
=====================  ==============================  ==============================
ingress register       1                               1
hdp_cfr stage 1        44                              29
hdp_cfr stage 2        44                              29
hdp_lut                15                              15
hdp_mpoly              18 (17 without cross terms)     18 (17 without cross terms)
hdp_prot               4                               4
egress register        1                               1
total, port to port    127 (126 without cross terms)   97 (96 without cross terms)
=====================  ==============================  ==============================

The requirement is at most 128 cycles, so one cycle remains in a build with cross terms. The extra
cycle is the look-ahead of the leading cross term. A CFR stage is shorter in wide mode because its
peak window closes after half as many cycles (wide mode below).

Memories
--------

* Gain tables and polynomial tables keep even and odd nodes in two 1R1W register files each, so the
  interpolation reads both nodes in one cycle. The RAM wrapper picks the macro by placed area
  (``units/actuator.rst``).
* The two capture memories are 4096 x 32 each, built from two ``fakeram7_2048x39`` macros behind
  ``hdp_ram_sp``.
* The solver's working matrix sits in 1R1W register files and the per-channel coefficient store in a
  single-port memory, both through the RAM wrappers. The store is not reset, so every copy carries an
  identity flag.

Number formats
--------------

==========================  ====================================================================
Signal                      Format
==========================  ====================================================================
transmit samples            16-bit signed I and Q, full scale 1.0 = 2^15
observation samples         14-bit signed I and Q, full scale 2^13, stored sign-extended to 16 bits
envelope                    node index and 12-bit fraction (4096 = one)
table gains                 18-bit signed I and Q, one = 2^15
correlation accumulators    48-bit, block-shifted per basis order
solver                      IEEE-754 binary32, complex as two words
error power, thresholds     binary32
==========================  ====================================================================

The exact rounding of every stage is given in the unit notes.

Orthogonal basis
----------------

The polynomial is fitted in an orthogonal form of the memory polynomial,
``psi_km(n) = s(n−m) q_k(|s(n−m)|)`` for k = 1 .. K and m = 0 .. M−1, with coefficient index
j = (k−1)·M + m and

.. math::

   q_k(r) = \sum_{l=1}^{k} (-1)^{l+k} \frac{(k+l)!}{(l-1)!\,(l+1)!\,(k-l)!} r^{l-1}

so q_1 = 1, q_2 = 4r − 3 and q_3 = 15r² − 20r + 6. A cross term j adds the columns
``s(n−d_j) q_k(|s(n−d_j−l_j)|)`` for k = 2 .. K. It leaves out k = 1, whose column is already the linear
column of memory tap d_j. The structure follows the generalized memory polynomial (A Generalized Memory
Polynomial Model for Digital Predistortion of RF Power Amplifiers), and its term set and ranges are this
block's own (``interface.rst``, cross terms). These are the polynomials orthogonal for an envelope
uniformly distributed on [0, 1]. They span the same space as the plain powers s|s|^(k−1), but the
equilibrated normal equations are orders of magnitude better conditioned, which binary32 needs. The
conversion to tables evaluates the same q_k at the 64 nodes r_j = j/63 of every tap.

Adaptation
----------

One polynomial round is CAPTURE, ALIGN, SOLVE and COMMIT, normally followed by VERIFY. The ILA fit uses
the basis on the normalised observation y~ and the target u regenerated bit-exactly from the captured
reference by the replica actuator. two_pass first fits the postdistorter P in the same way, loads the
replica with P, and fits the predistorter with the basis on the aligned reference and the target r_al,
the postdistorter's output on the captured reference delayed by the Farrow filter of the reference,
following the proposed structure in "Analysis of different predistortion structures and efficient
least-square adaptive algorithms" (section 4). The gain table adapts only after the polynomial stage has
converged, with the polynomial stage treated as part of the PA, following "Joint Polynomial and
Look-Up-Table Predistortion Power Amplifier Linearization" (section II-C). The LMS job sweeps the
aligned capture on the solver's complex FMA pipeline, one sample every 19 cycles with a fixed update
delay of six samples, and stages the whole table in the shadow bank (``units/lms.rst``).

Cycle budget of one ILA round (N = 1024, K·M = 15):

===========================================  ==========
Phase                                        Cycles
===========================================  ==========
CAPTURE (settle 256, margin, 1024 samples)   1,600
ALIGN (131 lags, 8 per pass, fine and gain)  7,000
replica load, 34 correlation passes          37,000
equilibration, Cholesky, solves, EP          8,000
conversion of 3 x 64 nodes, shadow writes    3,000
total, CAPTURE to commit-ready               56,600
===========================================  ==========

The requirement is under 60,000 cycles. With two cross terms enabled (n = 23) the round needs about 75
correlation passes and is budgeted at under 120,000 cycles. The measured figures are reported in the
README with the make target that measured each.

Wide mode
---------

The 200 MHz mode joins the sample paths of channels 2k and 2k+1 into one transmitter at two samples
per clock (737.28 Msps) instead of widening every channel. Lane 2k carries the even samples and lane
2k+1 the odd samples of the transmitter, which is addressed as channel 2k. No unit gets a second
datapath. Each lane keeps its units at one sample per clock, and wide mode changes where the taps of
the cross-sample delay lines come from (the partner lane, in the same beat or one beat earlier) and
whose writes and settings a lane takes. Every cross-lane path starts at a register of its source lane,
so a lane-source multiplexer is the only logic that a delay-line tap gains.

* The CFR peak window reads the interleaved envelope of both lanes. Generator g of each lane forms its
  lane's half of one pulse, two taps per beat, and the pulse store of each lane keeps a second layout of
  one parity per word for it. The pair's two excess paths are assigned by stage in wide mode, because a
  stage can then ask once per beat. The main-path delay is shorter in wide mode, so a generator pair is
  held for the 63 samples of its pulse, as a narrow generator is (``units/cfr.rst``).
* The gain table has no cross-sample state. The polynomial stage gets a two-way source on each position
  of its data and envelope-index lines, and every lane holds all tables (``units/actuator.rst``).
* The protection unit keeps the power window, the meters and the counters per transmitter.
* The ingress counts the transmitter's sample index on both lanes and places a commit tag on the beat of
  the target sample. For an odd target the even lane swaps one cycle later (``units/control.rst``).
* Each capture buffer macro holds one parity of the buffer index in both modes, so a wide capture writes
  both macros of both buffers in every beat. Alignment, correlation, the solver and LMS are unchanged
  and process a wide capture as a sequence of samples (``units/observation.rst``).

The interface specification states the rule that makes the mode verifiable (the combined sequence),
the wide rules, the mode change and the observation at two samples per beat.
