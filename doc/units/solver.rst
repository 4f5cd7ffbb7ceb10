Solver (hdp_solve)
==================

The solver is one binary32 complex fused multiply-add pipeline run by a microcode ROM. Every
arithmetic step of a job (equilibration, Cholesky, the triangular solves, the conversion to tables,
error power, reciprocals and square roots) is a loop nest of complex FMAs issued at one per clock.
The LMS update of the gain table is one more instruction, whose issue logic runs a fixed frame
schedule on the same pipeline (``units/lms.rst``). Correlation sums and LMS samples come from hdp_corr
over the pass interface, table values leave on the table-write interface, and the float coefficients
and tables live in a per-channel coefficient store.

Arithmetic
----------

``hdp_fma`` computes ``a * b + c`` with one rounding to nearest even. Subnormal inputs and outputs,
signed zeros, infinities and NaN follow IEEE-754, an exact cancellation gives +0 and overflow gives
infinity. Every NaN result is the quiet NaN ``0x7FC00000``. The latency is ``LAT_FMA`` = 7 cycles, and
one operation can start every cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - unpack, normalise subnormal mantissas, product exponent, alignment distance
   * - 2
     - two 24 x 12 partial products, addend shifted right into a 76-bit window with sticky
   * - 3
     - sum of the partial products
   * - 4
     - addition of the aligned addend, with both differences formed side by side so that the
       magnitude needs no negation
   * - 5
     - choice of the magnitude by the sign of the sum, leading-zero count and the shift distance,
       limited at exponent 1, or a right shift for results below the normal range
   * - 6
     - normalising shift
   * - 7
     - round at a fixed window position, pack, special cases

When the addend is 27 or more binades above the product, the product stays where it is and only
acts as a sticky term. It then lies wholly below the guard bits, so the rounding is the same.

``hdp_cfma`` chains two pairs of ``hdp_fma``:
``re = fma(-ai, bi, fma(ar, br, cr))`` and ``im = fma(ai, br, fma(ar, bi, ci))``. With ``conj_a`` the
sign of ``ai`` flips in both. The latency is ``LAT_CFMA`` = 14 cycles.

Microcode
---------

The sequencer ``hdp_solve_seq`` steps through the program, runs the loop nest of each instruction and
the element counters of LOAD, TABLE and STORE, and waits for passes and for the FMA pipeline to
drain. The datapath in ``hdp_solve`` turns its indices into working-store addresses.

The solver is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hdp_solve``
     - job registers, address generators and constants, working store, complex FMA, write port
   * - ``hdp_solve_seq``
     - microcode sequencer, loop nest and element counters (``hdp_solve_ucode``)
   * - ``hdp_solve_operand``
     - operand register and selection, flag compares, FMA input register
   * - ``hdp_solve_writeback``
     - result pipeline, seed write-back, outstanding count, EP register, write select
   * - ``hdp_solve_table``
     - float-to-fixed conversion (``hdp_solve_tofix``) and the table-write interface
   * - ``hdp_solve_pass``
     - correlation and LMS pass requests, pass results into the working store
   * - ``hdp_solve_lms``
     - issue logic and sample FIFO of the LMS update loop
   * - ``hdp_solve_store``
     - coefficient store, identity flags and the readback window
   * - ``hdp_solve_rom``
     - seed, basis and node constants

``scripts/gen_solve_roms.py`` assembles the programs into ``rtl/hdp_solve_ucode.sv`` and writes the
seed, basis and node constants into ``rtl/hdp_solve_rom.sv``. Both files are committed. The ROM holds
two programs, and the build selects one. The program of a build with cross terms adds the cross
conversion after every conversion of the memory taps, so a build without cross terms runs the
release program unchanged, cycle for cycle. A ``VEC``
instruction names three operands, a destination, two loop ranges (``k`` outer, ``i`` inner) and
optional modifiers:

* operands come from the working store or from a constant (1, 1/2, -1, 4, lambda, the singular
  threshold, the smallest normal, EP base, VERIFY_MARGIN, VERIFY_FLOOR, the previous EP,
  CONV_THRESHOLD, a basis coefficient or a node envelope),
* working-store addresses are built from ``i``, ``j``, ``k`` or a fixed row and column, from
  ``node * 4 + tap``, from ``k * M + tap`` or from a table node ``i`` in a pair of rows,
* with the ``xterm`` modifier the taps are the cross terms: ``tap`` counts to C_x instead of M,
  ``k * M + tap`` becomes ``k * C_x + tap`` in the conversion rows and the column of order k + 1 of
  term ``tap`` in the fitted coefficients, and the bounds K M and 64 M become K C_x and 64 C_x,
