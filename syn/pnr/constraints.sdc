# Block layout constraints

set clock_period 2170
set io_clock_latency 200
set input_delay_max [expr {0.20 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk_i]

# Time the ports against a virtual clock that stands for the neighbouring block's
# flops. Its latency is the insertion delay of a laid-out block's clock tree (about
# 150 ps fast and 250 ps slow), so port paths are not charged this block's own tree.
# It is given as source latency because the flow propagates every clock after CTS,
# which drops the network latency of a virtual clock.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_clock_latency [get_clocks clk_io]

# Budget a fifth of the period to the neighbouring block on every port
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_input_delay -clock clk_io -max $input_delay_max $data_inputs
set_input_delay -clock clk_io -min $input_delay_min $data_inputs
set_output_delay -clock clk_io -max $output_delay_max $data_outputs
set_output_delay -clock clk_io -min $output_delay_min $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 $data_outputs

# The reset is released by a synchronizer on clk_i in the top, so rst_ni keeps
# its input delays and the flow times recovery and removal on every flop it clears.
