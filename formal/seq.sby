[tasks]
system
queue
compl

[options]
system: mode bmc
system: depth 12
queue: mode prove
queue: depth 1
compl: mode prove
compl: depth 1

[engines]
system: abc bmc3
queue: smtbmc bitwuzla
compl: smtbmc bitwuzla

[script]
system: read_slang --top seq_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_wrap.sv
system: prep -top seq_wrap
queue: read_slang --top seq_queue_wrap hdp_pkg.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_queue.sv seq_parts.sv
queue: prep -top seq_queue_wrap
compl: read_slang --top seq_compl_wrap hdp_pkg.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_queue.sv hdp_seq_compl.sv seq_parts.sv
compl: prep -top seq_compl_wrap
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
formal/seq_wrap.sv
formal/seq_parts.sv
