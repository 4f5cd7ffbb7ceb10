TOPLEVEL := hdp_solve_tb
SOURCES := rtl/hdp_solve.f
BENCH_SOURCES := $(wildcard dv/unit/solve/*.sv)
PARAMETERS := LUT_NODES=16
DUT := hdp_solve
TIMEOUT ?= 1200
