# Hadleigh-DPD

Four-transmitter crest-factor reduction and adaptive digital predistortion for a 5G NR radio-unit SoC,
in SystemVerilog, for one 368.64 MHz clock on ASAP7. Each transmitter has two peak-cancellation
stages, a 32-node interpolated gain table and a 15-coefficient memory-polynomial actuator. All four
share one observation path and one binary32 least-squares engine.

```
 s_axis_tx[c] -> ingress -> hdp_cfr x2 -x-> hdp_lut -v-> hdp_mpoly -u-> hdp_prot -> tx_out[c]
                                       |
                               reference tap x[c]
                                       |
 s_axis_obs -(tdest)-> hdp_cap -> ref/obs RAM 4096x32 -> hdp_align -> hdp_corr -> hdp_solve
                          |                              (replica)                  |
                   orx_sel, orx_en                                      shadow-table writes
 APB -> hdp_regs <-> hdp_seq (queue, channel states, lease, commit, rollback)
```

## Features

- One complex sample per clock per channel, never back-pressured, 125 cycles port to port for every
  sample, gap pattern and coefficient swap.
- Two peak-cancellation stages per channel, each with windowed peak detection and four pulse
  generators sharing one programmable 63-tap complex pulse.
- Interpolated gain table (16, 32 or 64 nodes) ahead of a memory polynomial of order 3 to 7 and depth 1
  to 4, realized as 64-node interpolated tables, both with two banks and a sample-exact swap.
- Shared observation capture with an exclusive grant, delay search with fractional alignment, orthogonal
  basis correlation and a microcoded binary32 Cholesky solver.
- A 16-entry command queue over APB4 with per-channel ordering, a completion FIFO and one interrupt.
- Build parameters `NUM_CHANNELS` (1, 2, 4, 8), `POLY_ORDER`, `MEMORY_DEPTH` and `LUT_NODES`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, `.f` file lists, bound checkers in `rtl/checkers/` |
| `dv/` | cocotb benches, the reference model `dv/model/`, test inputs in `dv/tests/cases/` |
| `doc/` | specification (`doc/interface.rst`), architecture, unit notes, design review, test plan |
| `syn/` | constraints and layout configuration |
| `sw/` | C register header |
| `formal/` | SymbiYosys proofs |
| `tools/` | everything specific to the team's synthesis, layout, simulation and equivalence tools |

## Use

The tests need Python 3.11 and the packages that `.ci/run` installs.

```
make lint      # Verilator -Wall and slang on the shipped builds
make test      # unit and top-level tests on the simulator
make elab      # synthesis read of the default build, no latch, loop or undriven net
make synth     # four-channel default at the slow corner
make pnr       # one-channel build to routed layout, with equivalence
```

