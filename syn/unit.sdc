# Unit timing constraints

source [file join [file dirname $::env(SDC_FILE)] pnr io_budget.tcl]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Charge the data ports with the layout's port budget. The clocks are ideal before
# placement, so the budget is timed against the unit's own clock without latency.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max $data_outputs
set_output_delay -clock clk -min $output_delay_min $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 $data_outputs

# The reset is not buffered before placement, so its paths are left to layout
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
