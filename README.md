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

## Release 1.0

Release 1.0 is the block as this repository builds it. The VERSION register (0x008) reads 0x00010000,
and `sw/hdp_regs.h` gives the same value as `HDP_VERSION_VALUE`. Every feature below is built and
tested at the top level. What the release misses is listed under known issues, each with its best
figure.

### Features

- One complex sample per clock per channel, never back-pressured, 126 cycles port to port for every
  sample, gap pattern and coefficient swap.
- Two peak-cancellation stages per channel, each with windowed peak detection and four pulse
  generators sharing one programmable 63-tap complex pulse. The pulse taps and the main-path delay sit
  in register files, and the two stages share one reciprocal square root and excess path.
- Interpolated gain table (16, 32 or 64 nodes) ahead of a memory polynomial of order 3 to 7 and depth 1
  to 4, realized as 64-node interpolated tables, both with two banks in register files and a
  sample-exact swap. A bank reads as identity until every node has been written since reset or CLEAR.
- Shared observation capture with an exclusive grant, delay search with a fractional delay refined on
  the residual, orthogonal basis correlation and a microcoded binary32 Cholesky solver.
- Table adaptation by per-entry LMS on the same complex FMA pipeline, once the polynomial stage has
  converged, with the TABLE and TRACKING states.
- An error power that leaves out the samples around the largest peaks, so that one VERIFY can tell a
  worse bank from capture noise.
- A 16-entry command queue over APB4 with per-channel ordering, a completion FIFO and one interrupt.

### Build parameters

| Parameter | Values | Default |
|---|---|---|
| `NUM_CHANNELS` | 1, 2, 4, 8 | 4 |
| `POLY_ORDER` | 3 to 7 | 5 |
| `MEMORY_DEPTH` | 1 to 4 | 3 |
| `LUT_NODES` | 16, 32, 64 | 32 |

### Ports

All ports are flat and synchronous to `clk`. `doc/interface.rst` specifies them with the registers.

| Port | Direction | Width | Function |
|---|---|---|---|
| `clk`, `rst_n` | in | 1 | clock, synchronous reset (low) |
| `paddr`, `psel`, `penable`, `pwrite`, `pwdata`, `pstrb`, `pprot` | in | 17, 1, 1, 1, 32, 4, 3 | APB4 request |
| `prdata`, `pready`, `pslverr` | out | 32, 1, 1 | APB4 response |
| `s_axis_tx_tdata`, `s_axis_tx_tvalid` | in | 32 C, C | transmit samples, 16-bit I and Q per channel |
| `s_axis_tx_tready` | out | C | high in every cycle out of reset |
| `tdd_tx_on` | in | C | TDD transmit window per channel |
| `tx_out_data`, `tx_out_valid` | out | 32 C, C | parallel bus to the JESD204 transport |
| `s_axis_obs_tdata`, `s_axis_obs_tdest`, `s_axis_obs_tvalid` | in | 28, 3, 1 | observation samples, 14-bit I and Q, channel tag |
| `s_axis_obs_tready` | out | 1 | high in every cycle out of reset |
| `orx_sel`, `orx_en` | out | 3, 1 | observation switch |
| `irq` | out | 1 | interrupt |

