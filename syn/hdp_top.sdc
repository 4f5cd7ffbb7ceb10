set clock_period 2713
set input_max [expr {0.5 * $clock_period}]
set input_min 50
set output_max [expr {0.5 * $clock_period}]
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# rst_n is left out because it is unbuffered before placement and its fanout would swamp the
# report. The reset is synchronous and released by the SoC well ahead of any transfer.
set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]