`.ci/run` installs what it uses and runs `make lint test elab formal` and `make mutants` for every unit.
The mutant table (`dv/mutants.tsv`) holds deliberate one-line test bugs that are applied to a copy of the
sources; `dv/mutants.rst` lists the survivors that were proved equivalent or waived, with the reasons.
The tool-specific commands and versions are in `tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it, on the default build unless the row says
otherwise. `make test` figures come from the test named in the row, which asserts the requirement.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency, port to port | at most 128 cycles, constant | 125 cycles for every sample, gap pattern and swap | `make test` (test_sample_path, test_sample_swap) |
| Crest factor, 16,384-sample multicarrier 16-QAM | PAPR at 0.1% CCDF 8.0 dB, added EVM at most 2.5% | 8.63 dB in, 7.73 dB out, 2.09% EVM | `make test` (test_sample_cfr.cfr_papr_target) |
| Adaptation time, one ILA round, N = 1,024, K·M = 15 | under 60,000 cycles | 54,482 cycles from CAPTURE to commit-ready | `make test` (test_adapt.test_three_rounds) |
| ACLR, TWT plus three-tap memory PA, 16-QAM, 2 dB backoff | 20 dB better than no predistortion, within 1.5 dB of the NumPy model | 35.7 dB without, 57.8 dB after three polynomial rounds (+22.1 dB), model 58.1 dB (0.3 dB); table adaptation not built | `make test` (test_adapt.test_three_rounds) |
| Solver against numpy.linalg.lstsq, well-conditioned captures | relative error at most 1e-3 | 1.4e-7 at K·M = 15, 6.8e-7 at K·M = 28 | `make test` (dv/unit/solve, dv/unit/solve_km28) |
| Binary32 FMA against softfloat f32_mulAdd | bit-exact | 50,048 operations and every FMA issued in a solve, bit-exact | `make test` (dv/unit/fma, dv/unit/solve) |
| Synthesis, four channels, slow corner, 2,713 ps | met | 661,165 cells, 118,736 um²; the synthesizer's layout estimate meets with 4 ps to spare | `make synth` |
| Layout, one channel, WC and BC | routed, no DRC violation, no negative slack | after global route setup +156.6 ps and hold +7.8 ps; detailed routing leaves 636 violations (see known issues) | `make pnr` |
| Equivalence, synthesized one-channel netlist against the RTL | proved | equal (the routed netlist is not available, see known issues) | `make synth SYNTH_CHANNELS=1 BUILD=$B`, then `make equivalence PNR_OUT=$PWD/$B PNR_CHANNELS=1 EQ_NETLIST=$PWD/$B/synth/hdp_top.v` |
| Synthesized netlist from X | control outputs known after reset, one top-level test passes | both gate-level tests pass | `make gate-sim` |
| Tests | every unit and top-level test passes, failures only as listed | 118 passed, 2 failed, both listed below | `make test` |
| Mutants, 30 one-line test bugs | each killed, or proved equivalent, at most two waived | 21 killed, 7 proved equivalent with eqy, 2 waived | `make mutants` |
| Formal | bank-swap atomicity, exclusive observation grant | bank_swap proved (k-induction, depth 24); obs_grant proved (PDR) and BMC to depth 40; sequencer: queue order and completion FIFO proved (induction, depth 1), whole sequencer BMC to depth 12 | `make formal` |

## Known issues

Each line is a missed target, a feature not yet built, a failing test or a weakness found by review,
with its reason. Test cases that fail for a listed reason are also in `dv/known_failures.txt`, so
`make test` reports them without failing.

- Table adaptation (LMS) is not built. LMS runs every check of the specification and then completes
  with BAD_COMMAND, so the TABLE and TRACKING states cannot be reached, the ACLR figure above comes from
  polynomial rounds alone, and the ten-round LMS case of design review DR-6 has not run.
- Because nothing writes the gain table yet, synthesis reduces most of each gain table to its identity
  constant. The area and timing of `make synth` and `make pnr` therefore leave out the gain table. Unit
  figures of the gain table exist only from runs outside the make targets.
- `make pnr` does not close. At one channel (about 296,000 cells) detailed routing leaves 636 DRC
  violations and the final report stops on two shorts, so no GDS is written and the routed netlist has
  not been checked for equivalence. Four macro placements were tried; the best is the one kept. After
  global routing the same run has setup slack +156.6 ps and hold slack +7.8 ps over both corners.
- The timing report of the synthesized four-channel netlist (`make synth`) shows a worst slack of
  -786.8 ps, because it times unbuffered high-fanout nets. The synthesizer's own layout estimate meets
  the clock, and the one-channel layout meets setup and hold after global routing, but no full-size
  layout has reached sign-off.
- `make coverage` does not finish: the coverage-instrumented build of the top-level bench takes over
  half an hour. Line and branch coverage is therefore unmeasured, the 90% target is unmet, and CI does
  not run coverage.
- `test_solve_km28.two_pass_matches_numpy` fails: its stimulus gives a second-fit matrix with condition
  number about 4,300, above the 1e3 bound that the check requires. The solver result matches NumPy to
  1.4e-6.
- `test_review_cases.verify_after_pa_drift` fails on its sanity bound. The drift rule itself holds, but
  SOLVE measured EP 7.7e-5 for a version that VERIFY measured at 1.9e-5 (4.0 times, bound 4). The cause,
  capture noise at the converter floor or a systematic difference between the two EP measurements, is
  not yet found.
- EP from one 1,024-sample capture varies by about two times at the converter floor, so the default
  VERIFY_MARGIN of 0.25 rolls back rounds of a converged channel (seen in test_adapt and test_recovery).
  Firmware should raise VERIFY_MARGIN once a channel has converged.
- The whole-sequencer proof is bounded at 12 cycles from reset, which is too short to fill the
  completion FIFO. The queue order and the FIFO bounds are proved separately by induction.
- `.ci/run` takes about 20 minutes on 8 cores (lint 6, tests 7, elaboration and proofs 2, mutants 9),
  above the ten minutes that CI aims at and within the half hour it aims at once every unit runs at the
  top level.
