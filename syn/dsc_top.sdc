# Times in ps, the unit of the ASAP7 standard-cell Liberty files

set clock_period 1876
set io_max_share 0.30
set io_min_share 0.05

create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# The reset is a synchronous input and takes the same delays as the data
# ports. Every block is taken to change its outputs no sooner than
# 5% of the period after the clock edge: the inputs assume it, and the
# negative minimum output delay makes the outputs keep it.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max [expr {$clock_period * $io_max_share}] -clock clk $data_inputs
set_input_delay -min [expr {$clock_period * $io_min_share}] -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $io_max_share}] -clock clk $data_outputs
set_output_delay -min [expr {-$clock_period * $io_min_share}] -clock clk $data_outputs

# The port fault levels are asynchronous to clk. Each bit feeds only the
# reset gate and first flop of its own synchronizer, a path that meets the
# data input delays above, so port_fault keeps them and takes no false path.
# The synchronizer, not this timing, makes the capture safe. The two bits
# need no skew bound, because a level that changes near a strobe may be
# sampled either way.

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# RESET NET
# The reset reaches about 70,000 flops, and its buffer tree is built during
# layout, so synthesis times it as an ideal net and only its data pins count.
set_ideal_network [get_ports rst_n]
