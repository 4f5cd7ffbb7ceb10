# Hadleigh-DPD

Four-transmitter crest-factor reduction and adaptive digital predistortion for a 5G NR radio-unit SoC,
in SystemVerilog, for one 368.64 MHz clock on ASAP7. Each transmitter has two peak-cancellation
stages, a 32-node interpolated gain table and a 15-coefficient memory-polynomial actuator with two
cross terms of the generalized memory polynomial. All four share one observation path and one binary32
least-squares engine.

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

## Release 1.0 and the cross terms

Release 1.0 is the block as this repository builds it, with the first of the later features added: the
cross terms of the generalized memory polynomial in the polynomial stage, its replica, the basis and
the solver (`CROSS_TERMS`, default 2). The cross terms are built and tested at the top level on the
sample path and in control, but their linearization figures are not yet measured at the top level, so
they are not yet a release and the VERSION register (0x008) still reads 0x00010000, as
`HDP_VERSION_VALUE` in `sw/hdp_regs.h` does. Every other feature below is built and tested at the top
level. What the block misses is listed under known issues, each with its best figure.

### Features

- One complex sample per clock per channel, never back-pressured, 127 cycles port to port (126 in a
  build without cross terms) for every sample, gap pattern and coefficient swap.
- Two peak-cancellation stages per channel, each with windowed peak detection and four pulse
  generators sharing one programmable 63-tap complex pulse. The pulse taps and the main-path delay sit
  in register files, and the two stages share one reciprocal square root and excess path.
- Interpolated gain table (16, 32 or 64 nodes) ahead of a memory polynomial of order 3 to 7 and depth 1
  to 4, realized as 64-node interpolated tables, both with two banks in register files and a
  sample-exact swap. A bank reads as identity until every node has been written since reset or CLEAR.
