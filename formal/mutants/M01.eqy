# M01: hdp_seq takes ep_close from the solver job only, so the constant that hdp_align drives on its
# ALIGN job interface has no reader. The submodules of both units never see it and are black boxes.
# Wires without a reader are purged, because eqy would otherwise compare the unread net itself.

[gold]
!python3 formal/mutants/apply.py M01 gold build/formal/mutants/M01/gold
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top align_seq_top rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_capmem_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv rtl/hdp_align_stream.sv build/formal/mutants/M01/gold/hdp_align.sv rtl/hdp_cmd_if.sv rtl/hdp_bank_if.sv rtl/hdp_ram_1r1w.sv rtl/hdp_fifo.sv rtl/hdp_seq_rr.sv rtl/hdp_seq_queue.sv rtl/hdp_seq_engine.sv rtl/hdp_seq_lease.sv rtl/hdp_seq_compl.sv rtl/hdp_seq_check.sv rtl/hdp_seq_slot.sv rtl/hdp_seq.sv rtl/macros/fakeram7_128x64.sv rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_256x32.sv rtl/macros/fakeram_256x64.sv rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/align_seq_top.sv
blackbox =* =align_seq_top =hdp_align$* =hdp_seq$*u_seq %u %u %d
prep -flatten -top align_seq_top
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M01 gate build/formal/mutants/M01/gate
read_slang --keep-hierarchy --allow-toplevel-iface-ports --top align_seq_top rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_cfg_if.sv rtl/hdp_job_if.sv rtl/hdp_capmem_if.sv rtl/hdp_tbl_wr_if.sv rtl/hdp_stream_if.sv rtl/hdp_mag.sv rtl/hdp_lut_table.sv rtl/hdp_lut_cmul.sv rtl/hdp_lut_saturate.sv rtl/hdp_mpoly_core.sv rtl/hdp_mpoly_cross.sv rtl/hdp_replica.sv rtl/hdp_align_mul.sv rtl/hdp_align_div.sv rtl/hdp_align_search.sv rtl/hdp_align_peak.sv rtl/hdp_align_farrow.sv rtl/hdp_align_stream.sv build/formal/mutants/M01/gate/hdp_align.sv rtl/hdp_cmd_if.sv rtl/hdp_bank_if.sv rtl/hdp_ram_1r1w.sv rtl/hdp_fifo.sv rtl/hdp_seq_rr.sv rtl/hdp_seq_queue.sv rtl/hdp_seq_engine.sv rtl/hdp_seq_lease.sv rtl/hdp_seq_compl.sv rtl/hdp_seq_check.sv rtl/hdp_seq_slot.sv rtl/hdp_seq.sv rtl/macros/fakeram7_128x64.sv rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_256x32.sv rtl/macros/fakeram_256x64.sv rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv formal/mutants/align_seq_top.sv
blackbox =* =align_seq_top =hdp_align$* =hdp_seq$*u_seq %u %u %d
prep -flatten -top align_seq_top
opt_clean -purge

# The configuration bits inside each unit are the same wires as at the top, so they are left out of the
# matching rather than proved one by one
[match *]
gold-nomatch u_*.cfg.*
gate-nomatch u_*.cfg.*

[strategy pdr]
use sby
engine abc pdr
