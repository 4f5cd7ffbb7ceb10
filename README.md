# Hadleigh-DPD

Four-transmitter crest-factor reduction and adaptive digital predistortion for a 5G NR radio-unit SoC,
in SystemVerilog, for one 368.64 MHz clock on ASAP7. Each transmitter has two peak-cancellation
stages, a 32-node interpolated gain table and a 15-coefficient memory-polynomial actuator with two
cross terms of the generalized memory polynomial. All four share one observation path and one binary32
least-squares engine. In the 200 MHz wide mode two channels join as one transmitter at two samples per
clock (737.28 Msps), so the block serves four transmitters at 75 MHz, two at 200 MHz, or one of each.

```
 s_axis_tx[c] -> ingress -> hdp_cfr x2 -x-> hdp_lut -v-> hdp_mpoly -u-> hdp_prot -> tx_out[c]
                                       |
                               reference tap x[c]
                                       |
 s_axis_obs -(tdest)-> hdp_cap -> ref/obs RAM 4096x32 -> hdp_align -> hdp_corr -> hdp_solve
                          |                              (replica)   LMS samples    |
                   orx_sel, orx_en, orx_wide                            shadow-table writes
 APB -> hdp_regs <-> hdp_seq (queue, channel states, lease, commit, rollback)

 wide pair k: lanes 2k and 2k+1 joined by links in ingress, hdp_cfr, hdp_mpoly and hdp_prot
```

## Release 1.1

Release 1.1 is the block as this repository builds it: release 1.0 with the first of the later
features, the cross terms of the generalized memory polynomial in the polynomial stage, its replica,
the basis and the solver (`CROSS_TERMS`, default 2). On a PA whose envelope memory needs them, two
cross terms gain 8.8 dB of ACLR, as the float model of the same structure predicts (9.0 dB). The
VERSION register (0x008) reads 0x00010001, as `HDP_VERSION_VALUE` in `sw/hdp_regs.h` does. Every
feature below is built and tested at the top level. What the block misses is listed under known
issues, each with its best figure. The one-channel layout of the design as it lands routes every net
with no DRC violation and meets setup and hold at both corners, but the equivalence of the routed
netlist to the RTL is proved only from the synthesized netlist on, so `make pnr` fails at its last
step.

This tree also builds the second later feature, the 200 MHz mode at two samples per clock
(`WIDE_MODE`, default 1), in full and tested at the top level. It is not yet release 1.2: the wide
logic has not been routed, and the equivalence proof of the RTL against the synthesized netlist and
the coverage run of the design with it are still to be done (known issues), so VERSION still reads 1.1. A build with `WIDE_MODE` = 0 is release 1.1 at its ports.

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
  worse bank from capture noise, and an alignment gain fitted over the same samples.
- A 16-entry command queue over APB4 with per-channel ordering, a completion FIFO and one interrupt.
- A wide mode per pair of channels (WIDE_MODE register): channels 2k and 2k+1 carry the even and odd
  samples of one 200 MHz transmitter addressed as channel 2k, bit for bit the output of one channel
  run on the combined sequence. The CFR peak window spans both lanes, generator pairs emit both lanes'
  halves of a pulse, the polynomial stage takes its taps across lanes, the protection unit works per
  transmitter, and a commit swaps at any sample index. The mode changes only while both channels are
  idle, and a change flushes both lanes to the state reset leaves. The observation receiver delivers
  two samples per beat for a wide capture (`orx_wide`), which alignment, correlation, the solver and
  LMS process as a sequence.

### Build parameters

| Parameter | Values | Default |
|---|---|---|
| `NUM_CHANNELS` | 1, 2, 4, 8 | 4 |
| `POLY_ORDER` | 3 to 7 | 5 |
| `MEMORY_DEPTH` | 1 to 4 | 3 |
| `LUT_NODES` | 16, 32, 64 | 32 |
| `CROSS_TERMS` | 0 to 4 | 2 |
| `WIDE_MODE` | 0, 1 (0 at one channel) | 1 |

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
| `s_axis_obs_tdata`, `s_axis_obs_tdest`, `s_axis_obs_tvalid` | in | 28 (1 + W), 3, 1 | observation samples, 14-bit I and Q, two per beat with wide mode built (earlier in the low half), channel tag |
| `s_axis_obs_tready` | out | 1 | high in every cycle out of reset |
| `orx_sel`, `orx_en`, `orx_wide` | out | 3, 1, 1 | observation switch, two samples per beat |
| `irq` | out | 1 | interrupt |

