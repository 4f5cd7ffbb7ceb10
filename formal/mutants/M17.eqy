# M17: the absolute value of sum_c_re differs only at zero, where the negation is zero as well. The
# submodules of hdp_align are the same on both sides and are kept as black boxes.

[gold]
!python3 formal/mutants/apply.py M17 gold build/formal/mutants/M17/gold
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top hdp_align rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_capmem_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv rtl/hdp_align_stream.sv build/formal/mutants/M17/gold/hdp_align.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv
blackbox =* =hdp_align %d
prep -top hdp_align

[gate]
!python3 formal/mutants/apply.py M17 gate build/formal/mutants/M17/gate
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top hdp_align rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_capmem_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv rtl/hdp_align_stream.sv build/formal/mutants/M17/gate/hdp_align.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv
blackbox =* =hdp_align %d
prep -top hdp_align

[strategy pdr]
use sby
engine abc pdr
