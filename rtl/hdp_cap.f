rtl/hdp_pkg.sv
rtl/hdp_cfg_if.sv
rtl/hdp_job_if.sv
rtl/hdp_tap_if.sv
rtl/hdp_capmem_if.sv
rtl/hdp_win_if.sv
rtl/hdp_ram_sp.sv
rtl/hdp_cap_ctrl.sv
rtl/hdp_cap.sv
