# Unit timing constraints

set clock_period $::env(CLOCK_PERIOD)
set io_delay [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Budget a fifth of the period to the neighbouring unit on every data port
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_input_delay -clock clk -max $io_delay $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $io_delay $data_outputs
set_output_delay -clock clk -min 0 $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 $data_outputs

# The reset is not buffered before placement, so its paths are left to layout
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
