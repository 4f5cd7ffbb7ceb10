# PORT CLOCK
# The register behind prdata[0] stands for the SoC flops at every port. Reading the constraints
# again moves each port delay onto its clock pin. The flow does not pass SDC_FILE to this stage, so
# the file is found beside this script.
set ::port_reference [lindex [get_fanin -to [get_ports {prdata[0]}] -startpoints_only -flat] 0]
puts "clock_tree: port delays count from [get_full_name $::port_reference]"
read_sdc [file join [file dirname [file normalize [info script]]] hdp_top.sdc]

# RESET
# The reset tree exists after placement, so its paths are timed from here on.
unset_path_exceptions -from [get_ports rst_n]
