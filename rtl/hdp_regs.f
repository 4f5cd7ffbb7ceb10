rtl/hdp_pkg.sv
rtl/hdp_cfg_if.sv
rtl/hdp_cmd_if.sv
rtl/hdp_pulse_wr_if.sv
rtl/hdp_win_if.sv
rtl/hdp_regs_apb.sv
rtl/hdp_regs_file.sv
rtl/hdp_regs_win.sv
rtl/hdp_regs_irq.sv
rtl/hdp_regs.sv
