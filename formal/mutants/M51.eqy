# M51: with pair_last_q reset to one, the stream raises sums_valid in the fifth cycle after reset.
# hdp_align reads the gain sums only in AL_GAIN_WAIT, which takes several states to reach from
# AL_IDLE, so the pulse is never taken. The flags, sums_valid and state_q are left out of the matching,
# so that the partitions that read them start from the reset of the state machine. The submodules of
# hdp_align other than the stream are black boxes.

[gold]
!python3 formal/mutants/apply.py M51 gold build/formal/mutants/M51/gold
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top hdp_align rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_capmem_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv build/formal/mutants/M51/gold/hdp_align_stream.sv rtl/hdp_align.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv
blackbox =* =hdp_align =hdp_align_stream$* %u %d
prep -flatten -top hdp_align
memory_map
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M51 gate build/formal/mutants/M51/gate
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top hdp_align rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_capmem_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv build/formal/mutants/M51/gate/hdp_align_stream.sv rtl/hdp_align.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv
blackbox =* =hdp_align =hdp_align_stream$* %u %d
prep -flatten -top hdp_align
memory_map
opt_clean -purge

[match *]
gold-nomatch *pair_last_q
gold-nomatch *late_last_q
gold-nomatch *u_stream.sums_valid
gold-nomatch gain_sums_valid
gold-nomatch state_q
gate-nomatch *pair_last_q
gate-nomatch *late_last_q
gate-nomatch *u_stream.sums_valid
gate-nomatch gain_sums_valid
gate-nomatch state_q

# Every partition goes to ABC (pdr), for the reason given in M42.eqy
[strategy pdr]
use sby
engine abc pdr
