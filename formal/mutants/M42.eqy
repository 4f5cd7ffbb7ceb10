# M42: both users of hdp_mpoly_core, the actuator and the replica, pass on only writes to a tap below
# MEMORY_DEPTH, and write_q and write_tap_q are registered from the same write in the same cycle. A
# write that reaches the written-node flags is therefore always in range, and < and <= agree. The proof
# covers memory depths 1 to 3. The tables, multipliers, envelope and saturation are black boxes.
# The sample and sideband delay lines are mapped to flops, because eqy cannot match the read ports of
# the memories that prep infers from them.

[gold]
!python3 formal/mutants/apply.py M42 gold build/formal/mutants/M42/gold
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top mpoly_depths_top rtl/hdp_pkg.sv rtl/hdp_cfg_if.sv rtl/hdp_mpoly_link_if.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_bank_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv build/formal/mutants/M42/gold/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_mpoly.sv rtl/hdp_replica.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/mpoly_depths_top.sv
blackbox =* =mpoly_depths_top =hdp_mpoly$* =hdp_mpoly_core$* =hdp_replica$* %u %u %u %d
prep -flatten -top mpoly_depths_top
memory_map
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M42 gate build/formal/mutants/M42/gate
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top mpoly_depths_top rtl/hdp_pkg.sv rtl/hdp_cfg_if.sv rtl/hdp_mpoly_link_if.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_bank_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv build/formal/mutants/M42/gate/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_mpoly.sv rtl/hdp_replica.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/mpoly_depths_top.sv
blackbox =* =mpoly_depths_top =hdp_mpoly$* =hdp_mpoly_core$* =hdp_replica$* %u %u %u %d
prep -flatten -top mpoly_depths_top
memory_map
opt_clean -purge

# The write enables, the write registers and the range flags are left out of the matching, so that the
# partition of the written-node flags reaches back to the tap decode of the actuator and of the replica.
# A matched tap_in_range or write_entry would cut that path and let the partition pick a write enable
# for a tap out of range, which fails the proof with a state that no write can reach.
# The sample delay lines are left out as well, which merges their many small partitions into few.
[match *]
gold-nomatch *.write
gold-nomatch *tap_in_range
gold-nomatch *write_entry
gold-nomatch *u_core.wr_en
gold-nomatch *u_core.wr_tap
gold-nomatch *write_q
gold-nomatch *write_tap_q
gold-nomatch *write_in_range
gold-nomatch *data_q*
gold-nomatch *data_line*
gold-nomatch *side_q*
gate-nomatch *.write
gate-nomatch *tap_in_range
gate-nomatch *write_entry
gate-nomatch *u_core.wr_en
gate-nomatch *u_core.wr_tap
gate-nomatch *write_q
gate-nomatch *write_tap_q
gate-nomatch *write_in_range
gate-nomatch *data_q*
gate-nomatch *data_line*
gate-nomatch *side_q*

# Every partition goes to ABC (pdr). The sat strategy is not used, because its induction from an
# undefined initial state passed a partition with the tap register that was not equivalent (tap < 2
# against tap < 3).
[strategy pdr]
use sby
engine abc pdr
