set clock_period 2713

# PORT BUDGETS
# The neighbouring SoC logic gets 40% of the period on each side of a port, the block the rest.
# rst_n comes from the SoC's reset synchronizer and gets 20%, because it also passes straight
# through to the ready outputs.
set input_max [expr {0.4 * $clock_period}]
set output_max [expr {0.4 * $clock_period}]
set reset_max [expr {0.2 * $clock_period}]

# PORT MODEL
# Every input, rst_n included, comes straight from an SoC flop on our clock tree. DFFHQNx1 turns
# its output 32.2 ps after the clock at the smallest slew and load in the FF library, and the
# driving cell adds only what the port's load costs on top of that. Every output goes to the D pin
# of such a flop (0.62 fF in the FF library, the larger of the two) through 25 um of wire at the
# platform's 0.173 fF/um. That flop needs its data held for up to 37.6 ps (SS library, data and
# clock slews up to 80 ps), which is the minimum output delay.
set source_cell DFFHQNx1_ASAP7_75t_R
set input_min 30
set output_min -40
set sink_pin_load 0.63
set sink_wire_load 4.4

# CLOCKS
create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_soc -period $clock_period
# Hold takes a small margin only, because the sample path is mostly shift registers with no logic
# between flops, and a setup-sized margin there costs a hold buffer on tens of thousands of bits.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_soc}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_soc}]

# PORT CLOCK
# The SoC flops on the far side of every port sit on a tree like ours. Until a tree exists the
# ports are timed against the virtual clock clk_soc. syn/clock_tree.tcl names one of our register
# clock pins in port_reference and reads this file again, and from then on every port delay counts
# from the arrival of clk at that pin, which follows the built tree at each corner.
if {[info exists ::port_reference]} {
  set port_clock [list -clock clk -reference_pin $::port_reference]
} else {
  set port_clock [list -clock clk_soc]
}

# PORT DELAYS
set inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ni {clk rst_n}} {
    lappend inputs $port
  }
}
set_input_delay -max $input_max {*}$port_clock $inputs
set_input_delay -min $input_min {*}$port_clock $inputs
set_input_delay -max $reset_max {*}$port_clock [get_ports rst_n]
set_input_delay -min $input_min {*}$port_clock [get_ports rst_n]
set_output_delay -max $output_max {*}$port_clock [all_outputs]
set_output_delay -min $output_min {*}$port_clock [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell $source_cell -from_pin CLK -pin QN [concat $inputs [get_ports rst_n]]
set_load -pin_load $sink_pin_load [all_outputs]
set_load -wire_load $sink_wire_load [all_outputs]

# RESET
# rst_n reaches every control register and has no buffer tree until placement, so it is left
# untimed until then. syn/clock_tree.tcl times it again before the clock tree is built.
set_false_path -from [get_ports rst_n]
