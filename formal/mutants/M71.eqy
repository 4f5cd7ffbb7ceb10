# M71: the split flag of the one-bank replica reaches only the rd_split input of hdp_mpoly_cross, which
# only the bound checker reads. The proof takes the replica with two cross terms. The tables,
# multipliers and envelope are black boxes, and the cross unit is kept, so that the flag would show
# at a black-box input if anything but the checker read it.

[gold]
!python3 formal/mutants/apply.py M71 gold build/formal/mutants/M71/gold
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top replica_cross_top rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv build/formal/mutants/M71/gold/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/replica_cross_top.sv
blackbox =* =replica_cross_top =hdp_replica$* =hdp_mpoly_core$* =hdp_mpoly_cross$* %u %u %u %d
prep -flatten -top replica_cross_top
memory_map
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M71 gate build/formal/mutants/M71/gate
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top replica_cross_top rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv build/formal/mutants/M71/gate/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/replica_cross_top.sv
blackbox =* =replica_cross_top =hdp_replica$* =hdp_mpoly_core$* =hdp_mpoly_cross$* %u %u %u %d
prep -flatten -top replica_cross_top
memory_map
opt_clean -purge

[strategy pdr]
use sby
engine abc pdr
