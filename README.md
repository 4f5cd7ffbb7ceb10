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

| Target | Requirement | Measured | Make target |
|---|---|---|---|

## Known issues

