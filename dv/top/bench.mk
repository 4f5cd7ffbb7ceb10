TOPLEVEL := hdp_tb_sample
SOURCES := rtl/hdp_top.f
BENCH_SOURCES := dv/tb/hdp_tb_sample.sv
DUT := hdp_top
# A SOLVE with cross terms takes about twice the cycles of one without
TIMEOUT ?= 3600
FAST_DEFINES := HDP_TB_NO_STANDIN
