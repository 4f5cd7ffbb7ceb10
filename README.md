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
                          |                              (replica)   LMS samples    |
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
- Shared observation capture with an exclusive grant, delay search with a fractional delay refined on
  the residual, orthogonal basis correlation and a microcoded binary32 Cholesky solver.
- Table adaptation by per-entry LMS on the same complex FMA pipeline, once the polynomial stage has
  converged, with the TABLE and TRACKING states.
- An error power that leaves out the samples around the largest peaks, so that one VERIFY can tell a
  worse bank from capture noise.
- A 16-entry command queue over APB4 with per-channel ordering, a completion FIFO and one interrupt.
- Build parameters `NUM_CHANNELS` (1, 2, 4, 8), `POLY_ORDER`, `MEMORY_DEPTH` and `LUT_NODES`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, `.f` file lists, bound checkers in `rtl/checkers/` |
| `dv/` | cocotb benches (`dv/unit/`, `dv/top/`, and `dv/params/` for the other builds), the reference model `dv/model/`, test inputs in `dv/tests/cases/` |
| `doc/` | specification (`doc/interface.rst`), architecture, unit notes, design review, test plan |
| `syn/` | constraints and layout configuration |
| `sw/` | C register header |
| `formal/` | SymbiYosys proofs |
| `tools/` | everything specific to the team's synthesis, layout, simulation and equivalence tools |

## Use

The tests need Python 3.11 and the packages that `.ci/run` installs.

```
make lint        # Verilator -Wall and slang on the shipped builds
make test        # unit and top-level tests on the simulator, statistical runs left out
make test-long   # the statistical runs: EP accuracy, VERIFY trials, table ACLR, DR-6 rounds
make elab        # synthesis read of the default build, no latch, loop or undriven net
make synth       # four-channel default at the slow corner
make synth-units # area by unit
make pnr         # one-channel build to routed layout, with equivalence
```

