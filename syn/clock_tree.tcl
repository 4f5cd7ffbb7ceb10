# RESET
# The reset tree exists after placement, so its paths are timed from here on.
unset_path_exceptions -from [get_ports rst_n]

# SOC CLOCK LATENCY
# The SoC flops at our ports sit on the same clock tree as ours. Once our clock is propagated,
# the virtual clock needs the same insertion delay, or every input (the reset above all) misses
# hold by the whole tree. 400 ps is the latency of the one-channel tree at WC.
set_clock_latency -source 400 [get_clocks clk_soc]
