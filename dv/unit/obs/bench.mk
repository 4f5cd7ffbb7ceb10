TOPLEVEL := hdp_obs_tb
SOURCES := dv/unit/obs/hdp_obs.f
DUT := hdp_obs_tb
TIMEOUT ?= 1800
