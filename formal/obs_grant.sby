[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang --top obs_grant_top hdp_pkg.sv hdp_cap_ctrl.sv obs_grant_top.sv
prep -top obs_grant_top

[files]
rtl/hdp_pkg.sv
rtl/hdp_cap_ctrl.sv
formal/obs_grant_top.sv
