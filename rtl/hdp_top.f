rtl/hdp_pkg.sv
rtl/hdp_solve_pkg.sv
rtl/hdp_bank_if.sv
rtl/hdp_capmem_if.sv
rtl/hdp_cfg_if.sv
rtl/hdp_cmd_if.sv
rtl/hdp_env_if.sv
rtl/hdp_job_if.sv
rtl/hdp_pass_if.sv
rtl/hdp_pulse_wr_if.sv
rtl/hdp_sample_if.sv
rtl/hdp_stream_if.sv
rtl/hdp_tap_if.sv
rtl/hdp_tbl_wr_if.sv
rtl/hdp_win_if.sv
rtl/hdp_mpoly_link_if.sv
rtl/hdp_prot_link_if.sv
rtl/hdp_ingress_link_if.sv
rtl/hdp_cfr_link_if.sv
rtl/hdp_ram_sp.sv
rtl/hdp_ram_1r1w.sv
rtl/hdp_mag.sv
rtl/hdp_fma.sv
rtl/hdp_cfma.sv
rtl/hdp_ingress.sv
rtl/hdp_cfr_rsqrt_rom.sv
rtl/hdp_cfr_peak.sv
rtl/hdp_cfr.sv
rtl/hdp_lut_table.sv
rtl/hdp_lut_cmul.sv
rtl/hdp_lut_saturate.sv
rtl/hdp_lut.sv
rtl/hdp_mpoly_core.sv
rtl/hdp_mpoly_cross.sv
rtl/hdp_mpoly.sv
rtl/hdp_prot_square.sv
rtl/hdp_prot_meter.sv
rtl/hdp_prot_limit.sv
rtl/hdp_prot.sv
rtl/hdp_cap_ctrl.sv
rtl/hdp_cap.sv
rtl/hdp_align.sv
rtl/hdp_replica.sv
rtl/hdp_corr_basis.sv
rtl/hdp_corr.sv
rtl/hdp_solve.sv
rtl/hdp_seq.sv
rtl/hdp_regs.sv
rtl/hdp_align_mul.sv
rtl/hdp_align_div.sv
rtl/hdp_align_search.sv
rtl/hdp_align_peak.sv
rtl/hdp_align_farrow.sv
rtl/hdp_align_stream.sv
rtl/hdp_cfr_normalize.sv
rtl/hdp_cfr_rsqrt.sv
rtl/hdp_cfr_cmul.sv
rtl/hdp_cfr_pulse_store.sv
rtl/hdp_cfr_pulse_gen.sv
rtl/hdp_cfr_excess.sv
rtl/hdp_cfr_stage.sv
rtl/hdp_cfr_regfile.sv
rtl/hdp_cfr_delay.sv
rtl/hdp_corr_lane.sv
rtl/hdp_corr_float.sv
rtl/hdp_regs_apb.sv
rtl/hdp_regs_file.sv
rtl/hdp_regs_win.sv
rtl/hdp_regs_irq.sv
rtl/hdp_fifo.sv
rtl/hdp_seq_rr.sv
rtl/hdp_seq_queue.sv
rtl/hdp_seq_engine.sv
rtl/hdp_seq_lease.sv
rtl/hdp_seq_compl.sv
rtl/hdp_seq_check.sv
rtl/hdp_seq_slot.sv
rtl/hdp_solve_ucode.sv
rtl/hdp_solve_rom.sv
rtl/hdp_solve_tofix.sv
rtl/hdp_solve_pass.sv
rtl/hdp_solve_store.sv
rtl/hdp_solve_seq.sv
rtl/hdp_solve_lms.sv
rtl/hdp_solve_operand.sv
rtl/hdp_solve_writeback.sv
rtl/hdp_solve_table.sv
rtl/hdp_top.sv
