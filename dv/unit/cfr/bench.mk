TOPLEVEL := hdp_cfr_tb
SOURCES := rtl/hdp_cfr.f
