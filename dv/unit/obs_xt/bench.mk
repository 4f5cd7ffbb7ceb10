TOPLEVEL := hdp_obs_tb
SOURCES := dv/unit/obs/hdp_obs.f
BENCH_SOURCES := $(wildcard dv/unit/obs/*.sv)
PARAMETERS := CROSS_TERMS=2
DUT := hdp_obs_tb
TIMEOUT ?= 1800