C is `NUM_CHANNELS`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, `.f` file lists, bound checkers in `rtl/checkers/`, macro models in `rtl/macros/` |
| `dv/` | cocotb benches (`dv/unit/`, `dv/top/`, and `dv/params/` for the other builds), the reference model `dv/model/`, test inputs in `dv/tests/cases/`, coverage waivers in `dv/coverage/` |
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
make coverage    # make test's selection under Verilator with line, branch and functional coverage
make elab        # synthesis read of the default build, no latch, loop or undriven net
make formal      # the proofs in formal/
make mutants     # the deliberate test bugs of dv/mutants.tsv
make synth       # four-channel default at the slow corner
make synth-units # area by unit
make pnr-place   # four-channel default through placement and repair
make pnr         # one-channel build to routed layout, with the layout check and equivalence
make gate-sim    # the routed one-channel netlist from X, with two top-level tests
```

`make test` also runs the bring-up of transmitter 2 from its command script,
`dv/tests/cases/bringup_ch2.txt`, written exactly as the requirements give it.

`.ci/run` installs what it uses and runs `make lint test elab formal` and `make mutants` for every unit,
with one job per core. The mutant table (`dv/mutants.tsv`) holds deliberate one-line test bugs that are
applied to a copy of the sources, each judged by the one test its row names; `dv/mutants.rst` lists the
survivors that were proved equivalent or waived, with the reasons. Coverage is not in CI, because its
run of every test takes longer than the half hour that CI aims at. The tool-specific commands and
versions are in `tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it, on the default build unless the row says
otherwise. `make test` and `make test-long` figures come from the test named in the row, which asserts
the requirement.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency, port to port | at most 128 cycles, constant | 126 cycles for every sample, gap pattern and swap | `make test` (test_sample_path, test_sample_swap, test_table_storage) |
| Crest factor, NR OFDM carriers fully loaded, 73.4 MHz, 16 seeds over the four channels | PAPR at 0.1% CCDF 8.0 dB, added EVM at most 2.5% | 7.91 to 8.60 dB in, 7.63 to 7.74 dB out, 1.01 to 2.53% EVM, out-of-band power added -52.0 to -59.7 dBc: missed on one seed (2.53%), see known issues | `make test` (test_sample_cfr.cfr_papr_nr_full_load) |
| Crest factor, NR OFDM from the start of a slot, a stress case beyond the requirement | as above | 10.10 to 10.51 dB in, 7.86 to 7.92 dB out, 6.5 to 8.1% EVM, see known issues | `make test` (test_sample_cfr.cfr_papr_target) |
| Crest factor, 16 carriers of 16-QAM | as above | 8.63 dB in, 7.73 dB out, 2.09% EVM | `make test` (test_sample_cfr.cfr_papr_qam_carriers) |
| Adaptation time, one ILA round, N = 1,024, K·M = 15 | under 60,000 cycles | 56,216 cycles from CAPTURE to commit-ready (polled every 32 cycles) | `make test` (test_adapt.test_three_rounds) |
| ACLR after three polynomial rounds plus table adaptation, TWT plus three-tap memory PA, 16-QAM, 2 dB backoff | 20 dB better than no predistortion, within 1.5 dB of the NumPy model | 35.3 dB without, 57.4 dB after three polynomial rounds, 61.4 dB after two table rounds and TRACKING (+26.1 dB), model 60.3 dB (1.1 dB) | `make test-long` (test_table_adapt_long.test_table_aclr) |
| ACLR after three polynomial rounds, all kept | as above, polynomial part | 35.7 dB without, 58.0 dB after round 3 (+22.3 dB), model 56.9 dB | `make test` (test_adapt.test_three_rounds) |
| LMS, len 1,024, 4 sweeps, 32 nodes | no target | 79,494 cycles from job to done (unit bench) | `make test` (dv/unit/solve) |
| VERIFY of an unchanged bank (an LMS of step 2^-31 stages the active table again), twenty trials | at most one rollback | 0 of 20 rolled back, VERIFY EP 0.77 to 1.39 times its baseline | `make test-long` (test_verify_unchanged_long) |
| VERIFY of refits at lambda 2^-20 from one 1,024-sample capture, twenty trials | at most one rollback, taken from the unchanged-bank target | 7 of 20 rolled back; the rolled-back refits are about three times worse in the model, see known issues | `make test-long` (test_verify_stats_long) |
| VERIFY decisions against the model's long-run EP, twenty refits | at least 19 agree | 20 of 20 agree, 6 rolled back | `make test-long` (test_verify_accuracy_long.verify_decision_accuracy_20) |
| VERIFY of a bank three or more times worse, twenty trials | at least 19 rollbacks | 20 of 20 rolled back | `make test-long` (test_verify_stats_long) |
| Singular capture | flag it and do not commit | a zero capture and a constant-envelope tone end ALIGN with ALIGN_RANGE; a tone switched on within the capture ends SOLVE with SINGULAR; COMMIT then finds nothing staged, on that channel only | `make test` (test_singular_capture) |
| Solver against numpy.linalg.lstsq, well-conditioned captures | relative error at most 1e-3 | 1.4e-7 at K·M = 15, 6.8e-7 at K·M = 28, 2.1e-7 to 3.8e-7 on the other builds | `make test` (dv/unit/solve, dv/unit/solve_km28, dv/params) |
| Binary32 FMA against softfloat f32_mulAdd | bit-exact | 50,048 operations and every FMA issued in a solve or LMS job, bit-exact | `make test` (dv/unit/fma, dv/unit/solve) |
| Every build parameter value at the top level | 1, 2, 4, 8 channels, order 3 to 7, depth 1 to 4, 16, 32, 64 nodes | builds (1,7,3,64), (2,6,2,16), (8,3,1,32), (1,4,4,16) and the default (4,5,3,32): sample path bit-exact, swaps, reset during a swap, the last node at full scale, an ILA round against lstsq and an LMS round bit-exact, eight channels adapting at once | `make test` (dv/params) |
| Synthesis, four channels, slow corner, 2,713 ps | met | 454,683 cells, 98,231 um² (macros at their library area); the synthesizer's estimate meets with 14 ps to spare, see known issues | `make synth` |
| Timing, four channels, after placement and repair, WC | no negative slack | after the repair step (ideal clock) +104.5 ps; after detailed placement -149.7 ps on a CFR pulse-generator product: missed, see known issues | `make pnr-place` |
| Layout, one channel, WC and BC | routed, no DRC violation, no negative slack | die 379.3 x 379.3 um, 42.1% utilization, 34 macros, 0 router DRC violations, GDS written; WC setup +107.2 ps, hold +29.9 ps; BC setup +293.0 ps, hold -32.0 ps on the `prdata` outputs: missed, see known issues | `make pnr` |
| Equivalence, routed one-channel netlist against the RTL | proved | equal, 34 macros compared at their pins | `make equivalence` (within `make pnr`) |
| Routed netlist from X | control outputs known after reset, one top-level test passes | test_gate_reset and test_sample_path.random_traffic_identity pass | `make gate-sim` |
| Line and branch coverage by unit, unit and top-level benches | 90% of lines and of branches per unit, every exclusion with a reason | every unit at or above 90% after 15 waivers, lowest cfr branches 90.0% and corr branches 90.1%; design 98.3% lines and 97.5% branches (97.3% and 96.4% raw) | `make coverage` |
| Functional coverage | every cover point of the test plan | 133 of 225 bins; holes listed in the test plan | `make coverage` |
| Tests | every unit and top-level test passes, failures only as listed | 223 test modules in the CI run: 219 passed, 5 failed. Four are listed below; the fifth, test_control.test_registers, still took 0x008 as unmapped after the VERSION register was added, and after its fix the control bench passes 11 of 11 | `make test` |
| Mutants, one-line test bugs | each killed, or proved equivalent, at most two waived | 52 rows: 40 killed, 10 proved equivalent with eqy, 2 waived | `make mutants` |
| Formal | bank-swap atomicity, exclusive observation grant | bank_swap proved by k-induction (depth 8) on the register-file tables for the polynomial stage at depth 1 and 3 and for the gain table; obs_grant proved (PDR) and BMC to depth 40; sequencer proved without a depth bound (k-induction) at 1, 2, 4 and 8 channels: queue order, one record per command in push order, queue and FIFO bounds, lease exclusivity and ending, commit and rollback bank state, with covers of a full queue, a full FIFO, a lease timeout and a VERIFY rollback | `make formal` |

