# M06: every lane raises sum_valid through its own copy of the same flag registers, so after reset lane 1
# stands for lane 0. Equal registers are merged before matching, and the proof keeps pass.ready, the only
# output the line reaches.

[gold]
!python3 formal/mutants/apply.py M06 gold build/formal/mutants/M06/gold
read_slang --allow-toplevel-iface-ports --top hdp_corr rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_stream_if.sv rtl/hdp_pass_if.sv rtl/hdp_cfg_if.sv rtl/hdp_mag.sv rtl/hdp_corr_basis.sv rtl/hdp_corr_lane.sv rtl/hdp_corr_float.sv build/formal/mutants/M06/gold/hdp_corr.sv 
prep -flatten -top hdp_corr
splitcells
opt -full
delete -port o:* w:pass.ready %d
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M06 gate build/formal/mutants/M06/gate
read_slang --allow-toplevel-iface-ports --top hdp_corr rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv rtl/hdp_stream_if.sv rtl/hdp_pass_if.sv rtl/hdp_cfg_if.sv rtl/hdp_mag.sv rtl/hdp_corr_basis.sv rtl/hdp_corr_lane.sv rtl/hdp_corr_float.sv build/formal/mutants/M06/gate/hdp_corr.sv 
prep -flatten -top hdp_corr
splitcells
opt -full
delete -port o:* w:pass.ready %d
opt_clean -purge

# Every partition goes to ABC (pdr), as in M42.eqy
[strategy pdr]
use sby
engine abc pdr

# The LMS envelope does not reach pass.ready. Left in the matching, a control that changes the LMS end
# let opt merge one of its CORDIC bits with another net, and the partition step stopped on two matches.
[match *]
gold-nomatch u_lms_mag.*
gate-nomatch u_lms_mag.*
