Table adaptation
================

The gain table of a channel adapts by per-entry LMS once its polynomial stage has converged. Following
the joint polynomial-and-table scheme (Joint Polynomial and Look-Up-Table Predistortion Power
Amplifier Linearization, section II-C), the polynomial stage is frozen during table adaptation and
counts as part of the PA, so the table sees a PA whose characteristic has only a small slope. The
update runs offline on the aligned capture, on the solver's complex FMA pipeline, and the result is
staged in the shadow bank of the gain table like a polynomial candidate.

An LMS job of channel ``ch`` with step exponent ``e`` (mu = 2^-e) and ``sweeps`` runs in five steps:

1. EP of the capture and the rise test, exactly as for SOLVE (``units/solver.rst``).
2. The active table copy of the channel is loaded (identity reads as 1.0 at every node).
3. The update loop sweeps the aligned capture ``sweeps`` times and accumulates the table change D.
4. The new table F = F0 + D is formed and checked against the 18-bit table range.
5. F is converted to fixed point, written into the shadow bank of the gain table and stored in the
   shadow table copy.

Sample stream
-------------

The solver asks hdp_corr for LMS passes. A pass with ``lms`` set, ``first`` n0 and ``count`` c asks
the aligned stream for ``start`` = n0 + 3 and ``count`` = c, so it returns the analysis samples
n = n0 .. n0 + c - 1 (the stream index is n + 3). No basis is built and no sums are formed. For every
sample hdp_corr pushes one ``hdp_lms_sample_t`` on the pass interface, in order, and gives ``done``
one cycle after the last push. The fields are

* ``x`` = x_al(n), the aligned reference, 18-bit Q15,
* ``e`` = x_al(n) - y~(n) per component, 19-bit, exact,
* ``node`` and ``frac``, the gain-table envelope of x_al(n): hdp_mag with ``LUT_NODES`` nodes on x_al
  saturated to 16 bits per component, exactly as the gain table of the actuator indexes its input
  (left node 0 .. N-2, fraction 0 .. 4096 with 4096 meaning one).

The solver requests passes of ``LMS_BLOCK`` = 16 samples (the last pass of a sweep takes the rest of
``len``) into a sample FIFO of two blocks, and asks for the next block whenever a block's worth of
room is free. One LMS pass is outstanding at a time, so the first two blocks are asked for back to
back and every later one when the FIFO has fallen to 16 entries. The update loop starts once the
first block has arrived. A pass returns its first sample within about 60 cycles, against 304 cycles
for a block in the loop, so the FIFO never runs empty while samples remain. The bound checker
asserts that it never does, because the update delay below holds only for an uninterrupted loop.

Formats
-------

The solver converts each pushed sample to binary32 without rounding:

* X = x 2^-15 and E0 = e 2^-15, complex,
* XM = X 2^-e, the reference scaled by the step (exact, because the smallest non-zero part of X is
  2^-15 and e is at most 31),
* W1 = frac 2^-12 and W0 = 1 - W1, real.

The table change D and every intermediate value are complex binary32 in the working store.

Update
------

The complex FMA computes ``cfma(a, b, c)`` with ``re = fma(-ai, bi, fma(ar, br, cr))`` and
``im = fma(ai, br, fma(ar, bi, ci))``, each fma rounded once to nearest even (``units/solver.rst``).
``conj(a)`` flips the sign of ai, ``-b`` flips both signs of b, and a real operand has an imaginary
part of +0. The samples of all sweeps form one sequence s = 0 .. len·sweeps - 1, and sample s is the
analysis sample n = s mod len. D starts at +0 in every node. For sample s with left node i:

=====  ================================  ====================================================
Step   Operation                         Meaning
=====  ================================  ====================================================
T0     cfma(D[i], W0, 0)                 weighted change of the left node
T1     cfma(D[i+1], W1, 0)               weighted change of the right node
E1     cfma(X, -T0, E0)
E      cfma(X, -T1, E1)                  e = x_al - y~ - dg x_al, dg the interpolated change
G      cfma(conj(XM), E, 0)              mu conj(x_al) e
U0     D[i] = cfma(G, W0, D[i])          update of the left node
U1     D[i+1] = cfma(G, W1, D[i+1])      update of the right node
=====  ================================  ====================================================

The error therefore counts the change of the table since the capture, dg x_al, as the change of the
observed output, which holds because the polynomial stage and the PA together are close to unity gain
once the polynomial has converged.

