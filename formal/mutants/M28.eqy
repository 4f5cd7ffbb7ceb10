# M28: the channel field plim_block_log2 is 4 bits wide, so assigning wdata[4:0] keeps the same wdata[3:0]

[gold]
!python3 formal/mutants/apply.py M28 gold build/formal/mutants/M28/gold
read_slang --top hdp_regs_file rtl/hdp_pkg.sv build/formal/mutants/M28/gold/hdp_regs_file.sv
prep -top hdp_regs_file

[gate]
!python3 formal/mutants/apply.py M28 gate build/formal/mutants/M28/gate
read_slang --top hdp_regs_file rtl/hdp_pkg.sv build/formal/mutants/M28/gate/hdp_regs_file.sv
prep -top hdp_regs_file

# Every partition goes to ABC (pdr), as in M42.eqy
[strategy pdr]
use sby
engine abc pdr
