rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_env_if.sv
rtl/hdp_mag.sv