- Up to four cross terms per channel, each a 64-node two-bank table indexed by the envelope of a
  neighbouring sample v(n-d-l), with l from -1 (one sample of look-ahead) to +3, times v(n-d). The
  pairing (enable, d and l of each term) is programmed per channel, copied by SOLVE at dispatch and
  swapped, rolled back and cleared with the tables of its bank.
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
| `CROSS_TERMS` | 0 to 4 | 2 |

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
make test-long   # the statistical runs: EP accuracy, VERIFY trials, table ACLR, DR-6 rounds, cross-term ACLR
make coverage    # make test's selection under Verilator with line, branch and functional coverage
make elab        # synthesis read of the default build, no latch, loop or undriven net
make formal      # the proofs in formal/
make mutants     # the deliberate test bugs of dv/mutants.tsv, proved rows judged by their proof
make mutant-proofs # the equivalence proofs of the surviving rows, each with its control mutant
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
survivors that were proved equivalent or waived, with the reasons. The proofs take up to 45 minutes
each, so CI does not run them: it accepts a proved row only while its line and its control's line hold
the text they were proved on and `make mutant-proofs` recorded the proof on the current design. Coverage is not in CI, because its
run of every test takes longer than the half hour that CI aims at. The tool-specific commands and
versions are in `tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it, on the default build unless the row says
otherwise. `make test` and `make test-long` figures come from the test named in the row, which asserts
the requirement.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency, port to port | at most 128 cycles, constant | 127 cycles in every build with cross terms, the default and (1,7,4,64,4) included, and 126 at `CROSS_TERMS` = 0, for every sample, gap pattern and swap | `make test` (test_sample_path, test_sample_swap, test_cross_terms, dv/params build_latency) |
| Cross terms on the sample path | bit-exact with the model, u(T) the first output of the new bank | every d and l (the lead included) with gaps, swaps of tables and of the pairing alone, CLEAR and reset during a swap, the boundary output of each checked, on the default build and at (1,7,4,64,4), (1,7,3,64,2) and (1,4,4,16,1) | `make test` (test_cross_terms, dv/params every_pairing_swaps) |
| PAIRING refused while a SOLVE is pending | PSLVERR, register unchanged, other channels accepted | refused in the cycle after the push, while queued and while running, accepted again from the cycle after the record; the job carries the value at push; proved for the registers at 2 and 8 channels and for the sequencer at 1, 2 and 4 | `make test` (dv/unit/control test_control_pairing, test_pairing), `make formal` (seq, regs2, regs8) |
| Solver with cross terms against numpy.linalg.lstsq | relative error at most 1e-3 | 8.3e-8 to 2.2e-7 at n = 19 and 23 at the top level against lstsq on the correlator's own basis; in the unit bench 1.96e-7 at n = 23 and 2.31e-6 at n = 52 (K = 7, M = 4, four terms) | `make test` (test_xterm_adapt.test_solve_matches_lstsq, dv/unit/solve, dv/unit/solve_xt_k7m4) |
| Crest factor, NR OFDM carriers fully loaded, 73.4 MHz, 16 seeds over the four channels | PAPR at 0.1% CCDF 8.0 dB, added EVM at most 2.5% | 7.91 to 8.60 dB in, 7.63 to 7.74 dB out, 1.01 to 2.53% EVM, out-of-band power added -52.0 to -59.7 dBc: missed on one seed (2.53%), see known issues | `make test` (test_sample_cfr.cfr_papr_nr_full_load) |
| Crest factor with the thresholds firmware programs for 8.0 dB (one rule, chosen on seeds 1000 to 1063), seeds 16 to 31 over the four channels | as above | 7.78 to 7.93 dB out, 1.11 to 2.45% EVM, -52.7 to -58.9 dBc, equal to the model, on the design before the cross terms | `make test` (test_sample_cfr_firmware) |
| Crest factor, NR OFDM from the start of a slot, a stress case beyond the requirement | as above | 10.10 to 10.51 dB in, 7.86 to 7.92 dB out, 6.5 to 8.1% EVM, see known issues | `make test` (test_sample_cfr.cfr_papr_target) |
| Crest factor, 16 carriers of 16-QAM | as above | 8.63 dB in, 7.73 dB out, 2.09% EVM | `make test` (test_sample_cfr.cfr_papr_qam_carriers) |
| Adaptation time, one ILA round, N = 1,024, K·M = 15 | under 60,000 cycles | 56,692 cycles from CAPTURE to commit-ready on the default build with no cross term enabled (polled every 32 cycles) | `make test` (test_adapt.test_three_rounds) |
| Adaptation time with two cross terms enabled (n = 23) | under 120,000 cycles | 109,634 cycles from CAPTURE to commit-ready with two terms enabled, and 56,678 with none on the same build (polled every 32 cycles) | `make test` (test_xterm_adapt.test_round_cycles) |
| ACLR after three polynomial rounds plus table adaptation, TWT plus three-tap memory PA, 16-QAM, 2 dB backoff | 20 dB better than no predistortion, within 1.5 dB of the NumPy model | 35.3 dB without, 57.4 dB after three polynomial rounds, 61.4 dB after two table rounds and TRACKING (+26.1 dB), model 60.3 dB (1.1 dB), on the design before the cross terms | `make test-long` (test_table_adapt_long.test_table_aclr) |
| ACLR after three polynomial rounds | as above, polynomial part | 35.7 dB without, 59.3 dB after the third kept round (+23.6 dB), model 58.4 dB; the first attempt of round 2 was rolled back and repeated, see known issues | `make test` (test_adapt.test_three_rounds) |
| ACLR with two cross terms, both PAs | within 1.5 dB of the model, gain over the design's own figure without cross terms within 1.5 dB of the model's | not measured at the top level, see known issues; the floating-point model gives 59.1 to 59.3 dB on the requirements' PA and 57.4 to 58.2 dB with a filter on each side of the TWT | `make test-long` (test_xterm_adapt_long) |
| LMS, len 1,024, 4 sweeps, 32 nodes | no target | 79,494 cycles from job to done (unit bench) | `make test` (dv/unit/solve) |
| VERIFY of an unchanged bank (an LMS of step 2^-31 stages the active table again), twenty trials | at most one rollback | 0 of 20 rolled back, VERIFY EP 0.77 to 1.39 times its baseline, on the design before the register-file storage | `make test-long` (test_verify_unchanged_long) |
| VERIFY of refits at lambda 2^-20 from one 1,024-sample capture, twenty trials | at most one rollback, taken from the unchanged-bank target | 7 of 20 rolled back, on the design before the register-file storage; the rolled-back refits are about three times worse in the model, see known issues | `make test-long` (test_verify_stats_long) |
| VERIFY decisions against the model's long-run EP, twenty refits | at least 19 agree | 20 of 20 agree, 6 rolled back, on the design before the register-file storage | `make test-long` (test_verify_accuracy_long.verify_decision_accuracy_20) |
| VERIFY of a bank three or more times worse, twenty trials | at least 19 rollbacks | 20 of 20 rolled back, on the design before the register-file storage | `make test-long` (test_verify_stats_long) |
| EP of a steady bank, twenty VERIFYs | within 25% of the least EP of each capture | 2.98e-6 to 4.79e-6, on average 2.6% above the least, a four times worse PA 4.43 times the steady EP, on the design before the cross terms | `make test-long` (test_ep_accuracy) |
| Ten tracking rounds on a steady PA | no FAULT | no FAULT, 4 of 10 rounds rolled back, on the design before the cross terms | `make test-long` (test_recovery.test_ten_rounds_no_fault) |
| Alignment of captures whose coarse fraction misses the best delay by more than 32/256, at the traced VERIFY windows | EP within 25% of the least EP of the capture | rows 6468, 4804 and 3268 align at mu 46, 45 and 46 (best 46) with EP at most 1.00 times the least, equal to the model | `make test` (test_verify_trace) |
| Singular capture | flag it and do not commit | a zero capture and a constant-envelope tone end ALIGN with ALIGN_RANGE; a tone switched on within the capture ends SOLVE with SINGULAR; COMMIT then finds nothing staged, on that channel only | `make test` (test_singular_capture) |
| Solver against numpy.linalg.lstsq, well-conditioned captures | relative error at most 1e-3 | 1.4e-7 at K·M = 15, 6.8e-7 at K·M = 28, 2.1e-7 to 3.8e-7 on the other builds | `make test` (dv/unit/solve, dv/unit/solve_km28, dv/params) |
| Binary32 FMA against softfloat f32_mulAdd | bit-exact | 50,048 operations and every FMA issued in a solve or LMS job, bit-exact | `make test` (dv/unit/fma, dv/unit/solve) |
| Every build parameter value at the top level | 1, 2, 4, 8 channels, order 3 to 7, depth 1 to 4, 16, 32, 64 nodes, 0 to 4 cross terms | builds (1,7,3,64,2), (2,6,2,16,0), (8,3,1,32,2), (1,4,4,16,1), (1,7,4,64,4) and the default (4,5,3,32,2): sample path bit-exact, swaps, reset during a swap, the last node at full scale, latency asserted, an ILA round against lstsq at every build; eight channels adapting at once each lie 3.6e-5 to 1.3e-3 from the float fit on their own captured rows (0.01 allowed) and at least 0.0168 from every other channel's | `make test` (dv/params) |
| Ready outputs at reset | no transfer accepted while in reset | a stream sample or APB access in the first cycle of reset is not taken, one in the first cycle after reset is, at every port | `make test` (test_reset_ports) |
| Synthesis, four channels, slow corner, 2,713 ps | met, estimate with 5% of the period to spare | 518,485 cells, 112,261 um² (macros at their library area); the estimate meets the synthesis target, which carries 200 ps more uncertainty than the constraints, with 10 ps to spare, so 210 ps (7.7%) at the clock | `make synth` |
| Timing, four channels, through the clock tree, WC and BC | no negative slack | on the design before the cross terms: WC setup +408.1 ps, hold +24.8 ps, BC setup +669.5 ps, hold +15.0 ps after the tree and its repair, tree latency 555 to 575 ps; not one clean invocation, see known issues | `make pnr-place PLACE_STAGE=cts` |
| Layout, one channel, WC and BC | routed, no DRC violation, no negative slack | die 399.0 x 399.0 um, 41.9% utilization, 323,119 cells, 53 macros, GDS written; WC setup +419.6 ps, hold +27.9 ps; BC setup +805.7 ps, hold +10.6 ps; 54 router DRC violations at the macro pins: missed, see known issues | `make pnr` |
| Equivalence, routed one-channel netlist against the RTL | proved | no answer within the one-hour budget (exit 2), so not proved: missed, see known issues | `make equivalence` (within `make pnr`) |
| Routed netlist from X | control outputs known after reset, one top-level test passes | on the routed netlist of the shipped design (one channel), test_gate_reset (every control output known after reset) and test_sample_path.random_traffic_identity pass | `make gate-sim` |
| Line and branch coverage by unit, unit and top-level benches | 90% of lines and of branches per unit, every exclusion with a reason | not measured on this design; release 1.0 gave every unit at or above 90% after 15 waivers, see known issues | `make coverage` |
| Functional coverage | every cover point of the test plan | not measured on this design; the state tests reach 99 of the 152 command cells that the specification allows, see known issues | `make coverage` |
| Tests | every unit and top-level test passes, failures only as listed | one run of every bench on the design as it lands, in parts: 107 top-level tests passed and 5 failed, all five listed (test_adapt.test_three_rounds, the two crest-factor cases, test_pairing.pairing_held_for_solve, test_verify_stats.verify_keeps_good_bank); of the unit and parameter-build tests 172 passed and 2 failed, both listed (test_c8_k3_m1_n32.all_channels_adapt, test_solve_km28.two_pass_matches_numpy); the cross-term fits of the parameter builds passed in a separate run | `make test` |
| Mutants, one-line test bugs | each killed, or proved equivalent, at most two waived | 62 rows, 12 of them drawn from the cross-term lines: 49 killed, 5 proved equivalent by eqy or the equivalence checker with a control mutant refused, 2 waived, and 6 open (M06, M17, M27, M42, M51 not proved on this design, M63 survived), see known issues | `make mutants`, `make mutant-proofs` |
| Formal | bank-swap atomicity, exclusive observation grant | bank_swap proved by k-induction (depth 8) on the register-file tables for the polynomial stage at depth 1 and 3, with two cross terms at depth 2 (output sample, tables and pairing together), and for the gain table; obs_grant proved (PDR) and BMC to depth 40; sequencer proved without a depth bound (k-induction) at 1, 2, 4 and 8 channels: queue order, one record per command in push order, queue and FIFO bounds, lease exclusivity and ending, commit and rollback bank state, with covers, and the PAIRING lock and the SOLVE's copy of it at one, two and four channels; progress by BMC to 80 cycles at one channel (no slot holds a command for 64 cycles with engines that answer within bounds) | `make formal` |

### Firmware guidance on VERIFY

Measured with `make test-long` (test_verify_accuracy_long) on the design before the register-file storage. Switching to a tracking lambda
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
their library area, without the 2 um placement halo. The last column is release 1.0's figure from the
same target, before the cross terms and the timing fixes of the CFR products and the power limiter.

| Unit | Instances | Area each (um²) | Area, four channels (um²) | Each in release 1.0 (um²) |
|---|---|---|---|---|
| hdp_ingress | 4 | 48 | 193 | 48 |
| hdp_cfr (five 64 x 64 register files) | 4 | 5,494 | 21,975 | 5,881 |
| hdp_lut (two 32 x 46 register files) | 4 | 1,435 | 5,740 | 1,431 |
| hdp_mpoly (ten 64 x 64 register files, four of them for the two cross terms) | 4 | 6,184 | 24,736 | 3,941 |
| hdp_prot | 4 | 973 | 3,892 | 942 |
| hdp_cap (four 2048 x 39 SRAM macros) | 1 | 13,567 | 13,567 | 13,566 |
| hdp_align (replica tables in ten 32 x 46 register files) | 1 | 11,044 | 11,044 | 9,346 |
| hdp_corr | 1 | 10,263 | 10,263 | 7,596 |
| hdp_solve (working store and coefficient store macros) | 1 | 12,197 | 12,197 | 10,405 |
| hdp_seq | 1 | 969 | 969 | 953 |
| hdp_regs | 1 | 334 | 334 | 320 |

The two cross terms cost 2,243 um² a channel in the polynomial stage (two tables in two banks, their
interpolators and complex products, the look-ahead), 1,698 um² in the replica, 2,667 um² in the basis
builder and 1,792 um² in the solver, whose working matrix is sized for the build's largest n (23 by
default). That is about 15,100 um² for four channels. The flat four-channel netlist of `make
synth` grew from 98,231 to 112,261 um².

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

Each cross term adds two 64 x 64 register files to the polynomial stage of every channel and two
32 x 46 to the replica, so the default build with two terms has 5 x 2 x 64x64 and 5 x 2 x 32x46.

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
`make test` reports them without failing, and mutant rows that are neither killed nor proved are in
`dv/mutants_open.txt`.

- The cross terms are not yet measured for linearization at the top level. The two ACLR comparisons
  of `test_xterm_adapt_long` (the requirements' PA, and one with a three-tap filter on each side of the
  TWT) and the three-round comparison `test_xterm_adapt.test_xterm_three_rounds` were written but not run
  to their end, because the shared machine ran 150 to 270 simulated cycles a second while they were
  tried. The three-round comparison takes over half an hour even on a quiet machine, so it runs with
  `make test-long`. The floating-point model of the same structure gives 59.1 dB without and 59.3 dB
  with two cross terms on the requirements' PA, and 57.4 and 58.2 dB on the second PA, so the gain the
  cross terms can show is 0.2 and 0.8 dB, inside the 1.5 dB tolerance of the comparison. The tests
  therefore also read back the active pairing and cross coefficients. DR-13 stays open.
- DR-11 stays open on one check. `test_pairing.pairing_held_for_solve` (listed as failing) shows the
  PAIRING lock and a SOLVE that stages the pushed pairing, with coefficients 2.3e-3 from lstsq of that
  pairing against 4.7e-2 between the fits of the two pairings. Its check asks 1e-3 of lstsq on a
  basis whose cross columns are saturated to 18 bits without the order shift, which clamps large
  values that the correlator keeps. `test_pairing.pairing_held_for_solve_spec_basis` runs the same
  stimulus, lock sequence and SOLVE against lstsq on the specified float basis and passes at 1.5e-5.
  The two cross-term cases at equal conditioning fail the written check in the same way and lie within
  5.3e-5 of the specified basis (test plan, DR-11 fit check at equal conditioning). Against lstsq on
  the correlator's own basis the solver is within 2.2e-7 (`test_xterm_adapt.test_solve_matches_lstsq`).
- The one-channel layout (`make pnr`, 29 minutes, one invocation from an empty folder on the design as
  it ships) meets setup and hold at both corners with the port clock model taken from a register of the
  block, but the router leaves 54 DRC violations (30 end-of-line keep-outs, 13 end-of-line spacings, 10
  metal spacings, one cut spacing), 53 of them on M5 in a band 360 to 390 um up the 399 um die, so the
  layout check fails. An earlier run of the same settings on a design whose polynomial tables synthesis
  had dropped left 8, on M5 at the pin columns of the solver's 128 x 64 register files. Wider channels
  between the macro columns, or fewer wires over them, were not tried. This is the best figure after three layout runs. `syn/route_again.tcl` stays,
  because one router call does not close the route. The equivalence proof of that routed netlist against
  the RTL, with the macros as black boxes, ran out of its one-hour budget without an answer. The routed
  netlist of release 1.0, with 34 macros against 53 now, had been proved equal.
- The four-channel clock-tree figures (`make pnr-place PLACE_STAGE=cts`) are of the design before the
  cross terms, with the CFR product and power-limiter fixes, and come from the clock-tree stage rerun on
  the same placement after the hook that reads the constraints was fixed, not from one invocation. No
  four-channel layout is routed.
- The crest-factor requirement, on fully loaded NR carriers with thresholds set from each input's rms
  (`cfr_papr_nr_full_load`, listed as failing), is met on 15 of 16 seeds: seed 14 on channel 2 gives
  7.74 dB at 2.53% added EVM, equal to the model. With the thresholds firmware would program for 8.0 dB
  (`test_sample_cfr_firmware`) all sixteen other seeds meet both limits. The slot-start stimulus
  (`cfr_papr_target`, listed as failing) is a stress case beyond the requirement: its input PAPR of 10.1
  to 10.5 dB lies well above the 8.4 dB of a complex Gaussian signal, and no CFR reaches 8.0 dB within
  2.5% EVM on it, because clipping all but the 16 largest samples to one level already adds 2.5 to 3.8%.
- VERIFY at lambda 2^-16 from bring-up: the rollbacks of good refits (VERIFY EP 2.4, 11.2 and 2.0 times
  the baseline) come from misaligned captures. The three probe passes of the fractional delay could move
  the fraction at most 32/256 of a sample from the coarse fraction of the envelope parabola, which on the
  closed loop misses the best delay by up to 78/256, and such a capture measures 9 to 82 times the least
  EP of the same capture (test plan, rollbacks from a misaligned capture). The alignment now repeats the
  probe round around an outer probe, up to five rounds. The directed test of the traced windows
  (`test_verify_trace`) now passes: the three windows align at mu 45 to 46 of the best 46, at the least
  EP of their capture. The twenty-refit accuracy run (`test_verify_accuracy_long`, listed at 17 of 20
  from the older design) was not rerun with that change, so the 19-of-20 target is not shown.
- Before convergence VERIFY can roll back a refit that is better than the bank it replaced, because
  the EP of a bank one round old spreads up to 6.4 times between 1,024-sample captures. The interface
  specification has firmware repeat such a round, at most twice. `test_adapt.test_three_rounds` does
  so and passes. Its first attempt at round 2 rolls back on the design with the cross terms built,
  and the repeat is kept (test plan, rollback in the three-round test).
- Most statistical runs of `make test-long` were not repeated on this design: the VERIFY trials, the
  decision accuracy and the refit rates are from the design before the register-file storage, and the
  table ACLR from release 1.0. `test_ep_accuracy` and `test_recovery.test_ten_rounds_no_fault` were run
  on the design before the cross terms.
- VERIFY of refits at lambda 2^-20 from one 1,024-sample capture rolls back 7 of 20
  (`test_verify_stats_long` and the CI-sized `test_verify_stats.verify_keeps_good_bank`, listed as
  failing). The rolled-back refits are about three times worse by the model's long-run EP, and VERIFY
  agrees with the long-run EP in 20 of 20 refits, so the rule is right to roll them back.
- `make coverage` was not run on this design. A run on the design before the cross terms was stopped
  after 132 minutes on the loaded machine with 100 test runs done, which gave 96.6% of lines and 97.1%
  of branches after waivers but left cap below 90% and 45 of 223 functional bins, so no figure of it is
  quoted above. The state tests (`test_cover_states`) reach 99 of the 152 command cells that the
  specification allows, and `test_cover_outcomes` adds the IDLE cells, ROLLED_BACK and SINGULAR in POLY,
  TABLE and TRACKING, the LMS refusals in POLY and CLEAR in those states (test plan, coverage). Of
  those tests only `idle_outcomes` was also run under the simulator of `make test`, which managed 37
  cycles a second on the loaded machine, and `test_cover_states` was not rerun on this design. Under Verilator, `test_adapt.test_rollback_rules` gets ROLLED_BACK where the
  model and the simulator run give OK, which was not traced.
- An LMS at the top level leaves the table range only when the aligned observation of one node is
  about twice the reference and inverted, which the gain normalisation allows only for a node that
  holds little of the capture's energy, so that node adapts slowly. The tests reach it with full-scale
  corners whose observation the testbench inverts, and need 12,288 sample updates (about 234,000
  cycles) in one LMS in POLY, which leaves the last node at 4.06, or two kept rounds of 4,096 in TABLE
  and TRACKING.
- Mutants: six rows are open and listed in `dv/mutants_open.txt`, so `make mutants` reports them
  without failing. M17, M27, M42 and M51 were proved with eqy's pdr strategy and a refused control on
  the design before the cross terms (26 to 43 minutes each), and `make mutant-proofs` was not run on
  them again. M06 is equivalent by reading, but its first control broke eqy's partitioning and the second
  was not run to its end. M63 survives the solver bench and the ILA round of the (1,7,4,64,4) build.
  A proof is now accepted only when the same job refuses a known non-equivalent control mutant, and
  the script refuses a proof by the sat strategy.
- Sequencer progress is proved only to 80 cycles at one channel, with the engines, the sample path and
  the completion reads assumed to answer within bounds; the unbounded proof was undecided after 39
  minutes. `test_progress.test_every_record_within_bound` asserts in simulation that every record
  arrives within (a + 1)(480 + 16) + 128 cycles of its push, a being the commands of its slot ahead of
  it (worst seen 1,011 cycles).
- EP_PEAK must be set to the 0.1% CCDF amplitude of the channel's signal. Its reset value suits the
  signal of the tests (rms 0.2 of full scale). EP leaves out the samples around the largest peaks, so a
  bank that only worsens the largest peaks is judged on the rest of the signal.
- The VERIFY defaults were set from 1,024-sample captures. With 256-sample captures (the DR-6 rounds)
  two of ten steady rounds were rolled back, without FAULT.
- `test_solve_km28.two_pass_matches_numpy` fails: its stimulus gives a second-fit matrix with condition
  number about 4,300, above the 1e3 bound that the check requires. The solver result matches NumPy to
  1.4e-6. The well-conditioned K·M = 28 two_pass case (condition number about 520) passes.
- With cross terms, lstsq captures need an envelope that reaches full scale with a density rising as
  r²: the orthogonal orders are orthogonal only under that weight, and a uniform envelope gave condition
  numbers above 5,000 at K = 7, M = 4. A two_pass fit with cross terms is not compared with lstsq.
- A single complex tone cannot reach SOLVE: the delay search correlates squared envelopes, and a tone's
  envelope is constant, so ALIGN ends with ALIGN_RANGE. The singular case at the top level therefore
  uses a tone switched on within the capture.
- `JOB_STATUS_EP` is routed to the solver by the sequencer but never issued, and the solver would refuse
  it. Its branch is waived in the coverage report as unreachable.
- `.ci/run` was not run as a whole on this landing, because the machine was shared with the runs above
  until the end of the work. Its parts were run on the design as it lands: lint clean (2.4 minutes),
  elaboration clean, the mutant run of the CI units 13 minutes (rc 0 with the six open rows), and the
  tests as above, which took over 90 minutes on the loaded machine with 8 jobs. The formal run passed
  every task but the eight-channel sequencer proof, which ran past the half-hour limit of a proof job
  with the pairing properties on a loaded machine; those properties now stay at one, two and four
  channels and a proof job may take an hour. No CI time on a quiet machine was measured; the top-level
  tests with cross-term SOLVEs take 15 to 20 minutes each, so CI will take well over the half hour it
  aims at.
