TOPLEVEL := hdp_obs_tb
SOURCES := dv/unit/obs/hdp_obs.f
BENCH_SOURCES := $(wildcard dv/unit/obs/*.sv)
PARAMETERS := POLY_ORDER=7 MEMORY_DEPTH=4 LUT_NODES=64
DUT := hdp_obs_tb
TIMEOUT ?= 1800
