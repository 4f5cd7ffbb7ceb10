set clock_period 2713

# PORT BUDGETS
# The neighbouring SoC logic gets 40% of the period on each side of a port, the block the rest.
set input_max [expr {0.4 * $clock_period}]
set input_min 50
set output_max [expr {0.4 * $clock_period}]
set output_min 0

# CLOCKS
# The SoC flops on the far side of every port run on a virtual clock, so that syn/clock_tree.tcl
# can give it the latency of our own tree once that exists.
create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_soc -period $clock_period
# Hold takes a small margin only, because the sample path is mostly shift registers with no logic
# between flops, and a setup-sized margin there costs a hold buffer on tens of thousands of bits.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_soc}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_soc}]

# PORT DELAYS
set inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk"} {
    lappend inputs $port
  }
}
set_input_delay -max $input_max -clock clk_soc $inputs
set_input_delay -min $input_min -clock clk_soc $inputs
set_output_delay -max $output_max -clock clk_soc [all_outputs]
set_output_delay -min $output_min -clock clk_soc [all_outputs]

# RESET
# rst_n reaches every control register and has no buffer tree until placement, so it is left
# untimed until then. syn/clock_tree.tcl times it again before the clock tree is built.
set_false_path -from [get_ports rst_n]
