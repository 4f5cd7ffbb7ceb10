TOPLEVEL := hdp_solve_tb
SOURCES := rtl/hdp_solve.f
DUT := hdp_solve
TIMEOUT ?= 2400