`.ci/run` installs what it uses and runs `make lint test elab formal` and `make mutants` for every unit,
with one job per core. The mutant table (`dv/mutants.tsv`) holds deliberate one-line test bugs that are
applied to a copy of the sources, each judged by the one test its row names; `dv/mutants.rst` lists the
survivors that were proved equivalent or waived, with the reasons. The tool-specific commands and
versions are in `tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it, on the default build unless the row says
otherwise. `make test` and `make test-long` figures come from the test named in the row, which asserts
the requirement.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency, port to port | at most 128 cycles, constant | 125 cycles for every sample, gap pattern and swap | `make test` (test_sample_path, test_sample_swap) |
| Crest factor, NR OFDM carriers fully loaded, 73.4 MHz | PAPR at 0.1% CCDF 8.0 dB, added EVM at most 2.5% | 7.95 to 8.56 dB in, 7.69 to 7.72 dB out, 1.51 to 2.25% EVM, out-of-band power added -53 to -58 dBc | `make test` (test_sample_cfr.cfr_papr_nr_full_load) |
| Crest factor, NR OFDM from the start of a slot (at least 10 dB in) | as above | 10.10 to 10.51 dB in, 7.86 to 7.92 dB out, 6.5 to 8.1% EVM: missed, see known issues | `make test` (test_sample_cfr.cfr_papr_target) |
| Crest factor, 16 carriers of 16-QAM | as above | 8.63 dB in, 7.73 dB out, 2.09% EVM | `make test` (test_sample_cfr.cfr_papr_qam_carriers) |
| Adaptation time, one ILA round, N = 1,024, K·M = 15 | under 60,000 cycles | 56,216 cycles from CAPTURE to commit-ready | `make test` (test_adapt.test_three_rounds) |
| ACLR after three polynomial rounds plus table adaptation, TWT plus three-tap memory PA, 16-QAM, 2 dB backoff | 20 dB better than no predistortion, within 1.5 dB of the NumPy model | 35.3 dB without, 57.9 dB after three polynomial rounds, 61.6 dB after two table rounds and TRACKING (+26.3 dB), model 60.5 dB (1.1 dB) | `make test-long` (test_table_adapt_long.test_table_aclr) |
| ACLR after three polynomial rounds, all kept | as above, polynomial part | 35.7 dB without, 58.0 dB after round 3 (+22.3 dB), model 56.9 dB | `make test` (test_adapt.test_three_rounds) |
| LMS, len 1,024, 4 sweeps, 32 nodes | no target | 79,494 cycles from job to done (unit bench), 79,548 from command push to record | `make test` (dv/unit/solve), `make test-long` (test_table_aclr) |
| VERIFY of an unchanged bank, twenty trials | at most one rollback | 7 of 20 rolled back: missed, see known issues; the rolled-back refits measured 4.0 to 5.2 times their baseline and are about three times worse in the model | `make test-long` (test_verify_stats_long) |
| VERIFY of a bank three or more times worse, twenty trials | at least 19 rollbacks | 20 of 20 rolled back, VERIFY EP 25 to 90 times its baseline, model long-run EP 42 to 61 times the good bank | `make test-long` (test_verify_stats_long) |
| Solver against numpy.linalg.lstsq, well-conditioned captures | relative error at most 1e-3 | 1.4e-7 at K·M = 15, 6.8e-7 at K·M = 28, 2.1e-7 to 3.8e-7 on the other builds | `make test` (dv/unit/solve, dv/unit/solve_km28, dv/params) |
| Binary32 FMA against softfloat f32_mulAdd | bit-exact | 50,048 operations and every FMA issued in a solve or LMS job, bit-exact | `make test` (dv/unit/fma, dv/unit/solve) |
| Every build parameter value at the top level | 1, 2, 4, 8 channels, order 3 to 7, depth 1 to 4, 16, 32, 64 nodes | builds (1,7,3,64), (2,6,2,16), (8,3,1,32), (1,4,4,16) and the default (4,5,3,32): sample path bit-exact, swaps, an ILA round against lstsq and an LMS round bit-exact, eight channels adapting at once | `make test` (dv/params) |
| Synthesis, four channels, slow corner, 2,713 ps | met | 775,783 cells, 133,771 um²; the synthesizer's layout estimate meets with 23 ps to spare | `make synth` |
| Layout, one channel, WC and BC | routed, no DRC violation, no negative slack | not run since table adaptation; before it, setup +156.6 ps and hold +7.8 ps after global route and 636 violations after detailed routing (see known issues) | `make pnr` |
| Equivalence, synthesized one-channel netlist against the RTL | proved | equal, with table adaptation in (337,872 cells) | `make synth SYNTH_CHANNELS=1 BUILD=$B`, then `make equivalence PNR_OUT=$PWD/$B PNR_CHANNELS=1 EQ_NETLIST=$PWD/$B/synth/hdp_top.v` |
| Synthesized netlist from X | control outputs known after reset, one top-level test passes | not run since table adaptation; before it, both gate-level tests passed | `make gate-sim` |
| Tests | every unit and top-level test passes, failures only as listed | 199 passed, 4 failed, all four listed below | `make test` |
| Mutants, one-line test bugs | each killed, or proved equivalent, at most two waived | 36 rows: 27 killed, 7 proved equivalent with eqy, 2 waived | `make mutants` |
| Formal | bank-swap atomicity, exclusive observation grant | bank_swap proved (k-induction, depth 24); obs_grant proved (PDR) and BMC to depth 40; sequencer: queue order and completion FIFO proved (induction, depth 1), whole sequencer BMC to depth 12 | `make formal` |

### Area by unit

From `make synth-units` (the units kept as modules of their own). The per-channel units come from the
one-channel build (`SYNTH_CHANNELS=1`), because synthesis builds repeated modules flat. The flat
four-channel netlist of `make synth` is 133,771 um².

| Unit | Instances | Area each (um²) | Area, four channels (um²) |
|---|---|---|---|
| hdp_ingress | 4 | 48 | 194 |
| hdp_cfr | 4 | 8,233 | 32,932 |
| hdp_lut | 4 | 2,400 | 9,600 |
| hdp_mpoly | 4 | 8,915 | 35,660 |
| hdp_prot | 4 | 943 | 3,770 |
| hdp_cap (four 2048 x 39 SRAM macros) | 1 | 13,580 | 13,580 |
| hdp_align | 1 | 12,000 | 12,000 |
| hdp_corr | 1 | 7,584 | 7,584 |
| hdp_solve (working store and coefficient store macros) | 1 | 16,416 | 16,416 |
| hdp_seq | 1 | 1,620 | 1,620 |
| hdp_regs | 1 | 603 | 603 |

## Known issues

Each line is a missed target, a feature not yet built, a failing test or a weakness found by review,
with its reason. Test cases that fail for a listed reason are also in `dv/known_failures.txt`, so
`make test` reports them without failing.

- The crest-factor target is missed on the NR stimulus of at least 10 dB PAPR
  (`test_sample_cfr.cfr_papr_target`, listed as failing). Its best figures are 7.86 to 7.92 dB out at
  6.5 to 8.1% added EVM, equal to the model. No CFR can meet 8.0 dB within 2.5% EVM on that signal:
  clipping all but the 16 largest samples to one level, the smallest change that reaches 8.0 dB, already
  adds 2.5 to 3.8%. The model showed that more pulse generators, a longer window and other thresholds do
  not help, so the RTL was not changed. The 16,384 samples hold little more than one NR symbol at this
  rate, and such a stretch of a fully loaded carrier is close to complex Gaussian (8.0 to 8.6 dB), where
  the target is met. The 10 dB needs the quiet first symbol of a slot.
- `make pnr` and `make gate-sim` were not run after table adaptation. The last layout, of the design
  before it, did not close: at one channel detailed routing left 636 DRC violations and the final
  report stopped on two shorts, so no GDS was written and no routed netlist was checked for
  equivalence. Four macro placements were tried; the best is the one kept. After global routing that
  run had setup slack +156.6 ps and hold slack +7.8 ps over both corners.
- The timing report of the synthesized four-channel netlist (`make synth`) shows a worst slack of
  -569.5 ps, because it times unbuffered high-fanout nets. The synthesizer's layout estimate meets the
  clock with 23 ps to spare on the path into the gain sum of the alignment stream, which is tight. No
  full-size layout has reached sign-off.
- `make coverage` does not finish: the coverage-instrumented build of the top-level bench takes over
  half an hour. Line and branch coverage is therefore unmeasured, the 90% target is unmet, and CI does
  not run coverage.
- `test_solve_km28.two_pass_matches_numpy` fails: its stimulus gives a second-fit matrix with condition
  number about 4,300, above the 1e3 bound that the check requires. The solver result matches NumPy to
  1.4e-6. The well-conditioned K·M = 28 two_pass case (condition number about 520) passes.
- The VERIFY trials of an unchanged bank miss their target: 7 of 20 rolled back on the closed-loop PA
  with default registers (`make test-long`, test_verify_stats_long.verify_keeps_good_bank_20), against
  at most one. Two design changes were made for this target, a fractional delay refined on the
  residual and an EP that leaves out the samples around the largest peaks, with the margin and floor
  set from the measured spread. They settled the drift case and the three-round test. What remains is
  in the procedure of the trial. Each trial refits the converged channel at lambda 2^-20 from one
  1,024-sample capture, and the refits that were rolled back are about three times worse by the
  model's long-run EP (2.93 and 3.13 in the last CI-sized run), so VERIFY rolls them back as the
  worse-bank rule requires. The floating-point model with the same procedure rolls back 1 to 10 of 20
  (median 5.5), and in the model a tracking lambda of 2^-16 brings it to 0 to 2 at a 34% higher EP,
  which was not tried on the design. The CI version of the test (three trials) and the last step of
  test_adapt.test_rollback_rules, which meets a worse refit the same way, are listed as failing. A bank
  three or more times worse is rolled back in 20 of 20 trials, as required.
- EP_PEAK must be set to the 0.1% CCDF amplitude of the channel's signal. Its reset value suits the
  signal of the tests (rms 0.2 of full scale). EP leaves out the samples around the largest peaks, so a
  bank that only worsens the largest peaks is judged on the rest of the signal.
- The VERIFY defaults were set from 1,024-sample captures. With 256-sample captures (the DR-6 rounds)
  two of ten steady rounds were rolled back, without FAULT.
- A SOLVE that ends SINGULAR after verifying a commit has no test of its own (design review R3-3).
- The whole-sequencer proof is bounded at 12 cycles from reset, which is too short to fill the
  completion FIFO. The queue order and the FIFO bounds are proved separately by induction.
- One run of `.ci/run` in a fresh clone with an empty HOME took 33 minutes on 8 cores (lint 1, tests
  24, elaboration and proofs 3, mutants 3, installation the rest), a little over the half hour that CI
  aims at. Another long simulation and an equivalence run shared the machine for the first 19 minutes
  of it. The statistical runs are in `make test-long` and not in this figure. On 2 cores the whole run is
  estimated from the per-test times at about 80 minutes, inside the two hours CI allows; that was not
  measured.
