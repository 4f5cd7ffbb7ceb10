TOPLEVEL := hdp_obs_tb
SOURCES := dv/unit/obs/hdp_obs.f
BENCH_SOURCES := $(wildcard dv/unit/obs/*.sv)
PARAMETERS := LUT_NODES=16
DUT := hdp_obs_tb
TIMEOUT ?= 1800
