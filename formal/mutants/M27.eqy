# M27: the carry of the double CORDIC step is never 2, because both increments are positive words whose
# top bit is the sign of y cancelled by its own turn copy, so x_low + increment + increment_mid stays below
# 2^(LOW_W+1) and the default branch is never taken. The turn copies and the sign bit of y are equal
# registers (the same D input), so the keep attributes are dropped and equal registers merged before
# matching.

[gold]
!python3 formal/mutants/apply.py M27 gold build/formal/mutants/M27/gold
read_slang --allow-toplevel-iface-ports --top hdp_mag rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv build/formal/mutants/M27/gold/hdp_mag.sv
prep -flatten -top hdp_mag
memory
setattr -unset keep
splitcells
opt -full

[gate]
!python3 formal/mutants/apply.py M27 gate build/formal/mutants/M27/gate
read_slang --allow-toplevel-iface-ports --top hdp_mag rtl/hdp_pkg.sv rtl/hdp_sample_if.sv rtl/hdp_env_if.sv build/formal/mutants/M27/gate/hdp_mag.sv
prep -flatten -top hdp_mag
memory
setattr -unset keep
splitcells
opt -full

# The wires inside a CORDIC step are left out of the matching, so that each partition runs from the
# registers of one stage to those of the next
[match *]
gold-nomatch g_cordic*
gate-nomatch g_cordic*

[strategy pdr]
use sby
engine abc pdr
