rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_cfg_if.sv
rtl/hdp_ingress_link_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_ingress.sv
