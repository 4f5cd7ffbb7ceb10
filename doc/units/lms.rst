Table adaptation
================

The gain table of a channel adapts by per-entry LMS once its polynomial stage has converged. Following
the joint polynomial-and-table scheme (Joint Polynomial and Look-Up-Table Predistortion Power
Amplifier Linearization, section II-C), the polynomial stage is frozen during table adaptation and
counts as part of the PA, so the table sees a PA whose characteristic has only a small slope. The
update runs offline on the aligned capture, on the solver's complex FMA pipeline, and the result is
staged in the shadow bank of the gain table like a polynomial candidate.

An LMS job of channel ``ch`` with step exponent ``e`` (mu = 2^-e) and ``sweeps`` runs in four steps:

1. EP of the capture and the rise test, exactly as for SOLVE (``units/solver.rst``).
2. The active table copy of the channel is loaded (identity reads as 1.0 at every node).
3. The update loop sweeps the aligned capture ``sweeps`` times and accumulates the table change D.
4. The new table F = F0 + D is converted to fixed point, written into the shadow bank of the gain
   table and stored in the shadow table copy.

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
room is free. The update loop starts once the first block has arrived. A pass returns its first
sample within about 60 cycles, against 304 cycles for a block in the loop, so the FIFO never runs
empty while samples remain. The bound checker asserts that it never does, because the update delay
below holds only for an uninterrupted loop.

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

Result
------

After the loop, F[k] = cfma(D[k], 1, F0[k]) for every node k = 0 .. N-1. Every real and imaginary
part is multiplied by 2^15, rounded to nearest even and saturated to 18 bits (infinity saturates, NaN
gives zero), and written into the shadow bank of the gain table, node by node, all N nodes, because
the table flops are not reset. F is stored in the shadow table copy of the coefficient store, whose
identity flag is cleared. The command then stages the table candidate with the EP of step 1 as its
baseline.

An LMS that ends with ROLLED_BACK (step 1) writes nothing. An abort stops the job as for SOLVE. An
abort in step 4 leaves the shadow bank or copy partly written with its identity flag cleared, and the
channel is then in FAULT until CLEAR.

Cycle cost
----------

The cost of one LMS job, from the job request to ``done``, is about

  EP pass (len + M + 33) + load (N) + loop (19 (len·sweeps + 4) + first block) + result (3 N + 40)

cycles. The unit bench measures it. The table below gives the measured figures.

.. list-table::
   :header-rows: 1

   * - len, sweeps, LUT_NODES
     - Measured cycles
   * - 1024, 4, 32
     - to be measured

Verification
------------

The unit bench of the solver runs LMS jobs against a NumPy reference of the steps above built on
softfloat's ``f32_mulAdd``, and compares every table node bit for bit. The top-level tests compare
the table read back through the coefficient window with the transaction-level model.
