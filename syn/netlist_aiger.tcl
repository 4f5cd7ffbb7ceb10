yosys -import

set top $::env(AIGER_TOP)

# CELLS AND MACROS
# The macros stay boxes. Their pins become ports of the top, named after the instance, so that two
# netlists of the design meet at the same macro pins. Tap, fill and decap cells carry no logic.
foreach lib $::env(AIGER_MACRO_LIBS) {
  read_liberty -lib $lib
}
foreach lib $::env(AIGER_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog -defer $::env(AIGER_NETLIST)
hierarchy -top $top
delete t:TAPCELL* t:FILLER* t:DECAP*
flatten -noscopeinfo
expose -evert t:fakeram* t:fakeregfile*
setundef -undriven -zero

# REGISTERS FROM ZERO
# A sequential check needs one start state, so every register starts at zero in both netlists.
# Layout only buffers and resizes, so the registers of the two netlists still pair one to one.
async2sync
dffunmap
setundef -init -zero
aigmap
write_aiger -zinit -symbols $::env(AIGER_OUT)