C is `NUM_CHANNELS` and W is `WIDE_MODE`.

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
make mutants-long # the rows judged by a make test-long test, each verdict recorded with a digest of what it read
make synth       # four-channel default at the slow corner (SYNTH_WIDE=0 for the build without wide mode)
make synth-units # area by unit
make pnr-place   # four-channel default through placement and repair
make pnr         # one-channel build to routed layout, with the layout check and equivalence
make gate-sim    # the routed one-channel netlist from X, with two top-level tests
```

`make test` runs most top-level tests (those of `dv/top` and `dv/params`) in a fast build of their
bench, which leaves out the testbench's stand-ins and every bound checker of `rtl/checkers/`, because
the simulator runs the design several times faster without forces and concurrent assertions. The
tests that use a stand-in run in the checked build as before, and so do short closed-loop tests that
keep the checkers of cap, align, corr, solve, seq and regs running at the top level:
`test_adapt.test_commit_tag_in_flight_at_timeout` (all six), `test_capture.test_capture_each_channel`,
`test_capture.test_alignment_zero_capture`, `test_commands.test_dispatch_errors` and
`test_regs.test_read_write_behaviour`. The checkers of the sample-path units run with the stand-in
tests. `dv/checked_tests.txt` lists the checked tests, and `dv/README.rst` gives the two builds. The
unit benches keep their checkers. Two sample-path tests, `test_sample_cfr.cfr_clustered_peaks` and
`test_sample_path.reset_mid_traffic`, also run with the CFR settings forced through the register
stand-in instead of APB, in the checked build, and report as `<test>@force`. In both builds a stream
player in the testbench top plays the closed loop and the sample stimulus in blocks of 32 cycles, so
Python wakes once per block; `HDP_TB_PLAYER=0` drives the ports cycle by cycle instead, and
`dv/top/player_compare.py` checks that both give the same records.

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
| Solver with cross terms against numpy.linalg.lstsq | relative error at most 1e-3 | 8.3e-8 to 2.2e-7 at n = 19 and 23 at the top level against lstsq on the correlator's own basis; in the unit bench 1.96e-7 at n = 23 and 2.31e-6 at n = 52 (K = 7, M = 4, four terms); a SOLVE with no term after a committed bank with one, against lstsq of the target that bank regenerates: 1.95e-7 (ILA) and 3.14e-7 (two_pass) at the default build, 2.4e-5 and 4.5e-5 at (1,7,4,64,4), 2.9e-7 and 9.2e-8 at (1,4,4,16,1), and every replica table write of such a load equal to the model of the conversion | `make test` (test_xterm_adapt.test_solve_matches_lstsq, test_solve_pairing_change, dv/params, dv/unit/solve test_solve_replica, dv/unit/solve_xt_k7m4) |
| Crest factor, NR OFDM carriers fully loaded, 73.4 MHz, 16 seeds over the four channels | PAPR at 0.1% CCDF 8.0 dB, added EVM at most 2.5% | 7.91 to 8.60 dB in, 7.63 to 7.74 dB out, 1.01 to 2.53% EVM, out-of-band power added -52.0 to -59.7 dBc: missed on one seed (2.53%), see known issues | `make test` (test_sample_cfr.cfr_papr_nr_full_load) |
| Crest factor with the thresholds firmware programs for 8.0 dB (one rule, chosen on seeds 1000 to 1063), seeds 16 to 31 over the four channels | as above | 7.78 to 7.93 dB out, 1.11 to 2.45% EVM, -52.7 to -58.9 dBc, equal to the model, on the design before the cross terms | `make test` (test_sample_cfr_firmware) |
| Crest factor, NR OFDM from the start of a slot, a stress case beyond the requirement | as above | 10.10 to 10.51 dB in, 7.86 to 7.92 dB out, 6.5 to 8.1% EVM, see known issues | `make test` (test_sample_cfr.cfr_papr_target) |
| Crest factor, 16 carriers of 16-QAM | as above | 8.63 dB in, 7.73 dB out, 2.09% EVM | `make test` (test_sample_cfr.cfr_papr_qam_carriers) |
| Adaptation time, one ILA round, N = 1,024, K·M = 15 | under 60,000 cycles | 56,692 cycles from CAPTURE to commit-ready on the default build with no cross term enabled (polled every 32 cycles), on the design as it lands | `make test` (test_adapt.test_three_rounds) |
| Adaptation time with two cross terms enabled (n = 23) | under 120,000 cycles | 108,878 cycles from CAPTURE to commit-ready with two terms enabled, and 56,696 with none on the same build; with none after a committed bank with two, whose cross tables the replica load converts, 58,658 against the 60,000 of a round without cross terms (polled every 16 cycles) | `make test` (test_xterm_adapt.test_round_cycles, test_solve_pairing_change.round_cycles_after_cross_bank) |
| ACLR after three polynomial rounds plus table adaptation, TWT plus three-tap memory PA, 16-QAM, 2 dB backoff | 20 dB better than no predistortion, within 1.5 dB of the NumPy model | on the design as it lands: 35.2 dB without, 60.5 dB after three kept polynomial rounds (round 3 rolled back once and repeated, as the specification has firmware do), 58.3 dB after two table rounds and TRACKING (+23.1 dB), model 58.4 dB (0.1 dB), and 0.10 dB below to 0.03 dB above the model over 64 window starts | `make test-long` (test_table_adapt_long.test_table_aclr) |
| ACLR after three polynomial rounds | as above, polynomial part | on the design as it lands: 35.6 dB without, 59.4 dB after the third kept round (+23.8 dB), model 59.2 dB; round 2 rolled back once and was repeated, as the specification has firmware do | `make test` (test_adapt.test_three_rounds) |
| ACLR with two cross terms, the requirements' PA and one with a three-tap filter on each side of the TWT | within 1.5 dB of the model, gain over the design's own figure without cross terms within 1.5 dB of the model's | on the design as it lands, requirements' PA after two table rounds and TRACKING: 60.5 dB with the terms (model 60.7), 59.6 dB without (model 59.5), gain +0.9 dB (model +1.2); filter on each side: 60.4 dB (model 60.4), 59.1 dB without (model 58.9), +1.3 dB (model +1.5); after three polynomial rounds on the requirements' PA: 60.5 dB (model 60.6), +1.0 dB (model +1.3); each channel repeats a rolled-back round at most twice, and every round was kept at its first attempt | `make test-long` (test_xterm_adapt_long, test_xterm_adapt.test_xterm_three_rounds) |
| ACLR gain from two cross terms on a PA with envelope memory (a TWT whose supply line follows the envelope one sample ahead and two behind) | ACLR and gain from the terms each within 1.5 dB of the model, model gain at least 5 dB | on the design as it lands: 30.8 dB without predistortion, 44.5 dB after three rounds with no term (model 44.6), 53.4 dB after three more with PAIRING 0x00007111 (model 53.6), gain +8.8 dB (model +9.0), every round kept at its first attempt | `make test-long` (test_xterm_memory_long.test_xterm_memory_aclr) |
| Wide mode on the sample path | bit-exact with one channel run on the combined sequence, latency constant per mode | both lanes of every beat equal the model with random gap beats, one pair wide beside a narrow pair, at 97 cycles (127 narrow) on the default build, and in the builds (8,3,1,32,2) and (2,6,2,16,0) at 97 and 96 cycles | `make test` (test_wide_sample, dv/params wide_random_traffic, wide_latency_per_mode) |
| Wide mode swaps | samples before T old, from T new, lanes apart at most one cycle | swaps, rollbacks and CLEAR at even and odd T against the model, T = 2^32 − 1, reset during a swap, a COMMIT at an odd T followed by a gap longer than WAIT_TIMEOUT through APB completes OK with both lanes on the new bank | `make test` (test_wide_swap, test_wide_control.wide_commit_odd_t_long_gap) |
| Wide mode changes and channel 2k+1 | refused while busy, flush bit-exact from the first new sample | PSLVERR with nothing changed while either channel is busy; an accepted change under traffic with peaks and pulses in flight leaves both lanes equal to the model from the first sample after the flush; BAD_CHANNEL for commands and PSLVERR for writes to channel 2k+1, whose status reads zero; a reset on air passes the combined stream through | `make test` (test_wide_control, test_wide_sample.wide_reset_on_air) |
| Wide CFR | bit-exact with the model on the combined sequence | peaks at even and odd samples with W = 1 to 8 across lanes, four overlapping pulses with skips at q + 62 and starts at q + 63 in both parities, peaks on successive beats of one lane in both stages (DR-14), random traffic with gap beats | `make test` (test_wide_cfr, dv/unit/cfr test_cfr_wide) |
| Crest factor at 200 MHz, two adjacent fully loaded 100 MHz NR carriers at 737.28 Msps, 16,384 samples, thresholds firmware programs (one rule chosen on seeds 2000 to 2063), seeds 100 to 107 | PAPR at 0.1% CCDF 8.0 dB, added EVM at most 2.5% | 8.05 to 8.66 dB in, 7.84 to 7.93 dB out, 1.18 to 2.15% added EVM, no skipped peaks, equal to the model | `make test` (test_wide_cfr_firmware) |
| Wide power limit, meters and counters | against the model | trip and ramp over both lanes within 16 samples, block size b = 0 acting as b = 1, meters of both lanes, saturation and skipped counts of the transmitter | `make test` (test_wide_prot) |
| Wide captures | sample i of the window at word i | even and odd window starts read back equal to the model, tag-mismatch and gap aborts, odd len refused, orx_en low for a cycle and the SETTLE wait on every change of rate or mode (DR-16) | `make test` (test_wide_capture) |
| Adaptation time of a wide transmitter, N = 1,024 | under 60,000 cycles, under 120,000 with two cross terms | 57,092 cycles without cross terms, 109,274 with two, from CAPTURE to commit-ready | `make test` (test_wide_adapt.wide_ila_lstsq) |
| Wide ILA round against numpy.linalg.lstsq, cross terms enabled | relative error at most 1e-3 | 7.0e-8 and 1.2e-7 at condition numbers 6 and 14; the eight-command bring-up script runs on a wide transmitter | `make test` (test_wide_adapt) |
| ACLR at 200 MHz after three polynomial rounds plus table adaptation, requirements' PA, 16-QAM at six samples per symbol of 737.28 Msps, 2 dB backoff | 20 dB better than no predistortion, within 1.5 dB of the float model | 35.2 dB without, 57.2 dB after three polynomial rounds (model 57.5), 60.0 dB in TRACKING (model 60.3): +24.8 dB | `make test-long` (test_wide_aclr_long) |
| Area of the wide mode | at most 5% of the four-channel area | 113,760 um² with `WIDE_MODE` 1 against 112,228 um² with 0 (533,686 and 517,533 cells): +1,532 um², 1.4% | `make synth`, `make synth SYNTH_WIDE=0` |
| LMS, len 1,024, 4 sweeps, 32 nodes | no target | 79,494 cycles from job to done (unit bench) | `make test` (dv/unit/solve) |
| VERIFY of an unchanged bank (an LMS of step 2^-31 stages the active table again), twenty trials | at most one rollback | on the design as it lands: 0 of 20 rolled back, VERIFY EP 0.77 to 1.36 times its baseline | `make test-long` (test_verify_unchanged_long) |
| VERIFY of refits at lambda 2^-20 from one 1,024-sample capture, twenty trials | at most one rollback, taken from the unchanged-bank target | on the design as it lands: 7 of 20 rolled back, five of them 2.49 to 3.13 times worse by the model's long-run EP and two good refits (1.10 and 1.37) from low baselines: missed, see known issues | `make test-long` (test_verify_stats_long) |
| VERIFY decisions against the model's long-run EP, twenty refits | at least 19 agree | on the design as it lands: 18 of 20 agree, 7 rolled back: missed, see known issues | `make test-long` (test_verify_accuracy_long.verify_decision_accuracy_20) |
| VERIFY of a bank three or more times worse, twenty trials | at least 19 rollbacks | on the design as it lands: 20 of 20 rolled back, VERIFY 19.9 to 42.2 times its baseline, the model's long-run EP 23.7 to 41.3 times the converged bank | `make test-long` (test_verify_stats_long) |
| EP of a steady bank, twenty VERIFYs | within 25% of the least EP of each capture | on the design as it lands: 2.17e-6 to 5.08e-6, equal to the model, 0.99 to 1.16 times the least EP; a four times worse PA 4.39 times the steady EP | `make test-long` (test_ep_accuracy) |
| Ten tracking rounds on a steady PA | no FAULT | on the design as it lands: no FAULT, 3 of 10 rounds rolled back | `make test-long` (test_recovery.test_ten_rounds_no_fault) |
| Alignment of captures whose coarse fraction misses the best delay by more than 32/256, at the traced VERIFY windows | EP within 25% of the least EP of the capture | rows 6468, 4804 and 3268 align at mu 46, 45 and 46 (best 46) with EP at most 1.00 times the least, equal to the model | `make test` (test_verify_trace) |
| Singular capture | flag it and do not commit | a zero capture and a constant-envelope tone end ALIGN with ALIGN_RANGE; a tone switched on within the capture ends SOLVE with SINGULAR; COMMIT then finds nothing staged, on that channel only | `make test` (test_singular_capture) |
| Solver against numpy.linalg.lstsq, well-conditioned captures | relative error at most 1e-3 | 1.4e-7 at K·M = 15, 6.8e-7 at K·M = 28, 2.1e-7 to 3.8e-7 on the other builds | `make test` (dv/unit/solve, dv/unit/solve_km28, dv/params) |
| Binary32 FMA against softfloat f32_mulAdd | bit-exact | 50,048 operations and every FMA issued in a solve or LMS job, bit-exact | `make test` (dv/unit/fma, dv/unit/solve) |
| Every build parameter value at the top level | 1, 2, 4, 8 channels, order 3 to 7, depth 1 to 4, 16, 32, 64 nodes, 0 to 4 cross terms | builds (1,7,3,64,2), (2,6,2,16,0), (8,3,1,32,2), (1,4,4,16,1), (1,7,4,64,4) and the default (4,5,3,32,2): sample path bit-exact, swaps, reset during a swap, the last node at full scale, latency asserted, an ILA round against lstsq at every build; eight channels adapting at once each lie 3.6e-5 to 1.3e-3 from the float fit on their own captured rows (0.01 allowed) and at least 0.0168 from every other channel's | `make test` (dv/params) |
| Resets of one and two cycles, assertions on | every check holds, the block returns to its reset state | one- and two-cycle resets at every cycle of an ALIGN's last gain pass (unit bench) and at nine points of an ALIGN's last 1,500 cycles (top level), and a reset of the first edge alone: no assertion fires, every register at reset, the next capture and ALIGN equal the model | `make test` (test_short_reset, dv/unit/obs test_obs_reset) |
| Ready outputs at reset | no transfer accepted while in reset | a stream sample or APB access in the first cycle of reset is not taken, one in the first cycle after reset is, at every port | `make test` (test_reset_ports) |
| Synthesis, four channels, slow corner, 2,713 ps | met, estimate with 5% of the period to spare | with the wide mode and the port model (driving cell and loads): 533,686 cells, 113,760 um² (macros at their library area); the estimate meets the synthesis target, which carries 200 ps more uncertainty than the constraints, with 69 ps to spare, so 269 ps (9.9%) at the clock. Without it (`SYNTH_WIDE=0`) 6 ps, so 206 ps at the clock | `make synth` |
| Timing, four channels, through the clock tree, WC and BC | no negative slack | default build as it lands, one invocation from an empty folder: WC setup +351.9 ps, hold +16.4 ps, BC setup +661.9 ps, hold +15.0 ps after the tree and its repair, WC tree latency 480.7 to 539.9 ps (skew 59.2 ps). Before the tree, with an ideal clock, WC setup was -170.7 ps after repair and -128.0 ps after detailed placement on an alignment path (`u_align.weight_q` into the Farrow products), which the repair after the tree closed | `make pnr-place PLACE_STAGE=cts` |
| Layout, one channel, WC and BC | every net routed, no DRC violation, no negative slack, minimum and maximum delays on all ports | design as it lands, with the port model: die 399.2 x 399.2 um, 42.0% utilization, 328,003 cells, 53 macros, no router DRC violation after one router call, every one of 356,738 signal nets routed, a minimum and a maximum delay on each of 126 inputs (clk left out) and 75 outputs, GDS and routed netlist written; after the tree WC setup +311.1 ps, hold +23.4 ps, BC setup +686.3 ps, hold +15.0 ps; routed WC setup +370.5 ps, hold +32.0 ps, BC setup +785.7 ps, hold +8.6 ps | `make pnr` (run as `pnr-synth`, `pnr-stage PNR_TARGET=finish`, `layout-check`) |
| Equivalence, routed one-channel netlist against the RTL | proved | the routed netlist equals the synthesized one, proved register by register in 7 s, and a copy with one gate changed is refused in 6 s; the RTL against the synthesized netlist gave no answer (exit 2) at its budget of 60 minutes on two threads, nor on its copy with one gate changed, nor with the synthesis that keeps every read register (55 minutes on four threads), so not proved: missed, see known issues | `make equivalence` (within `make pnr`), `make equivalence EQ_PLANT=1` |
| Routed netlist from X | control outputs known after reset, one top-level test passes | on the routed one-channel netlist of the design as it lands, test_gate_reset (every control output known after reset) and test_sample_path.random_traffic_identity pass | `make gate-sim` |
| Line and branch coverage by unit, unit and top-level benches | 90% of lines and of branches per unit, every exclusion with a reason | every unit at or above 90% after 25 waivers, each with its reason: design 95.8% of lines and 95.3% of branches (93.9% and 92.7% raw), lowest solve at 90.6% of branches; 223 of 223 functional bins; 66 min 20 s with 4 jobs on a loaded machine (27 min 38 s on 8 idle cores before the ALIGN gain change) | `make coverage` |
| Functional coverage | every cover point of the test plan | 223 of 223 bins and all 152 command cells that the specification allows, every excluded cell with its rule | `make coverage` |
| Tests | every unit and top-level test passes, failures only as listed | `.ci/run` on 8 cores in a fresh clone with an empty HOME: 400 passed and 4 failed, every one of them listed | `make test` |
| CI time | lint, test, elaboration, formal and the CI units' mutants within half an hour on 8 cores | missed on the last run: 30 min 34 s on 8 cores in a fresh clone with an empty HOME, rc 0: lint 1 min 11 s, `make test` 21 min 49 s (400 passed, the 4 listed failures), elaboration 1 s, formal 5 min 5 s (27 tasks, all passed), mutants 1 min 56 s (57 killed, 12 proved, 2 waived), the rest installing; the run before on the same tests took 16 min 52 s (`make test` 10 min 49 s), and the cause of the slower run was not traced | `.ci/run` |
| Mutants, one-line test bugs | each killed, or proved equivalent, at most two waived | 71 rows, 8 of them drawn from the wide-mode lines and 14 from the cross-term lines: 57 killed (M66 by the long linearization test, recorded by `make mutants-long`), 12 proved equivalent by eqy or the equivalence checker with a control mutant refused (every proof run again on the design with the wide mode, M71 and M72 new), 2 waived; every proof and the M66 kill recorded with a digest of what its run read | `make mutants`, `make mutants-long`, `make mutant-proofs` |
| Formal | bank-swap atomicity, exclusive observation grant | bank_swap proved by k-induction (depth 8) on the register-file tables for the polynomial stage at depth 1 and 3, with two cross terms at depth 2 (output sample, tables and pairing together), and for the gain table; bank_swap_wide proved by k-induction (depth 4) for a wide transmitter, two lanes of the polynomial stage joined by their link at depth 2 with two cross terms and at depth 3 without, fed by the wide tag rule (samples before T read the old bank and from T the new one, lanes apart at most one cycle, equal tables, flags and pairings, a write never into a bank read again), with a cover that reaches a write in the odd-T cycle; obs_grant proved (PDR) and BMC to depth 40; sequencer proved without a depth bound (k-induction) at 1, 2, 4 and 8 channels: queue order, one record per command in push order, queue and FIFO bounds, lease exclusivity and ending, commit and rollback bank state, with covers, and the PAIRING lock and the SOLVE's copy of it at one, two and four channels; progress proved without a depth bound (k-induction) at one, two, four and eight channels, at more than one for firmware that pushes buffer commands for one channel at a time: no slot holds a command for more than 53, 60, 66 and 78 cycles, and every record reaches the head of the completion FIFO within a bound of its push, with engines, sample path and reader that answer within bounds | `make formal` |

### Firmware guidance on VERIFY

Measured with `make test-long` (test_verify_accuracy_long) on the design as it lands. Switching to a
tracking lambda of 2^-16, or to the longest capture, after a bring-up at 2^-20 no longer costs a run of
rollbacks: the kept refits lie at 0.41 to 1.59 times the bank they replace by the model's long-run EP.
On the design before the register-file storage the first refits after such a switch were 2.1 to 4.2
times worse than the bring-up bank and were rolled back until one was kept.

| Refits | Rolled back | Agree with the long-run EP |
|---|---|---|
| lambda 2^-16 after a bring-up at 2^-20, 1,024 samples, twenty | 1 | 19 of 20 |
| lambda 2^-16 from bring-up, 1,024 samples, twenty | 1 | 19 of 20 |
| lambda 2^-20, 3,956 samples (the longest capture), ten | 0 | 10 of 10 |

### Area by unit

From `make synth-units` (the units kept as modules of their own). The per-channel units come from the
one-channel build (`SYNTH_CHANNELS=1`), because synthesis builds repeated modules flat. Macros count at
their library area, without the 2 um placement halo. The figures predate the ALIGN gain change, which
adds about 200 flip-flops to the alignment. The last column is release 1.0's figure from the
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

- The cross terms are in release 1.1 with the RTL equivalence below still missed. Their linearization is measured: on a PA whose supply line
  gives it envelope memory around each sample (test plan, cross terms in adaptation) the block gains
  +8.8 dB of ACLR from two cross terms against the float model's +9.0 dB
  (`test_xterm_memory_long.test_xterm_memory_aclr`), and a copy whose cross products never reach the
  output (M66) is killed by that test, because VERIFY rolls every cross round back.
- On the requirements' PA and on the PA with a filter on each side of the TWT the cross terms gain only
  0.9 to 1.3 dB (1.2 to 1.5 dB in the model), inside the 1.5 dB tolerance of the comparison, so those
  two comparisons cannot tell a fitted cross term from an empty one and also read back the active
  pairing and cross coefficients. The supply-line comparison is the one whose pass depends on the
  terms. Its float model and those of the other cross-term comparisons, of `test_adapt` and of
  `test_table_adapt_long` delay the reference by the fraction of each capture, as ALIGN does.
- On band-limited 16-QAM with d = 0 and l = ±1 (condition number about 1e10, far outside the
  well-conditioned captures of the requirement) the order shifts of the cross columns cost ten times in
  coefficient accuracy against unshifted columns, with the fitted output still within 1.7e-5 of lstsq.
  A per-column scale taken from the data is not built.
- The wide mode is built and tested at the top level, but release 1.2 is not closed. A pair needs two
  channels, so the one-channel build of `make pnr` holds none of the wide-mode logic, and its layout
  differs from release 1.1 only in the capture unit's macro mapping and the new output. The wide logic
  has been through placement and the clock tree in the four-channel run (`make pnr-place
  PLACE_STAGE=cts`), not routed. One route of the two-channel build (`make pnr-synth`, `pnr-stage`
  and `layout-check` with `PNR_CHANNELS=2`: 370,115 cells after synthesis, die 462.0 um) ended with 43 router DRC
  violations near the bottom edge and the macros, and was not tried again. The RTL step of the
  equivalence proof gives no answer, and `make coverage` was not run on the design with the wide
  mode, whose cover points are not yet in the functional coverage model.
- A build with `WIDE_MODE` = 0 is shown equal to release 1.1 by the regression (the bench
  `dv/params/c4_k5_m3_n32_w0` and every narrow test on the default build), not by a proof. Equivalence
  runs of the WIDE_MODE = 0 register file and ingress against release 1.1 passed; those of one CFR
  lane gave no answer, and that of the sequencer was not run to its end.
- A gain-table write that lands in the one cycle in which the odd lane has swapped at an odd T and the
  even lane has not would go to different banks in the two lanes, because the gain table has no link
  between its lanes (the polynomial stage has one and writes the bank the odd lane left). The
  sequencer never issues such a write, because SOLVE and LMS of a channel wait behind its COMMIT,
  which completes only once both lanes have swapped; a testbench stand-in could. A bounded check of two gain-table lanes, run once beside the
  wide bank-swap proof and not part of `make formal`, found it.
- A rollback always acts on an even sample, so rollbacks of a wide pair were tested through the
  stand-in arms at even and odd T and through the command path at even samples only.
- The register stand-in (`+hdp_cfg_force`) forces `cfg.chan` of every channel, which the registers'
  checker of the odd-lane settings refuses in wide mode, so wide tests do not run on that route.
- The routed one-channel layout meets hold at BC by 8.6 ps, on the write data of the solver's working
  store (`u_solve.ws_write_data[5]` into `u_solve.u_ws_b`), less than the 15 ps that repair keeps on
  the estimate before routing. The cause of the loss was not traced. The clean route keeps the port
  pins off the die edge beside the macros (`syn/port_pins.tcl`), and this netlist was not routed
  without that script.
- The port model takes the smallest clock-to-output of the source flop at the fast corner and its
  largest hold time at the slow corner with slews up to 80 ps. The one-channel tree reaches 117 ps of
  clock slew at a register at WC, where that flop would need about 50 ps of hold against the 40 ps of
  the output budget.
- Equivalence of the routed netlist to the RTL is proved only from the synthesized netlist on, so
  `make pnr` fails at its last step (`make equivalence-rtl`) and release 1.2 is not closed.
  `make equivalence-layout` proves the routed one-channel netlist equal to the synthesized one,
  register by register, and refuses a copy of the routed netlist with one gate changed
  (`EQ_PLANT=1`). The RTL against the synthesized netlist gives no answer: on the design as it lands
  the equivalence checker ended with exit 2 at its 60-minute budget, with 5,852 registers of the
  reference left without a partner and no relation between the registers found. Its control run, on a
  copy with one gate changed, gave no answer either, so this step has not yet been seen to refuse a
  difference. Two further treatments of the one-channel netlist were tried and not landed, because
  neither decided:
  - Synthesis that keeps every register under its source name (constant and equal ones too, only
    unread ones dropped), with the synthesis hints for the checker, left 1,963 registers without a
    partner. The job with free registers gave no answer at 55 minutes on four threads, nor with
    `unset_registers: chosen_after_reset` at 45 minutes on six threads, and the job
    that pairs registers one to one stopped because a read register of the reference has no partner.
    That netlist is 6% larger. At the shipped 40% core utilization its route left 12 router DRC
    violations at the macros' pin columns (die 411.5 um). At 37% it routed clean (die 427.8 um,
    WC setup +350.6 ps and hold +34.6 ps, BC setup +747.9 ps and hold +2.2 ps).
  - The same synthesis with the registers that merely keep their names (equal and constant ones
    merged) left 34,707 compare points undecided at 25 minutes on two threads.

  Most of the 1,963 are register bits on which, by the proof of synthesis, no output depends: the low bits of the basis
  products (`u_corr.u_basis.product_q`, the cross and psi products), the sums of the CFR pulse
  generators' complex products, and `u_solve.u_lms.age`. Registering only the bits that are used
  would let more registers pair by name; that RTL change was not made.

  A proof unit by unit, with the units kept apart in synthesis and laid out so, was not tried.
- The crest-factor requirement, on fully loaded NR carriers with thresholds set from each input's rms
  (`cfr_papr_nr_full_load`, listed as failing), is met on 15 of 16 seeds: seed 14 on channel 2 gives
  7.74 dB at 2.53% added EVM, equal to the model. With the thresholds firmware would program for 8.0 dB
  (`test_sample_cfr_firmware`) all sixteen other seeds meet both limits. The slot-start stimulus
  (`cfr_papr_target`, listed as failing) is a stress case beyond the requirement: its input PAPR of 10.1
  to 10.5 dB lies well above the 8.4 dB of a complex Gaussian signal, and no CFR reaches 8.0 dB within
  2.5% EVM on it, because clipping all but the 16 largest samples to one level already adds 2.5 to 3.8%.
- Before convergence VERIFY can roll back a refit that is better than the bank it replaced, because
  the EP of a bank one round old spreads up to 6.4 times between 1,024-sample captures. The interface
  specification has firmware repeat such a round, at most twice. `test_adapt.test_three_rounds` does
  so and passes: its first attempt at round 2 rolls back and the repeat is kept (test plan, rollback in
  the three-round test). `test_table_adapt_long.test_table_aclr` follows it too (its first attempt at
  round 3 rolls back and the repeat is kept), and so do the cross-term comparisons, for each channel.
- VERIFY of refits at lambda 2^-20 from one 1,024-sample capture rolls back 7 of 20 on the design as
  it lands (`test_verify_stats_long`, listed as failing). Five of them are 2.49 to 3.13 times worse
  by the model's long-run EP. Refits 8 and 9 (1.10 and 1.37) are good refits rolled back, so VERIFY agrees with the long-run EP in 18 of 20
  refits and misses the target of 19 (`verify_decision_accuracy_20`, listed as failing). A trace of
  both captures of every refit found the block's alignment and EP equal to the model's in all 40. Refit
  8 was judged against a low baseline (the kept bank reads 2.59 times higher on its VERIFY rows than on
  its SOLVE rows), and refit 9 is 2.53 times the kept bank on its VERIFY rows against 1.37 over the
  whole record (test plan, VERIFY statistics). On the design before the ALIGN gain change the run rolled
  back 5 of 20 and agreed in 19.
  The CI-sized `test_verify_stats.verify_keeps_good_bank` (listed as failing) rolls back 2 of 3, and
  both decisions agree with the long-run EP, which puts those refits at 2.92 and 3.03 times the bank
  they replaced.
- `verify_decision_accuracy_20` repeats the simulation of `verify_keeps_good_bank_20` with the same
  seed and makes the same twenty decisions, so `make test-long` spends a second run on a duplicate.
- ACLR over the 8,192 samples of the 16-QAM record varies by 3 to 4 dB with the start of the window,
  for the block and the float model alike, because one peak (|x| 0.406) lies above the envelope of
  every capture, so the polynomial extrapolates there. The test asserts one window only. On the design
  as it lands `test_table_aclr` gives 57.6 to 61.5 dB over 64 window starts, 0.10 dB below to 0.03 dB
  above its aligned model on every one of them. The 1.4 dB by which it used to exceed the model came
  from a window one sample short and a model fitted at zero delay (test plan, window starts).
- `make coverage` took 27 min 38 s on 8 idle cores before the ALIGN gain change (9 min 50 s of it
  building the 19 instrumented benches), so with lint, formal and the mutants CI would run past its
  half hour. CI therefore keeps `make test`, and `make coverage` runs on its own. On the design as it
  lands it ran with 4 jobs on a loaded machine (66 min 20 s) and hit 223 of 223 bins, but failed on
  two waivers whose points the gain change had moved down the file. With the waivers moved, the
  report step run again on the same data passes; the whole target was not run again.
- Line and branch coverage can count points reached only by the random start values of datapath
  registers without reset. The 18-bit clamps were traced (test plan, saturation and clamps): the Farrow
  and basis clamps cannot be reached from 16-bit words and are waived, while the clamp of the aligned
  observation is reached and `test_cover_clamps` tests it. Other free-running points were not traced.
  Seven clamps end in `return` inside a function, which Verilator does not count as a branch, so they
  carry waivers quoting the counts from a traced copy.
- `test_adapt.test_rollback_rules` now gives the same records, cycles and EPs under the simulator,
  Verilator and the Verilator coverage build at seed 1, and passes in all three. The earlier ROLLED_BACK
  under the coverage build was not reproduced on this design, and its cause is not known.
- An LMS at the top level leaves the table range only when the aligned observation of one node is
  about twice the reference and inverted, which the gain normalisation allows only for a node that
  holds little of the capture's energy, so that node adapts slowly. The tests reach it with full-scale
  corners whose observation the testbench inverts, and need 12,288 sample updates (about 234,000
  cycles) in one LMS in POLY, or two kept rounds of 4,096 in TABLE and TRACKING. The LMS in POLY
  leaves the last node at 4.32, 8% past the range limit (`test_cover_outcomes.poly_lms_singular`).
  The margin depends on where the capture falls: with the earlier corner scale the node went from 4.06
  to 3.955 when ALIGN took twelve cycles longer.
- A recorded mutant proof or long-run kill carries a digest of what its run read (`dv/mutants.rst`):
  a long-run kill that of its test module, the project modules it imports, transitively, and the
  row's RTL file, and a proof that of every file its job reads. A change of another RTL file, of the
  testbench top or of the libraries that the layout configuration names is not caught.
- Sequencer progress is proved for all time (`make formal`, seq_progress_prove, seq_progress_prove2,
  seq_progress_prove4 and seq_progress_prove8) at one, two, four and eight channels, with the engines,
  the sample path and the completion reads assumed to answer within 2, 6, 4, 4 and 2 cycles: no slot
  holds a command for more than S cycles (53, 60, 66 and 78), and every record reaches the head of the
  completion FIFO within (a + 1)(S + 1) + b + 15(POP_MAX + 1) + 2 cycles of its push (1,186 at four
  channels with 16 commands of its slot ahead), a being the commands of its slot ahead of it and b the
  older queued commands of other slots. At more than one channel the proofs assume that firmware
  pushes a buffer command only while no other channel has one queued or running. Without that rule no
  bound holds: the lease owner keeps the capture buffer while it has a buffer command queued or
  running, as the interface specification has it, so a channel waiting for the buffer can wait without
  end while firmware keeps feeding the owner (seq_progress_starve2 shows a wait of 30 cycles).
  `test_progress.test_every_record_within_bound` asserts in simulation, at one channel with the
  bench's slower engines, that every record arrives within (a + 1)(480 + 16) + 128 cycles of its push
  (worst seen 1,011 cycles).
- EP_PEAK must be set to the 0.1% CCDF amplitude of the channel's signal. Its reset value suits the
  signal of the tests (rms 0.2 of full scale). EP leaves out the samples around the largest peaks, so a
  bank that only worsens the largest peaks is judged on the rest of the signal. The ALIGN gain leaves
  out the same samples, so ALIGN ends with ALIGN_RANGE on a capture whose every sample lies within two
  samples of an x_al above EP_PEAK, such as a tone louder than EP_PEAK (`test_singular_capture` and
  `test_cover_outcomes` program EP_PEAK to their tone and spike signals for that reason). EP_PEAK is one
  register for every channel, so firmware that runs channels with different signals must rewrite it
  between their commands, while no ALIGN, SOLVE, LMS or VERIFY pass is running.
- The VERIFY defaults were set from 1,024-sample captures. With 512-sample captures
  (`test_recovery.test_ten_rounds_no_fault`) three of ten steady rounds were rolled back on the design
  as it lands, without FAULT.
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
- The testbench's APB master (`dv/top/tb_apb.py`) sleeps while no transfer is queued. With the loop's
  block packing and the PA models run over all channels at once, it cut the CPU time of the 98
  fast-build tests from 66.6 to 38.0 minutes (3 jobs on a loaded machine, same results). To keep the start edge of every transfer
  where the library's master puts it, it reads the list of waiters of cocotb 2.1's edge trigger, which
  is internal to cocotb. Under a cocotb without that list it wakes at every edge, with the same results
  and the earlier cost.
- `make test` runs most of its top-level tests in the fast build of their bench, without the bound
  checkers of `rtl/checkers/`, because the simulator takes the whole build down to a several times
  slower form for one force or one concurrent assertion. The checkers of every unit still run at the top
  level in the checked build (the stand-in tests and the short closed-loop tests of
  `dv/checked_tests.txt`), in every unit bench and in `make coverage`, but not on the long closed-loop
  tests of `make test` or on any `make test-long` run.
- CI was measured on 8 cores only. The runner estimates 33.2 minutes for `make test` alone on 2
  cores, so with lint, formal and the mutants a 2-core machine would take about 50 minutes, past the
  half hour that CI aims at. The every-cycle sweep of short resets over an ALIGN's gain pass
  (`dv/unit/obs` test_obs_reset) adds about 5 minutes of CPU. Most of the CPU of `make test` is in the checked builds and the unit
  benches.
