[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang --top bank_swap_wrap hdp_pkg.sv hdp_sample_if.sv hdp_env_if.sv hdp_mag.sv hdp_lut_table.sv hdp_lut_cmul.sv hdp_lut_saturate.sv hdp_mpoly_core.sv bank_swap_wrap.sv
prep -top bank_swap_wrap

[files]
rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_env_if.sv
rtl/hdp_mag.sv
rtl/hdp_lut_table.sv
rtl/hdp_lut_cmul.sv
rtl/hdp_lut_saturate.sv
rtl/hdp_mpoly_core.sv
formal/bank_swap_wrap.sv