### Firmware guidance on VERIFY

Measured on the design with `make test-long` (test_verify_accuracy_long). Switching to a tracking lambda
of 2^-16, or to the longest capture, after a bring-up at 2^-20 costs a run of rollbacks, because the
first refits are 2.1 to 4.2 times worse than the bring-up bank by the model's long-run EP. Once one is
kept, later refits are kept at 0.8 to 1.3 times the bank they replace.

| Refits | Rolled back | Agree with the long-run EP |
|---|---|---|
| lambda 2^-16 after a bring-up at 2^-20, 1,024 samples, twenty | 7, all before the first kept refit | 19 of 20 |
| lambda 2^-16 from bring-up, 1,024 samples, twenty | 3 | 17 of 20, see known issues |
| lambda 2^-20, 3,960 samples (the longest capture), ten | 5, all before the first kept refit | 10 of 10 |

### Area by unit

From `make synth-units` (the units kept as modules of their own). The per-channel units come from the
one-channel build (`SYNTH_CHANNELS=1`), because synthesis builds repeated modules flat. Macros count at
their library area, without the 2 um placement halo. The last column is from the same target run on the design
before the tables and the CFR pulse store moved into register files; units marked unchanged moved by
less than 20 um². The flat four-channel netlist of `make synth` is 98,231 um², against 133,771 um²
before, and its estimate met the clock with 14 ps to spare, against 23 ps before.

