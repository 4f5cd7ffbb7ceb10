[tasks]
cross
depth3
cover

[options]
cross: mode prove
cross: depth 4
depth3: mode prove
depth3: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
cross: read_slang --top bank_swap_wide_wrap -G MEMORY_DEPTH=2 -G CROSS_TERMS=2 hdp_pkg.sv hdp_sample_if.sv hdp_env_if.sv hdp_tbl_wr_if.sv hdp_bank_if.sv hdp_cfg_if.sv hdp_mpoly_link_if.sv hdp_mag.sv hdp_ram_1r1w.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_mpoly.sv hdp_mpoly_core.sv hdp_mpoly_cross.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bank_swap_wide_wrap.sv
depth3: read_slang --top bank_swap_wide_wrap -G MEMORY_DEPTH=3 -G CROSS_TERMS=0 hdp_pkg.sv hdp_sample_if.sv hdp_env_if.sv hdp_tbl_wr_if.sv hdp_bank_if.sv hdp_cfg_if.sv hdp_mpoly_link_if.sv hdp_mag.sv hdp_ram_1r1w.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_mpoly.sv hdp_mpoly_core.sv hdp_mpoly_cross.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bank_swap_wide_wrap.sv
cover: read_slang --top bank_swap_wide_wrap -G MEMORY_DEPTH=2 -G CROSS_TERMS=2 hdp_pkg.sv hdp_sample_if.sv hdp_env_if.sv hdp_tbl_wr_if.sv hdp_bank_if.sv hdp_cfg_if.sv hdp_mpoly_link_if.sv hdp_mag.sv hdp_ram_1r1w.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_mpoly.sv hdp_mpoly_core.sv hdp_mpoly_cross.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv bank_swap_wide_wrap.sv
prep -top bank_swap_wide_wrap

[files]
rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_env_if.sv
rtl/hdp_tbl_wr_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_cfg_if.sv
rtl/hdp_mpoly_link_if.sv
rtl/hdp_mag.sv
rtl/hdp_ram_1r1w.sv
rtl/hdp_lut_table.sv
rtl/hdp_lut_cmul.sv
rtl/hdp_lut_saturate.sv
rtl/hdp_mpoly.sv
rtl/hdp_mpoly_core.sv
rtl/hdp_mpoly_cross.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
formal/bank_swap_wide_wrap.sv
