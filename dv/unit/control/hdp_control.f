rtl/hdp_pkg.sv
rtl/hdp_cfg_if.sv
rtl/hdp_cmd_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_ingress_link_if.sv
rtl/hdp_sample_if.sv
rtl/hdp_job_if.sv
rtl/hdp_pulse_wr_if.sv
rtl/hdp_win_if.sv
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
rtl/hdp_regs_apb.sv
rtl/hdp_regs_file.sv
rtl/hdp_regs_win.sv
rtl/hdp_regs_irq.sv
rtl/hdp_regs.sv
rtl/hdp_ingress.sv
