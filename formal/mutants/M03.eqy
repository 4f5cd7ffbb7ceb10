# M03: buf_seq reaches only seq_q and aligned_q inside hdp_align, and neither is read, so the count has
# no effect outside the capture unit. The submodules that never see it are black boxes. Wires without a
# reader are purged, so that the unread count and its registers drop out of the matching.

[gold]
!python3 formal/mutants/apply.py M03 gold build/formal/mutants/M03/gold
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top cap_align_top rtl/hdp_pkg.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_tap_if.sv rtl/hdp_capmem_if.sv rtl/hdp_win_if.sv rtl/hdp_ram_sp.sv build/formal/mutants/M03/gold/hdp_cap_ctrl.sv rtl/hdp_cap.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv rtl/hdp_align_stream.sv rtl/hdp_align.sv rtl/macros/fakeram7_128x64.sv rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_256x32.sv rtl/macros/fakeram_256x64.sv rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/cap_align_top.sv
blackbox =* =cap_align_top =hdp_cap$* =hdp_cap_ctrl$* =hdp_align$* %u %u %u %d
prep -flatten -top cap_align_top
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M03 gate build/formal/mutants/M03/gate
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top cap_align_top rtl/hdp_pkg.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_tap_if.sv rtl/hdp_capmem_if.sv rtl/hdp_win_if.sv rtl/hdp_ram_sp.sv build/formal/mutants/M03/gate/hdp_cap_ctrl.sv rtl/hdp_cap.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_ram_1r1w.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv rtl/hdp_align_stream.sv rtl/hdp_align.sv rtl/macros/fakeram7_128x64.sv rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_256x32.sv rtl/macros/fakeram_256x64.sv rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/cap_align_top.sv
blackbox =* =cap_align_top =hdp_cap$* =hdp_cap_ctrl$* =hdp_align$* %u %u %u %d
prep -flatten -top cap_align_top
opt_clean -purge

# The configuration bits inside each unit are the same wires as at the top, so they are left out of the
# matching rather than proved one by one
[match *]
gold-nomatch u_*.cfg.*
gate-nomatch u_*.cfg.*

[strategy pdr]
use sby
engine abc pdr