* ``a`` can be conjugated, ``b`` negated, and either can drop its imaginary part,
* the write-back can replace the result by a reciprocal or reciprocal-square-root seed,
* a compare on ``a`` and ``b`` can set the singular, EP-denominator, rise or close flag, and the
  range compare sets the singular flag when either part of ``a`` is not below ``b`` in magnitude.

Other instructions set or step the column counter ``j``, branch on a flag, the job mode,
``job.verify`` or a conversion whose pairing enables no cross term of the build, run correlation
passes, run the LMS update loop, load the active coefficients, write tables, store the coefficients
and finish the job. LOAD, TABLE and STORE carry a flag that makes them work on the gain-table copy
and stage, node by node. The three finishing kinds give OK, SINGULAR and ROLLED_BACK.

Working store
-------------

The working store is three copies of ``hdp_ram_1r1w``, one per operand, written together, so that
every cycle reads three operands. The microcode addresses it as ``{row, column}`` with six bits
each. Only the matrix rows that the build needs are built: rows 0 to ``max(n_max, 8) - 1``, where
n_max = K M + (K - 1) C_x is the largest n of the build (the node values of the conversion need 8),
followed by the four vector rows 60 to 63, which the write and read ports move down to sit right
after them. A built row holds 32 words when n_max + 4 fits, else 64, and the four scalar columns 60
to 63 of the vector rows take its last four words. A column beyond the row length of a matrix row
runs on into the next row, which the node values and the LMS tables use.

==========================  =========  =============  =====================
Build                       n_max      Built rows     Words per copy
==========================  =========  =============  =====================
K M = 15, no cross terms    15         19 of 32       608
K M = 15, C_x = 2           23         27 of 32       864
K M = 28, C_x = 2           40         44 of 64       2,816
K M = 28, C_x = 4           52         56 of 64       3,584
==========================  =========  =============  =====================

A build without cross terms keeps the release layout word for word.

.. list-table::
   :header-rows: 1

   * - Rows
     - Contents
   * - 0 to 51
     - R (conjugated into the lower triangle), then L in place; node values during conversion
   * - 60
     - p, then y, z and the coefficients; columns 60 to 63 hold the EP numerator, denominator,
       reciprocal and EP
   * - 61
     - pivot reciprocals, then the coefficients in powers of r; columns 60 to 62 hold EP scratch
   * - 62
     - equilibration factors d
   * - 63
     - scratch vector; column 60 is the pivot scratch

An LMS job uses no matrix, so its table change D, the table F and the rings of the update loop take
rows 0 to 6 (``units/lms.rst``), and its EP uses the columns of rows 60 and 61 as above.

Hazards
-------

An operation issued in cycle t reads its operands in t, enters the complex FMA in t + 2 and leaves
it in t + 16. The write port is registered, because it drives every tile of the three copies, so
the result is written at the end of t + 17 (``WRITE_AFTER_ISSUE`` = ``LAT_CFMA`` + 3) and a read of
that address is safe from t + 18. Pass results and loaded coefficients go through the same register.
The schedule guarantees this in two ways, and no interlock is needed:

* every instruction starts only when no operation is outstanding (an operation counts until its
  result is written), so instructions never overlap,
* an accumulating loop (flag ``pad``) stretches every ``k`` pass to at least 18 cycles, so the same
  accumulator is never read before its previous update is written.

The LMS update loop overlaps the steps of five samples and keeps its reads safe by its frame
schedule instead. The bound checker ``hdp_solve_chk`` asserts that no issued read hits a write still
in flight, except the table reads of the LMS loop, which are meant to miss the latest updates.


Programs
--------

``JOB_SOLVE`` runs as follows. Its size is n = K M + (K - 1) E, where E counts the terms that the
job's pairing enables. The columns K M and up hold the enabled terms one after the other, in the
order of their term index, each with its orders 2 to K (``units/observation.rst``). The pairing is
the copy that the job brought from dispatch, and every pass carries it to the correlator.

1. With ``job.verify``, one EP-only pass, the EP program and the rise test. The job ends with
   ROLLED_BACK and writes nothing when EP exceeds the limit below.
2. The active polynomial copy of the channel (identity when its flag is set) is converted into the
   replica tables, its cross tables and its pairing.
3. Correlation passes fill the lower triangle of R with ``conj(R(a, b))``, p and the EP sums. Four
   lanes per pass give 34 passes for 15 coefficients and 75 for 23.
4. Error power is ``sum |x - y|^2 / sum |x|^2`` by a seeded reciprocal and two Newton steps. A zero
   denominator gives EP = 0.
