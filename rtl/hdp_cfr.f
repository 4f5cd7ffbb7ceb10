rtl/hdp_pkg.sv
rtl/hdp_cfg_if.sv
rtl/hdp_pulse_wr_if.sv
rtl/hdp_sample_if.sv
rtl/hdp_cfr_link_if.sv
rtl/hdp_cfr_regfile.sv
rtl/hdp_cfr_rsqrt_rom.sv
rtl/hdp_cfr_normalize.sv
rtl/hdp_cfr_rsqrt.sv
rtl/hdp_cfr_peak.sv
rtl/hdp_cfr_cmul.sv
rtl/hdp_cfr_pulse_store.sv
rtl/hdp_cfr_pulse_gen.sv
rtl/hdp_cfr_excess.sv
rtl/hdp_cfr_stage.sv
rtl/hdp_cfr_delay.sv
rtl/hdp_cfr.sv
