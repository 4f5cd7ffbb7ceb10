TOPLEVEL := hdp_solve_tb
SOURCES := rtl/hdp_solve.f
BENCH_SOURCES := $(wildcard dv/unit/solve/*.sv)
PARAMETERS := POLY_ORDER=7 MEMORY_DEPTH=4 LUT_NODES=64
DUT := hdp_solve
TIMEOUT ?= 2400