| Unit | Instances | Area each (um²) | Area, four channels (um²) | Each, with the tables and pulse store in flops (um²) |
|---|---|---|---|---|
| hdp_ingress | 4 | 48 | 194 | unchanged |
| hdp_cfr (five 64 x 64 register files) | 4 | 5,881 | 23,524 | 8,233 |
| hdp_lut (two 32 x 46 register files) | 4 | 1,431 | 5,722 | 2,400 |
| hdp_mpoly (six 64 x 64 register files) | 4 | 3,941 | 15,765 | 8,915 |
| hdp_prot | 4 | 942 | 3,767 | unchanged |
| hdp_cap (four 2048 x 39 SRAM macros) | 1 | 13,566 | 13,566 | unchanged |
| hdp_align (replica tables in six 32 x 46 register files) | 1 | 9,346 | 9,346 | 12,008 |
| hdp_corr | 1 | 7,596 | 7,596 | unchanged |
| hdp_solve (working store and coefficient store macros) | 1 | 10,405 | 10,405 | unchanged |
| hdp_seq | 1 | 953 | 953 | unchanged |
| hdp_regs | 1 | 320 | 320 | unchanged |

The tables use these register files, chosen by area with the halo counted against flops at 0.45 um² a
bit (measured on the gain table in flops). Every build uses macros, because an array would need fewer
than about 12 entries to be smaller in flops.

| Build (C, K, M, N) | Gain table | Polynomial stage | Replica |
|---|---|---|---|
| default (4,5,3,32) | 2 x 32x46 | 3 x 2 x 64x64 | 3 x 2 x 32x46 |
| (1,7,3,64) | 2 x 64x64 | 3 x 2 x 64x64 | 3 x 2 x 32x46 |
| (2,6,2,16) | 2 x 32x46 | 2 x 2 x 64x64 | 2 x 2 x 32x46 |
| (8,3,1,32) | 2 x 32x46 | 1 x 2 x 64x64 | 1 x 2 x 32x46 |
| (1,4,4,16) | 2 x 32x46 | 4 x 2 x 64x64 | 4 x 2 x 32x46 |

| Table | Macros with halo (um²) | Flops (um²) |
|---|---|---|
| gain table, 16 nodes | 419 | 518 |
| gain table, 32 nodes | 419 | 1,037 |
| gain table, 64 nodes | 791 | 2,074 |
| polynomial tap | 791 | 2,074 |
| replica tap | 419 | 1,037 |

