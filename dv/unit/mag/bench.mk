TOPLEVEL := hdp_mag_tb
SOURCES := rtl/hdp_mag.f
