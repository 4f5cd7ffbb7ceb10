[tasks]
system1
system2
system4
system8
cover
cover_verify
queue
compl
regs2
regs8
regs_none

[options]
system1: mode prove
system1: depth 1
system2: mode prove
system2: depth 1
system4: mode prove
system4: depth 1
system8: mode prove
system8: depth 1
cover: mode cover
cover: depth 28
cover_verify: mode cover
cover_verify: depth 40
queue: mode prove
queue: depth 1
compl: mode prove
compl: depth 1
regs2: mode prove
regs2: depth 1
regs8: mode prove
regs8: depth 1
regs_none: mode prove
regs_none: depth 1

[engines]
system1: smtbmc bitwuzla
system2: smtbmc bitwuzla
system4: smtbmc bitwuzla
system8: smtbmc bitwuzla
cover: smtbmc yices
cover_verify: smtbmc yices
queue: smtbmc bitwuzla
compl: smtbmc bitwuzla
regs2: smtbmc bitwuzla
regs8: smtbmc bitwuzla
regs_none: smtbmc bitwuzla

[script]
system1: read_slang -G CHANNELS=1 --top seq_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_wrap.sv seq_slot_props.sv seq_pairing.sv
system2: read_slang --top seq_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_wrap.sv seq_slot_props.sv seq_pairing.sv
system4: read_slang -G CHANNELS=4 --top seq_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_wrap.sv seq_slot_props.sv seq_pairing.sv
system8: read_slang -G CHANNELS=8 --top seq_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_wrap.sv seq_slot_props.sv
cover: read_slang --top seq_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_wrap.sv seq_slot_props.sv seq_cover.sv
cover_verify: read_slang --top seq_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_cmd_if.sv hdp_bank_if.sv hdp_job_if.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_rr.sv hdp_seq_queue.sv hdp_seq_engine.sv hdp_seq_lease.sv hdp_seq_compl.sv hdp_seq_check.sv hdp_seq_slot.sv hdp_seq.sv seq_wrap.sv seq_slot_props.sv seq_cover_bank.sv
system1: prep -top seq_wrap
system2: prep -top seq_wrap
system4: prep -top seq_wrap
system8: prep -top seq_wrap
cover: prep -top seq_wrap
cover_verify: prep -top seq_wrap
queue: read_slang --top seq_queue_wrap hdp_pkg.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_queue.sv seq_parts.sv
queue: prep -top seq_queue_wrap
compl: read_slang --top seq_compl_wrap hdp_pkg.sv hdp_ram_1r1w.sv hdp_fifo.sv hdp_seq_queue.sv hdp_seq_compl.sv seq_parts.sv
compl: prep -top seq_compl_wrap
queue: memory_map
queue: opt_clean
compl: memory_map
compl: opt_clean
regs2: read_slang --top seq_regs_pairing_wrap hdp_pkg.sv hdp_regs_file.sv seq_regs_pairing.sv
regs8: read_slang -G CHANNELS=8 -G CROSS_TERMS=4 --top seq_regs_pairing_wrap hdp_pkg.sv hdp_regs_file.sv seq_regs_pairing.sv
regs_none: read_slang -G CROSS_TERMS=0 --top seq_regs_pairing_wrap hdp_pkg.sv hdp_regs_file.sv seq_regs_pairing.sv
regs2: prep -top seq_regs_pairing_wrap
regs8: prep -top seq_regs_pairing_wrap
regs_none: prep -top seq_regs_pairing_wrap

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
formal/seq_slot_props.sv
formal/seq_cover.sv
formal/seq_cover_bank.sv
formal/seq_parts.sv
formal/seq_pairing.sv
rtl/hdp_regs_file.sv
formal/seq_regs_pairing.sv