For hdp_cfr we broke the area down by part (`make synth-units SYNTH_CHANNELS=1` with the CFR modules
added to `SYNTH_UNITS`; the CFR unit note has the table) and kept three savings that keep the 44-cycle
stage latency and the bit-exact output. The pulse taps sit in two 64 x 64 register files per stage, each
read by a pair of generators in alternate cycles with two taps per word (2,613 to 1,343 um² per unit).
The main-path delay of both stages is a 36-sample ring in one register file (887 to 466 um²). One
reciprocal square root, excess product and tap 0 product serve both stages in alternate slots (558 um²
less). Sharing across channels does not fit the request rate, since a stage can ask every other cycle,
and one register file per generator gains nothing once the halo is counted.

## Known issues

Each line is a missed target, a feature not yet built, a failing test or a weakness found by review,
with its reason. Test cases that fail for a listed reason are also in `dv/known_failures.txt`, so
`make test` reports them without failing.

- The one-channel layout misses hold at BC by 32.0 ps (TNS -1,067.6 ps) on the APB read-data outputs
  (`make pnr`). The constraints give the virtual clock of the ports the WC clock-tree latency (400 ps)
  at both corners, while the tree at BC is about 212 ps, so the BC hold check of the outputs is
  pessimistic by about 190 ps. The fix is a per-corner latency for that clock, which was not run. This
  is the best figure after two layout attempts on the register-file design. The route needs a second
  call of the router, which `syn/route_again.tcl` makes, and no single clean `make pnr` of the committed
  settings was run: the route and finish stages were rerun from the saved global route of the second
  attempt. The layout, its equivalence proof and the gate-level runs are of the design as it was when
  the tables moved into register files, before the CFR register files, the CFR written-tap record and
  the alignment-stream register stage.
