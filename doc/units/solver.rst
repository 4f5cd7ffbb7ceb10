Solver (hdp_solve)
==================

The solver is one binary32 complex fused multiply-add pipeline run by a microcode ROM. Every
arithmetic step of a job (equilibration, Cholesky, the triangular solves, the conversion to tables,
error power, reciprocals and square roots) is a loop nest of complex FMAs issued at one per clock.
Correlation sums come from hdp_corr over the pass interface, table values leave on the table-write
interface, and the float coefficients live in a per-channel coefficient store.

Arithmetic
----------

``hdp_fma`` computes ``a * b + c`` with one rounding to nearest even. Subnormal inputs and outputs,
signed zeros, infinities and NaN follow IEEE-754, an exact cancellation gives +0 and overflow gives
infinity. Every NaN result is the quiet NaN ``0x7FC00000``. The latency is ``LAT_FMA`` = 6 cycles.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - unpack, normalise subnormal mantissas, product exponent, alignment distance
   * - 2
     - two 24 x 12 partial products, addend shifted right into a 76-bit window with sticky
   * - 3
     - product sum and signed addition of the aligned addend
   * - 4
     - magnitude and leading-zero count
   * - 5
     - normalising shift, limited at exponent 1, or right shift for results below the normal range
   * - 6
     - round at a fixed window position, pack, special cases

When the addend is 27 or more binades above the product, the product stays where it is and only
acts as a sticky term. It then lies wholly below the guard bits, so the rounding is the same.

``hdp_cfma`` chains two pairs of ``hdp_fma``:
``re = fma(-ai, bi, fma(ar, br, cr))`` and ``im = fma(ai, br, fma(ar, bi, ci))``. With ``conj_a`` the
sign of ``ai`` flips in both. The latency is ``LAT_CFMA`` = 12 cycles.

Microcode
---------

``scripts/gen_solve_roms.py`` assembles the programs into ``rtl/hdp_solve_ucode.sv`` and writes the
seed, basis and node constants into ``rtl/hdp_solve_rom.sv``. Both files are committed. A ``VEC``
instruction names three operands, a destination, two loop ranges (``k`` outer, ``i`` inner) and
optional modifiers:

* operands come from the working store or from a constant (1, 1/2, -1, lambda, the singular
  threshold, the smallest normal, EP base, VERIFY_MARGIN, the previous EP, CONV_THRESHOLD, a basis
  coefficient or a node envelope),
* working-store addresses are built from ``i``, ``j``, ``k`` or a fixed row and column, from
  ``node * 4 + tap`` or from ``k * M + tap``,
* ``a`` can be conjugated, ``b`` negated, and either can drop its imaginary part,
* the write-back can replace the result by a reciprocal or reciprocal-square-root seed,
* a compare on ``a`` and ``b`` can set the singular, EP-denominator, rise or close flag.

Other instructions set or step the column counter ``j``, branch on a flag, the job mode or
``job.verify``, run correlation passes, load the active coefficients, write tables, store the
coefficients and finish the job.

Working store
-------------

The working store holds 1,024 complex words in three copies of ``hdp_ram_1r1w``, one per operand,
written together. The address is ``{row, column}`` with five bits each.

.. list-table::
   :header-rows: 1

   * - Rows
     - Contents
   * - 0 to 27
     - R (conjugated into the lower triangle), then L in place; node values during conversion
   * - 28
     - p, then y, z and the coefficients; columns 28 to 31 hold the EP numerator, denominator,
       reciprocal and EP
   * - 29
     - pivot reciprocals, then the coefficients in powers of r; columns 28 to 30 hold EP scratch
   * - 30
     - equilibration factors d
   * - 31
     - scratch vector; column 28 is the pivot scratch

Hazards
-------

An operation issued in cycle t reads its operands in t, enters the complex FMA in t + 2 and is
written in t + 14, so a read of that address is safe from t + 15. The schedule guarantees this in
two ways, and no interlock is needed:

* every instruction starts only when no operation is outstanding, so instructions never overlap,
* an accumulating loop (flag ``pad``) stretches every ``k`` pass to at least 15 cycles, so the same
  accumulator is never read before its previous update is written.

The bound checker ``hdp_solve_chk`` asserts that no issued read hits a write still in flight.

