rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_env_if.sv
rtl/hdp_stream_if.sv
rtl/hdp_pass_if.sv
rtl/hdp_mag.sv
rtl/hdp_corr_basis.sv
rtl/hdp_corr_lane.sv
rtl/hdp_corr_float.sv
rtl/hdp_corr.sv