The reads of D in T0 and T1 of sample s see the updates of samples 0 .. s - 6 and none of the later
ones (``LMS_UPDATE_DELAY`` = 6), so the first six samples see D = 0. U0 and U1 read and write D in
place and see every earlier update, so no update is ever lost. This fixed delay is part of the
algorithm and the reference model reproduces it.

Schedule
~~~~~~~~

The loop issues one sample every ``LMS_FRAME`` = 19 cycles. The steps of one sample lie in five
successive frames, one frame apart because a result can be read 18 cycles after its issue:

=====  =====  ======================
Frame  Slot   Step
=====  =====  ======================
f      0, 1   T0, T1 of sample f
f      2      E1 of sample f - 1
f      3      E of sample f - 2
f      4      G of sample f - 3
f      5, 6   U0, U1 of sample f - 4
=====  =====  ======================

The frame length is set by the two updates. U1 of one sample and U0 of the next can hit the same
node, and the second must issue at least 18 cycles after the first, so the frame is 18 + 1 cycles.
With it the updates need neither a stall nor forwarding, and the table reads of a frame see exactly
the updates issued two frames or more before it. Slots 7 to 18 of every frame issue nothing. The loop runs
len·sweeps frames and four more to finish the last samples.

Implementation
~~~~~~~~~~~~~~

The loop is one microinstruction of the solver. Its issue logic is ``hdp_solve_lms``, which holds the
sample FIFO (32 entries of ``hdp_lms_sample_t`` in flops), asks for the blocks through
``hdp_solve_pass`` and steps a slot counter through the frame. Slots 0 to 6 are decoded into a
registered operation that enters the FMA pipeline of the solver one cycle later, with its sample
operands in place of the constants. Every operation uses the pipeline, the working store and the
write-back of the other programs.

A sample is popped in slot 15 of the frame before its own, converted in two register stages and
shifted into the first of five age registers at the frame boundary. Age k holds the sample whose step
of frame offset k issues in the current frame. The loop therefore starts in slot 15 of a frame that
issues nothing, and ends after slot 6 of its last frame.

During LMS the working store holds:

=====  ==========================================================================
Rows   Contents
=====  ==========================================================================
0, 1   D, node i at word 32·row + column = i
2, 3   F0 from the load, then F, which is written over F0
6      the rings of T0, T1, E1, E and G, four words each from columns 0, 4, 8, 12
       and 16, indexed by the sample number modulo 4
=====  ==========================================================================

Four words per ring keep every ring read clear of the write of a later sample, so the
read-after-write check of the bound checker holds for them. The table reads of T0 and T1 are the only
reads that may meet an update in flight, as the update delay requires, and the checker leaves them
out. It asserts instead that two updates of one node issue at least 18 cycles apart, that the FIFO is
never popped while empty and that a sample never arrives at a full FIFO.

Result
------

After the loop, F[k] = cfma(D[k], 1, F0[k]) for every node k = 0 .. N-1. Every real and imaginary
part is multiplied by 2^15, rounded to nearest even and saturated to 18 bits, and written into the
shadow bank of the gain table, node by node, all N nodes, because the table flops are not reset. F is
stored in the shadow table copy of the coefficient store, whose identity flag is cleared. The command
then stages the table candidate with the EP of step 1 as its baseline.

Range check
~~~~~~~~~~~

Before any table write, one compare per node reads F[k] and sets the singular flag when its real or
imaginary part is NaN, infinite or of magnitude 4.0 or more. The job then ends with SINGULAR and
writes neither the shadow bank nor the shadow table copy, so the sequencer stages nothing. A part of
magnitude just below 4 (for example 4 - 2^-16) is in range and saturates to 2^17 - 1 in the table.

The check is needed because the loop is unstable for large steps. With the update delay, the change
of one node follows D(s+1) = D(s) + lambda (d - D(s-5)) with ``lambda = mu |X|^2 W^2``, which diverges
for lambda above about 0.285. At full scale and mu = 2^-1, lambda reaches 0.5, D overflows binary32
and turns NaN, and without the check the NaN parts would stage a table of zeros. The specification
therefore allows mu exponents of 4 to 31 only. The check still catches a loop that diverges at a
smaller step, because the sample format holds references of magnitude up to 4 and the unit bench
drives the job directly.

The compare is ``CMP_RANGE`` against the constant 4.0 (``CK_RANGE``). Infinity and NaN have the
largest magnitude codes, so one unsigned compare of bits 30..0 of each part covers them.

