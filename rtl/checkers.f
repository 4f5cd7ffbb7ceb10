rtl/checkers/hdp_align_chk.sv
rtl/checkers/hdp_align_stream_chk.sv
rtl/checkers/hdp_cap_chk.sv
rtl/checkers/hdp_cfr_chk.sv
rtl/checkers/hdp_corr_chk.sv
rtl/checkers/hdp_ingress_chk.sv
rtl/checkers/hdp_lut_chk.sv
rtl/checkers/hdp_lut_table_chk.sv
rtl/checkers/hdp_mpoly_chk.sv
rtl/checkers/hdp_mpoly_cross_chk.sv
rtl/checkers/hdp_prot_chk.sv
rtl/checkers/hdp_regs_chk.sv
rtl/checkers/hdp_seq_chk.sv
rtl/checkers/hdp_solve_chk.sv