Programs
--------

``JOB_SOLVE`` runs as follows.

1. With ``job.verify``, one EP-only pass and the EP program. When EP exceeds
   ``ep_base * (1 + VERIFY_MARGIN)`` the job ends with ROLLED_BACK and writes nothing.
2. The active polynomial copy of the channel (identity when its flag is set) is converted into the
   replica tables.
3. Correlation passes fill the lower triangle of R with ``conj(R(a, b))``, p and the EP sums. Four
   lanes per pass give 34 passes for 15 coefficients.
4. Error power is ``sum |x - y|^2 / sum |x|^2`` by a seeded reciprocal and two Newton steps. A zero
   denominator gives EP = 0.
5. ``d(i) = 1 / sqrt(R(i, i))`` by a seeded reciprocal square root and two Newton steps, then
   ``R'(i, k) = d(i) d(k) R(i, k)`` and a diagonal of exactly ``1 + lambda``.
6. Cholesky by columns, the forward solve of ``L y = D p``, the back solve of ``L^H z = y`` and
   ``a = D z``.
7. For two_pass, the fitted coefficients are loaded into the replica and steps 3, 5 and 6 run again
   with the basis on x and without the EP lane.
8. The close test, conversion into the shadow bank and the store of the coefficients in the shadow
   copy.

``JOB_EP`` runs step 4 on one EP-only pass, then the rise test when ``job.verify`` is set and the
close test. ``JOB_LMS`` and every other job kind finish at once with BAD_COMMAND, because table
adaptation is not built yet.

SINGULAR rule
-------------

A job ends with SINGULAR, and writes neither a table nor the store, when a diagonal entry of R is
not at least the smallest normal number (zero, negative, subnormal or NaN) or when a pivot of
``R' + lambda I`` is below ``SINGULAR_THRESHOLD``. The threshold must be larger than lambda.

Conversion and float-to-fixed
-----------------------------

The coefficients are first moved to powers of r, ``c(l, m) = sum_k Q(k, l) a(k, m)``, with the
constant basis matrix from the ROM. Horner then gives ``G_m(r_j)`` at the 64 nodes ``r_j = j / 63``
of every tap, with 64 M independent values per step. Each real and imaginary part is multiplied by
2^15, rounded to nearest even and saturated to 18 bits. Infinity saturates and NaN gives zero.

Coefficient store and window
----------------------------

The store is one ``hdp_ram_sp`` of 64-bit words, addressed by channel, stage, copy and entry. Copy
b mirrors bank b, so the shadow copy is the one whose bank is not active. Each polynomial copy has
an identity flag, set by reset and ``bank.clear``, and cleared when the solver writes that copy.
Table copies are never written by the solver and always read as identity.

.. list-table::
   :header-rows: 1

   * - Offset (words)
     - Contents
   * - 0x000 + 2j, + 1
     - active polynomial copy, coefficient j (re, im)
   * - 0x040 + 2j, + 1
     - shadow polynomial copy
   * - 0x080 + 2i, + 1
     - active table copy, node i
   * - 0x100 + 2i, + 1
     - shadow table copy, node i

The word address is ``channel * 1024 + offset``. Identity reads as ``a(1, 0) = 1`` with other
coefficients 0, and as 1.0 for table nodes. Unmapped words, coefficients at or above K M and nodes
at or above LUT_NODES read 0. While a job runs the window answers with ``err`` and zero.

Cycle counts
------------

Measured in the unit bench with a 19-cycle stand-in for each correlation pass, lambda = 2^-20:

.. list-table::
   :header-rows: 1

   * - K M
     - Passes
     - Cycles outside passes
     - Relative error against lstsq
   * - 15
     - 34
     - 9,915
     - 1.4e-7
   * - 28
     - 109
     - 22,582
     - 6.8e-7

The cycles outside passes include the replica conversion, EP, equilibration, Cholesky, both solves,
the final conversion and the store. The architecture budget for those steps at 15 coefficients is
about 11,000 cycles plus the replica load.

Abort
-----

``job.abort`` while a job runs ends it in the next cycle with FAULT. Table and store writes stop at
once, and a pass that hdp_corr has accepted is finished there and its result dropped.