5. ``d(i) = 1 / sqrt(R(i, i))`` by a seeded reciprocal square root and two Newton steps. The
   equilibrated matrix R' has ``R'(i, k) = d(i) d(k) R(i, k)`` and a unit diagonal, and
   ``R' + lambda I`` is formed with a diagonal of exactly ``1 + lambda``.
6. Cholesky by columns, the forward solve of ``L y = D p``, the back solve of ``L^H z = y`` and
   ``a = D z``.
7. For two_pass, the fitted coefficients are loaded into the replica and steps 3, 5 and 6 run again
   with the basis on x and without the EP lane.
8. The close test, conversion into the shadow bank and the store of the coefficients in the shadow
   copy. The conversion of the shadow bank writes every memory tap, then every cross table and then
   the job's pairing.

``JOB_EP`` runs step 4 on one EP-only pass, then the rise test when ``job.verify`` is set and the
close test.

``JOB_LMS`` runs step 4 on one EP-only pass, the rise test when ``job.verify`` is set (ROLLED_BACK
and nothing written on a rise) and the close test, which the sequencer uses for table convergence.
It then loads the active table copy of the channel into F0, zeroes D, runs the update loop with
``job.sweeps`` and mu = 2^-``job.exponent`` and forms F = cfma(D, 1, F0). The range check over every
node of F ends the job with SINGULAR when a part is not finite or of magnitude 4 or more. Otherwise
the job writes all LUT_NODES nodes into the shadow bank of the gain table and stores F in the shadow
table copy. The steps are specified in ``units/lms.rst``. Every other job kind finishes at once with BAD_COMMAND.

The rise test of every job computes ``limit = fma(ep_base, VERIFY_MARGIN, ep_base)``, then
``limit = limit + VERIFY_FLOOR``, each rounded once in binary32, and counts a rise when EP > limit.

SINGULAR rule
-------------

A job ends with SINGULAR, and writes neither a table nor the store, when a diagonal entry of R is
not at least the smallest normal number (zero, negative, subnormal or NaN) or when a pivot (the
value under the square root at a step of the Cholesky factorization) of ``R' + lambda I`` is below
``SINGULAR_THRESHOLD``. The threshold must be larger than lambda. An LMS job ends with SINGULAR when
its adapted table leaves the 18-bit table range (``units/lms.rst``).

Conversion and float-to-fixed
-----------------------------

The coefficients are first moved to powers of r, ``c(l, m) = sum_k Q(k, l) a(k, m)``, with the
constant basis matrix from the ROM. Horner then gives ``G_m(r_j)`` at the 64 nodes ``r_j = j / 63``
of every tap, with 64 M independent values per step. Each c(l, m) is accumulated by complex FMAs
from +0 over k in ascending order, Horner runs from c(K, m) down to c(1, m), and r_j is j / 63
rounded to binary32. Q(k, l) and r_j are real, so every complex FMA rounds each part once. Each real
and imaginary part of a node is multiplied by 2^15, rounded to nearest even and saturated to 18
bits. Infinity saturates and NaN gives zero.

In a build with cross terms the conversion continues with the cross tables. The coefficients of each
term are moved to powers of r with the same matrix, the sum over k starting at order 2, and Horner
gives ``X_j(r_j) = sum_k c(j, k) q_k(r_j)`` at the 64 nodes of every term j of the build, both in
the order given above. The tables are written in the order of j, with ``tbl_wr.cross_term`` set and
the term on ``tap``. The table of a term that the pairing leaves disabled is written as zero, and
when the conversion's pairing enables no term below C_x the polynomial steps are skipped and only
the zero tables are written. The cycle after the last table write carries ``pairing_wr`` with the
pairing, terms at or above C_x cleared, to the same bank or to the replica.

The pairing of a conversion is the job's, except for the replica load of step 2, which takes the
pairing of the active copy together with its coefficients.

Coefficient store and window
----------------------------

The store is one ``hdp_ram_sp`` of 64-bit words, addressed by channel, stage, copy and entry. Copy
b of a stage mirrors bank b of that stage (``bank.poly_active``, ``bank.lut_active``), so the shadow
copy is the one whose bank is not active. Every copy, polynomial and table, has an identity flag that
reset and ``bank.clear`` set and the first store into that copy clears. A load of an identity copy
gives the identity, and so does a window read.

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
   * - 0x180 + 2i, + 1
     - active polynomial copy, cross coefficient i = j (K - 1) + k - 2
   * - 0x1C0 + 2i, + 1
     - shadow polynomial copy, cross coefficient i
   * - 0x200
     - pairing of the active polynomial copy, in the PAIRING format
   * - 0x201
     - pairing of the shadow polynomial copy

