# M72: obs_extend takes a 28-bit argument, so the wider slice of the mutant is cut back to the same low
# 28 bits of s_axis_obs_tdata in every build. The proof takes the capture unit alone in a two-channel
# build with wide mode, where the port is 56 bits wide. The macros are black boxes.

[gold]
!python3 formal/mutants/apply.py M72 gold build/formal/mutants/M72/gold
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top cap_wide_top rtl/hdp_pkg.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_tap_if.sv rtl/hdp_capmem_if.sv rtl/hdp_win_if.sv rtl/hdp_ram_sp.sv rtl/hdp_cap_ctrl.sv build/formal/mutants/M72/gold/hdp_cap.sv rtl/macros/fakeram7_2048x39.sv formal/mutants/cap_wide_top.sv
blackbox =* =cap_wide_top =hdp_cap$* =hdp_cap_ctrl$* %u %u %d
prep -flatten -top cap_wide_top
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M72 gate build/formal/mutants/M72/gate
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top cap_wide_top rtl/hdp_pkg.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_tap_if.sv rtl/hdp_capmem_if.sv rtl/hdp_win_if.sv rtl/hdp_ram_sp.sv rtl/hdp_cap_ctrl.sv build/formal/mutants/M72/gate/hdp_cap.sv rtl/macros/fakeram7_2048x39.sv formal/mutants/cap_wide_top.sv
blackbox =* =cap_wide_top =hdp_cap$* =hdp_cap_ctrl$* %u %u %d
prep -flatten -top cap_wide_top
opt_clean -purge

# The configuration bits inside the unit are the same wires as at the top
[match *]
gold-nomatch u_*.cfg.*
gate-nomatch u_*.cfg.*

[strategy pdr]
use sby
engine abc pdr
