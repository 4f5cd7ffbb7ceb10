[tasks]
mpoly_depth1
mpoly_depth3
mpoly_cross
lut

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
mpoly_depth1: read_slang --top bank_swap_wrap -G MEMORY_DEPTH=1 hdp_pkg.sv hdp_cfg_if.sv hdp_sample_if.sv hdp_env_if.sv hdp_tbl_wr_if.sv hdp_bank_if.sv hdp_mag.sv hdp_ram_1r1w.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_lut.sv hdp_mpoly_core.sv hdp_mpoly_cross.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bank_swap_wrap.sv
mpoly_depth3: read_slang --top bank_swap_wrap -G MEMORY_DEPTH=3 hdp_pkg.sv hdp_cfg_if.sv hdp_sample_if.sv hdp_env_if.sv hdp_tbl_wr_if.sv hdp_bank_if.sv hdp_mag.sv hdp_ram_1r1w.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_lut.sv hdp_mpoly_core.sv hdp_mpoly_cross.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bank_swap_wrap.sv
mpoly_cross: read_slang --top bank_swap_wrap -G MEMORY_DEPTH=2 -G CROSS_TERMS=2 hdp_pkg.sv hdp_cfg_if.sv hdp_sample_if.sv hdp_env_if.sv hdp_tbl_wr_if.sv hdp_bank_if.sv hdp_mag.sv hdp_ram_1r1w.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_lut.sv hdp_mpoly_core.sv hdp_mpoly_cross.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bank_swap_wrap.sv
lut: read_slang --top bank_swap_lut_wrap hdp_pkg.sv hdp_cfg_if.sv hdp_sample_if.sv hdp_env_if.sv hdp_tbl_wr_if.sv hdp_bank_if.sv hdp_mag.sv hdp_ram_1r1w.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_lut.sv hdp_mpoly_core.sv hdp_mpoly_cross.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bank_swap_wrap.sv
prep

[files]
rtl/hdp_pkg.sv
rtl/hdp_cfg_if.sv
rtl/hdp_sample_if.sv
rtl/hdp_env_if.sv
rtl/hdp_tbl_wr_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_mag.sv
rtl/hdp_ram_1r1w.sv
rtl/hdp_lut_table.sv
rtl/hdp_lut_cmul.sv
rtl/hdp_lut_saturate.sv
rtl/hdp_lut.sv
rtl/hdp_mpoly_core.sv
rtl/hdp_mpoly_cross.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
formal/bank_swap_wrap.sv