- The synthesizer's estimate of the four-channel layout meets the clock with 14 ps to spare (`make
  synth`), under the 5% of the period (136 ps) asked for. It builds every operator just fast enough for
  the period, so pipelining a path makes it smaller but does not raise that figure; splitting the Farrow
  and correlator multipliers lowered it. The register stage ahead of the gain sums of the alignment stream
  is in. The path that most needs a stage is the window sum of the power limiter, which would change its
  specified trip timing and was not changed. The timing report of `make synth` times unbuffered
  high-fanout nets and is not quoted.
- The four-channel placement (`make pnr-place`) meets setup after the repair step (+104.5 ps at WC,
  ideal clock) but misses it after detailed placement by 149.7 ps (TNS -410.9 ps) on the complex product
  of a CFR pulse generator, which synthesis built as a ripple chain of full adders just fast enough for
  its own estimate. That product needs a register stage or a faster adder, which was not done. An earlier
  run of the same target, before the register-file storage, met after detailed placement (+239.6 ps) and,
  after the clock tree, met register to register (+173.7 ps, hold +3.7 ps) but missed setup by 214.2 ps
  on 7 port endpoints, the worst being `rst_n` to `s_axis_tx_tready` through the reset tree, because the
  port constraints carry the one-channel tree latency (400 ps) where the four-channel tree is 570 to
  600 ps. The clock tree was not run on this release. No full-size layout is routed.
- The crest-factor requirement, on fully loaded NR carriers, is met on 15 of 16 seeds. Seed 14 on
  channel 2 gives 7.74 dB at 2.53% added EVM, equal to the model (`test_sample_cfr.cfr_papr_nr_full_load`,
  listed as failing). The slot-start stimulus (`cfr_papr_target`, listed as failing) is a stress case
  beyond the requirement: its input PAPR of 10.1 to 10.5 dB lies well above the 8.4 dB of a complex
  Gaussian signal, and no CFR reaches 8.0 dB within 2.5% EVM on it, because clipping all but the 16
  largest samples to one level already adds 2.5 to 3.8%.
- VERIFY of refits: each trial of test_verify_stats refits the converged channel at lambda 2^-20 from
  one 1,024-sample capture, and 7 of 20 are rolled back (`test_verify_stats_long`, and the CI-sized
  `test_verify_stats.verify_keeps_good_bank`, both listed as failing). The rolled-back refits are about
  three times worse by the model's long-run EP, and VERIFY agrees with the long-run EP in 20 of 20 refits,
  so the rule is right to roll them back. An unchanged bank is kept in 20 of 20 VERIFYs.
- With lambda 2^-16 from bring-up, VERIFY rolled back 3 of 20 refits whose long-run EP is 0.89 to 1.24
  times the bank they replaced, so 17 of 20 decisions agree against at least 19
  (`test_verify_accuracy_long.verify_refits_tracking_lambda_from_bring_up_20`, listed as failing). The
  cause was not traced.
- EP_PEAK must be set to the 0.1% CCDF amplitude of the channel's signal. Its reset value suits the
  signal of the tests (rms 0.2 of full scale). EP leaves out the samples around the largest peaks, so a
  bank that only worsens the largest peaks is judged on the rest of the signal.
- The VERIFY defaults were set from 1,024-sample captures. With 256-sample captures (the DR-6 rounds)
  two of ten steady rounds were rolled back, without FAULT.
- `test_solve_km28.two_pass_matches_numpy` fails: its stimulus gives a second-fit matrix with condition
  number about 4,300, above the 1e3 bound that the check requires. The solver result matches NumPy to
  1.4e-6. The well-conditioned K·M = 28 two_pass case (condition number about 520) passes.
- `make coverage` exits non-zero because the functional report has 92 holes: SOLVE and LMS ending
  SINGULAR at the top level in that run (test_singular_solve and test_singular_capture landed after it),
  the sparse gap pattern on the four-channel build, and 88 bins of command by state by status, mostly
  trips, refusals and aborts in POLY, TABLE and TRACKING. The datapath saturation branches of the CFR
  stage, the correlator basis, the alignment stream and the Farrow filter, and the register field
  clamps are neither tested nor waived. Its run of every test took 71 minutes with 3 jobs on a shared
  machine, so CI does not run it; the line and branch figures above are from that run, before the last
  tests and RTL changes of this release were merged.
- A single complex tone cannot reach SOLVE: the delay search correlates squared envelopes, and a tone's
  envelope is constant, so ALIGN ends with ALIGN_RANGE. The singular case at the top level therefore
  uses a tone switched on within the capture.
- The sequencer proofs cover safety only: a command that never completes, and the TIMEOUT outcome of a
  trigger or commit tag, are not proved. The order in which the completion FIFO hands records out is
  checked by the control bench, not proved. The cover tasks run at two channels.
- Three rows of the mutant table (M42, M46 and M51) were proved with eqy's `pdr` strategy alone, because
  its `sat` strategy passed a mutant that is not equivalent. The older proofs still try `sat` first. M04,
  M06 and M28 were rechecked with `pdr` alone and pass; M03 was undecided after 900 s that way, and M01,
  M17 and M27 were not rechecked.
- `JOB_STATUS_EP` is routed to the solver by the sequencer but never issued, and the solver would refuse
  it. Its branch is waived in the coverage report as unreachable.
- One run of `.ci/run` in a fresh clone with an empty HOME took 28 minutes on 8 cores (lint 1, tests
  18, elaboration under 1, proofs 5, mutants 5, installation the rest). It failed on one test,
  test_control.test_registers, whose unmapped-address check still read 0x008, now the VERSION register.
  The test was fixed after that run and passes with its bench (11 of 11), but the whole of `.ci/run`
  was not run again. On 2 cores the run is estimated at about two hours from the per-test times; that
  was not measured. The statistical runs are in `make test-long` and not in this figure. Of them only
  test_table_aclr was run on the final design. The VERIFY trials, decision accuracy and refit rates
  were run on the design before the register-file storage, the CFR changes and the alignment register
  stage, which change the latency by one cycle and leave the adaptation arithmetic as it was.
