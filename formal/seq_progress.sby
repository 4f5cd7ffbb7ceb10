[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_inv.sv seq_progress_e2e.sv
cover: read_slang --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_e2e.sv
prep -top seq_progress_wrap
memory_map
opt_clean

[files]
rtl/hdp_pkg.sv
rtl/hdp_cfg_if.sv
rtl/hdp_cmd_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_job_if.sv
rtl/hdp_ram_1r1w.sv
rtl/hdp_fifo.sv
rtl/hdp_seq_rr.sv
rtl/hdp_seq_queue.sv
rtl/hdp_seq_engine.sv
rtl/hdp_seq_lease.sv
rtl/hdp_seq_compl.sv
rtl/hdp_seq_check.sv
rtl/hdp_seq_slot.sv
rtl/hdp_seq.sv
formal/seq_progress_wrap.sv
formal/seq_progress_inv.sv
formal/seq_progress_e2e.sv
