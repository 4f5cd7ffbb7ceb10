# M46: tap_value gives the written value for every tap below CFR_TAPS and, while the pulse is unwritten,
# zero for every tap but the centre. Taps 0 and 1 are both below CFR_TAPS and neither is the centre, so
# the index passed with fixed[0] changes nothing. The register-file macro is a black box.

[gold]
!python3 formal/mutants/apply.py M46 gold build/formal/mutants/M46/gold
read_slang --top hdp_cfr_pulse_store rtl/hdp_pkg.sv rtl/hdp_cfr_regfile.sv build/formal/mutants/M46/gold/hdp_cfr_pulse_store.sv rtl/macros/fakeregfile_64x64.sv
blackbox fakeregfile_64x64
prep -flatten -top hdp_cfr_pulse_store
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M46 gate build/formal/mutants/M46/gate
read_slang --top hdp_cfr_pulse_store rtl/hdp_pkg.sv rtl/hdp_cfr_regfile.sv build/formal/mutants/M46/gate/hdp_cfr_pulse_store.sv rtl/macros/fakeregfile_64x64.sv
blackbox fakeregfile_64x64
prep -flatten -top hdp_cfr_pulse_store
opt_clean -purge

# Every partition goes to ABC (pdr), for the reason given in M42.eqy
[strategy pdr]
use sby
engine abc pdr