The word address is ``channel * 1024 + offset``. Identity reads as ``a(1, 0) = 1`` with other
coefficients 0, and as 1.0 for table nodes. Unmapped words, coefficients at or above K M and nodes
at or above LUT_NODES read 0. While a job runs the window answers with ``err`` and zero.

A polynomial copy keeps its cross coefficients by term, in entries 32 and up of the copy, and a
register beside the RAM keeps its pairing. The store step writes every term of the build, with zeros
for a term the job left disabled, so a cross coefficient of a disabled term reads zero. An identity
copy reads every cross coefficient and its pairing as zero. A build without cross terms maps none of
these words.

Cycle counts
------------

Measured in the unit bench, from the job request to ``done``, with lambda = 2^-20 and 1,024
samples. The bench correlator answers each pass ``count + 30`` cycles after accepting it. The cost of
LMS jobs is given in ``units/lms.rst``. The first three rows were measured on the build without cross
terms, the next two on the default build with two and the last on order 7, depth 4 with four.

.. list-table::
   :header-rows: 1

   * - Job
     - Passes
     - Cycles in passes
     - Cycles outside passes
     - Total
   * - ILA, K M = 15
     - 34
     - 35,870
     - 11,044
     - 46,914
   * - two_pass, K M = 15
     - 68
     - 71,740
     - 20,548
     - 92,288
   * - ILA, K M = 28
     - 109
     - 114,995
     - 25,000
     - 139,995
   * - ILA, K M = 15, no term enabled
     - 34
     - 35,870
     - 11,324
     - 47,194
   * - ILA, n = 23, two terms enabled
     - 75
     - 79,125
     - 19,590
     - 98,715
   * - ILA, n = 52, K M = 28 and four terms
     - 358
     - 377,690
     - 69,248
     - 446,938

The cycles outside passes hold the replica conversion, EP, equilibration, Cholesky, both solves,
the final conversion and the store. The budget for an ILA job at K M = 15 is 48,000 cycles (replica
load and 34 passes 37,000, solving 8,000, conversion 3,000), and the bench holds the job to it.

With no term enabled in the job or in the active copy, a build with cross terms adds 280 cycles, the
zero cross tables of the replica and of the shadow bank (128 writes each) and their pairing. After an
active copy that enables a term, the replica load converts its cross tables, and a job with no term
takes about 770 cycles more (47,964 in the bench). With two terms, the 75 passes take 79,125
cycles. Of the 8,266 cycles that the work outside the passes grows by, the cross conversions of the
replica and of the shadow bank take about 700 each and the store 8, and the rest is the larger
equilibration, Cholesky and solves. The budget for this job is 112,000 cycles, which leaves about 8,000 for CAPTURE and
ALIGN within the 120,000 of one round. In the block a pass of 1,024 samples with cross terms takes
about 1,064 cycles (``units/observation.rst``), so the passes of the round take about 700 cycles more
than in the bench.

Synthesis
---------

Each block was synthesized alone at the slow corner (ASAP7 WC libraries) against the 2,713 ps clock,
with inputs and outputs at 150 ps, because inside the top they meet registers on both sides. The
solver was taken with its flat-port bench harness at NUM_CHANNELS = 4 and the default order and
depth. The layout estimate of synthesis includes the buffers that placement adds on high-fanout
nets. The worst slack of the written netlist does not, so it is negative on the unbuffered shift
selects inside the FMA (about 100 loads each). No layout of the solver has been run yet to settle
which of the two figures holds.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - Slack by the layout estimate (ps)
     - Worst slack of the netlist (ps)
   * - ``hdp_fma``
     - 5,028
     - 621
     - +39
     - -107
   * - ``hdp_cfma``
     - 20,358
     - 2,644
     - +23
     - -310
   * - ``hdp_solve``
     - 40,700
     - 16,393
     - +24
     - -261

These figures were taken before the range check of table adaptation and the split of the
datapath into ``hdp_solve_operand``, ``hdp_solve_writeback`` and ``hdp_solve_table``, and synthesis
has not been run again since. The split moves no register, and the check adds two 31-bit compares
to the operand stage.

Of the solver area, 4,128 um2 are the fifteen 128 x 64 register-file tiles of the working store and
6,708 um2 the two 2048 x 39 macros of the coefficient store. The LMS loop takes about 12,900 cells
and 2,048 um2, most of it the sample FIFO (32 x 93 flops) and its read multiplexer, and its own paths
keep at least 335 ps of slack in the netlist. Outside the FMA, the worst netlist paths run from the
working store through the float-to-fixed conversion of the table writes (-214 ps), which the LMS
logic does not touch.

