TOPLEVEL := hdp_cap_tb
SOURCES := rtl/hdp_cap.f
DUT := hdp_cap_tb