An LMS that ends with ROLLED_BACK (step 1) or SINGULAR (step 4) writes nothing. An abort stops the job as for SOLVE. An
abort in step 4 leaves the shadow bank or copy partly written with its identity flag cleared, and the
channel is then in FAULT until CLEAR.

Cycle cost
----------

The cost of one LMS job, from the job request to ``done``, is

  EP pass + 19 (len·sweeps + 3) + 6 N + first block + 305

cycles, and 65 more when ``job.verify`` asks for the rise test. The EP pass is counted from its
request to its ``done`` (len + M + 33 cycles with hdp_corr). The frame term counts every frame but
the last, which stops after slot 6. The six node loops are the load, the zeroing of D, F, the range
check, the table writes and the store. The first block is counted from the accept of the first LMS
pass to its ``done``. The fixed part holds the EP program, the close test, the drain of every
instruction, the last frame and the start of the loop.

A job that the range check ends with SINGULAR skips the table writes and the store and costs

  EP pass + 19 (len·sweeps + 3) + 4 N + first block + 301

cycles, with the same 65 for the rise test.

The unit bench measures the cost and holds every job without an abort to the formula, exactly. Its
correlator answers the EP pass ``len`` + 31 cycles after the request and starts an LMS pass 40 cycles
after the accept, with one idle cycle in five between samples.

.. list-table::
   :header-rows: 1

   * - len
     - sweeps
     - LUT_NODES
     - EP pass
     - First block
     - Measured cycles
   * - 1024
     - 4
     - 16
     - 1,055
     - 61
     - 79,398
   * - 1024
     - 4
     - 32
     - 1,055
     - 61
     - 79,494
   * - 1024
     - 4
     - 64
     - 1,055
     - 61
     - 79,686
   * - 200
     - 2
     - 32
     - 231
     - 61
     - 8,446

The frames are 98 % of the cost at len 1024 and four sweeps. The diverging job of the bench
(len 1024, four sweeps, mu 2^-1, LUT_NODES = 32, first block 57) ends with SINGULAR after 79,422
cycles.

Verification
------------

The unit bench of the solver runs LMS jobs against a reference of the steps above built on
softfloat's ``f32_mulAdd`` (``dv/unit/solve/lms_reference.py``). A stand-in for hdp_corr answers
the LMS passes from a synthetic aligned capture. Every table write is compared bit for bit, and so
is every float of the stored copy, read through the coefficient window. ``dv/unit/solve`` runs at
LUT_NODES = 32, ``dv/unit/solve_lut16`` at 16 and ``dv/unit/solve_km28`` at 64.

=============================  ==================================================================
Test                           Checks
=============================  ==================================================================
lms_matches_reference          len 1024 with four sweeps from identity, then the result made
                               active and adapted again (len 200, a short last block per sweep),
                               the blocks of every sweep, the cycle cost, identity after CLEAR
lms_step_sizes                 mu 2^-1, 2^-3, 2^-12 and 2^-31, one and four sweeps, a sample at
                               full scale on the last node (node N-2, frac 4096) and one with the
                               widest x and e, every FMA of the loop against softfloat (the two
                               largest steps leave the table range and end with SINGULAR)
lms_divergence_is_singular     mu 2^-1 on a capture at full scale, len 1024 and four sweeps, whose
                               last two nodes turn NaN, ends with SINGULAR with no table write and
                               the shadow copy of an earlier job kept, every FMA against softfloat,
                               then mu 2^-4 on the same envelopes stays in range
lms_range_edges                node 0 of F at 4 - 2^-16 (saturates), at -(4 - 2^-16) (rounds to
                               -2^17), at 4.0 and at -4.0 in the imaginary part, from an earlier
                               result made active, and the cost of both endings
lms_rise_rolls_back            a rise gives ROLLED_BACK with no pass, table write or store, no
                               rise goes on
rise_test_with_floor           EP above ep_base (1 + VERIFY_MARGIN) but within VERIFY_FLOOR is no
                               rise for EP, SOLVE and LMS jobs, and a rise without the floor
lms_abort_in_loop              abort between passes, in a pass and in the table writes, each
lms_abort_in_pass              followed by a full job
lms_abort_in_table_writes
lms_fifo_holds_two_blocks      a first pass 150 cycles late, the spacing of the later blocks
lms_window_busy                window error during the job, both copies after it, node N unmapped
=============================  ==================================================================

The top-level tests compare the table read back through the coefficient window with the
transaction-level model.
