# M04: the valid pipelines of the real and imaginary FMAs are equal registers fed by in_valid, so after
# reset && and || agree. Equal registers are merged before matching, and the proof keeps out_valid, the
# only output the line reaches.

[gold]
!python3 formal/mutants/apply.py M04 gold build/formal/mutants/M04/gold
read_slang --top hdp_cfma rtl/hdp_pkg.sv rtl/hdp_fma.sv build/formal/mutants/M04/gold/hdp_cfma.sv
prep -flatten -top hdp_cfma
splitcells
opt -full
delete -port o:* w:out_valid %d
opt_clean -purge

[gate]
!python3 formal/mutants/apply.py M04 gate build/formal/mutants/M04/gate
read_slang --top hdp_cfma rtl/hdp_pkg.sv rtl/hdp_fma.sv build/formal/mutants/M04/gate/hdp_cfma.sv
prep -flatten -top hdp_cfma
splitcells
opt -full
delete -port o:* w:out_valid %d
opt_clean -purge

# Every partition goes to ABC (pdr), as in M42.eqy
[strategy pdr]
use sby
engine abc pdr
