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

`.ci/run` runs `make lint test elab` and the mutants of the units whose tests pass. The tool-specific
commands and versions are in `tools/README.rst`.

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
| Synthesized netlist from X | control outputs known after reset, one top-level test passes | both gate-level tests pass | `make gate-sim` |
| Formal | bank-swap atomicity, exclusive observation grant | bank_swap proved (k-induction, depth 24); obs_grant proved (PDR) and BMC to depth 40; sequencer: queue order and completion FIFO proved (induction, depth 1), whole sequencer BMC to depth 12 | `make formal` |

## Known issues

