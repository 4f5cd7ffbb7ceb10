rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_env_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_tbl_wr_if.sv
rtl/hdp_cfg_if.sv
rtl/hdp_mpoly_link_if.sv
rtl/hdp_mag.sv
rtl/hdp_ram_1r1w.sv
rtl/hdp_lut_table.sv
rtl/hdp_lut_cmul.sv
rtl/hdp_lut_saturate.sv
rtl/hdp_mpoly_core.sv
rtl/hdp_mpoly_cross.sv
rtl/hdp_mpoly.sv