Abort
-----

``job.abort`` while a job runs stops the job at once. Table and store writes stop in the cycle in
which the abort is seen, and no further pass is requested. The job keeps ``busy`` and gives its
``done`` with FAULT only when nothing of it is left running:

* a pass that hdp_corr has accepted, including one accepted in the cycle of the abort, has returned
  its ``done``,
* every FMA operation that was issued has written its result.

An LMS job stops its update loop and its block requests in the same way, and an LMS pass that was
accepted streams to its end into a FIFO that no longer takes samples.

The stream of an accepted pass still reads the capture memories, so the sequencer keeps the solver,
and with it the capture buffer lease, until that pass has ended. ``done`` comes two cycles after the
abort when nothing is outstanding, up to 20 cycles after it while FMA results are in flight, and two
cycles after the pass ``done`` when a pass is outstanding, so at most one pass later. An abort in the
cycle of a pass ``done`` needs no wait, and the next job requests its passes as usual. An abort
before the store step leaves the shadow copy and its identity flag as they were. An abort during the
store step, or during the shadow-table writes, leaves the shadow copy or bank partly written with its
identity flag cleared. Such a copy is never staged, because the command completes with FAULT, and the
channel stays in FAULT until CLEAR sets identity in every copy and bank of the channel.

Verification
------------

``dv/unit/fma`` checks ``hdp_fma`` and ``hdp_cfma`` bit for bit against softfloat's ``f32_mulAdd``,
one operation per clock: 48 directed corner cases, 40,000 random operands drawn by class (zeros of
both signs, subnormals in and out, overflow, infinities, NaNs, exact cancellation and ties), 10,000
with idle gaps, and 10,000 complex operations with and without ``conj_a``.

``dv/unit/solve`` drives ``hdp_solve`` with a NumPy correlator and replica on the pass interface.
The correlator builds R and p from a synthetic capture with the same orthogonal basis, and takes the
target of p from the replica tables that the solver last wrote, so the second fit of two_pass sees
``P(x)`` through the 18-bit tables. The tests compare the staged coefficients with an equilibrated
``numpy.linalg.lstsq`` with the same lambda (relative error at most 1e-3 where the equilibrated R
has a condition number of at most 1e3), the tables with the coefficients (2 LSB), zero and
single-tone captures with SINGULAR and no write, EP, rise and close, the rolled-back SOLVE, aborts in
a pass, in the cycle a pass is accepted, in the cycle a pass returns and in the table writes (each
followed by a full job), the window, and every FMA of a solve against softfloat. The LMS tests of
the same bench are listed in ``units/lms.rst``. ``dv/unit/solve_km28`` runs the solve tests and most
LMS tests at order 7, depth 4 and 64 table nodes, and adds ``two_pass_well_conditioned``, a two_pass
case on a milder amplifier whose equilibrated second-fit matrix has a condition number of about 520.
The older ``two_pass_matches_numpy`` case gives about 4,300 there and stays a known failure of the
1e-3 check. ``dv/unit/solve_lut16`` runs the LMS tests with 16 table nodes.

The solve bench builds ``hdp_solve`` with two cross terms, as the default build does. Its correlator
adds the cross columns of the job's pairing to the basis, over the samples that every column can
form (n from M + 2 to L - 2). The cross-term tests are these:

* ``ila_cross_matches_lstsq`` enables every term of the build (d = 0 with l = +1 and l = -1 at two
  terms), compares the memory and cross coefficients of the shadow copy with lstsq on the same basis
  (1e-3), the cross tables with the coefficients (2 LSB), the pairing written after the tables and
  the staged pairing in the window, and counts passes and cycles,
* ``ila_matches_lstsq`` at this build also checks that a job with no term enabled writes every cross
  table as zero and a zero pairing, to the replica and to the shadow bank,
* ``replica_loads_active_cross_bank`` makes the staged copy active and checks that the next SOLVE
  loads its cross tables and pairing into the replica, while that SOLVE uses another pairing,
* ``test_solve_replica`` converts an active copy whose pairing differs from the SOLVE's (every term
  against none, none against every term, and two_pass after a copy with only the last term) and
  checks every replica table write and the pairing against the model of the conversion.

``dv/unit/solve_xt_k7m4`` runs ``ila_matches_lstsq``, ``ila_cross_matches_lstsq`` and the three tests
of ``test_solve_replica`` at order 7, depth 4 and four cross terms, where n reaches 52.
