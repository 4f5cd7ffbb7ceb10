rtl/hdp_pkg.sv
rtl/hdp_cfg_if.sv
rtl/hdp_job_if.sv
rtl/hdp_pass_if.sv
rtl/hdp_tbl_wr_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_win_if.sv
rtl/hdp_solve_pkg.sv
rtl/hdp_ram_1r1w.sv
rtl/hdp_ram_sp.sv
rtl/hdp_fma.sv
rtl/hdp_cfma.sv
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
rtl/hdp_solve.sv
