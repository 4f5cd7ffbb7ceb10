rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_cfg_if.sv
rtl/hdp_prot_link_if.sv
rtl/hdp_prot_square.sv
rtl/hdp_prot_meter.sv
rtl/hdp_prot_limit.sv
rtl/hdp_prot.sv
