TOPLEVEL := hdp_fma_tb
SOURCES := rtl/hdp_solve.f
