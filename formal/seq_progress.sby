[tasks]
prove
prove2
prove4
prove8
cover
cover2
starve2

[options]
prove: mode prove
prove: depth 1
prove2: mode prove
prove2: depth 1
prove4: mode prove
prove4: depth 1
prove8: mode prove
prove8: depth 1
cover: mode cover
cover: depth 60
cover2: mode cover
cover2: depth 40
starve2: mode cover
starve2: depth 50

[engines]
prove: smtbmc bitwuzla
prove2: smtbmc bitwuzla
prove4: smtbmc bitwuzla
prove8: smtbmc bitwuzla
cover: smtbmc yices
cover2: smtbmc yices
starve2: smtbmc yices

[script]
prove: read_slang --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_inv.sv seq_progress_e2e.sv
prove2: read_slang -G CHANNELS=2 --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_inv.sv seq_progress_e2e.sv
prove4: read_slang -G CHANNELS=4 --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_inv.sv seq_progress_e2e.sv
prove8: read_slang -G CHANNELS=8 --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_inv.sv seq_progress_e2e.sv
cover: read_slang --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_e2e.sv
cover2: read_slang -G CHANNELS=2 --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_e2e.sv
starve2: read_slang -G CHANNELS=2 -G BUFFER_RULE=0 --top seq_progress_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_progress_wrap.sv seq_progress_e2e.sv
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
