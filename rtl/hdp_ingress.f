rtl/hdp_pkg.sv
rtl/hdp_sample_if.sv
rtl/hdp_bank_if.sv
rtl/hdp_ingress.sv
