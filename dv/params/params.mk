TOPLEVEL := hdp_tb_sample
SOURCES := rtl/hdp_top.f
BENCH_SOURCES := dv/tb/hdp_tb_sample.sv
DUT := hdp_top
TIMEOUT := 1800
export HDP_PARAMETERS := $(PARAMETERS)
