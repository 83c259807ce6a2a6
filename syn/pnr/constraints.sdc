# Block layout constraints

source [file join [file dirname $::env(DESIGN_CONFIG)] io_budget.tcl]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Time the ports against a virtual clock that stands for the neighbouring block's
# flops, so port paths are not charged this block's own tree twice. Its latency is
# given as source latency because the flow propagates every clock after CTS, which
# drops the network latency of a virtual clock.
#
# One constraint file serves both corners. The virtual clock carries the slow
# corner's latency, where setup binds, and the minimum delays carry the difference
# between the corners, so that the hold checks, which bind at the fast corner, see
# the fast corner's latency. An input is launched that much earlier, and an output is
# required that much earlier, because a minimum output delay counts against the
# clock. The corner report times each corner again with its own latency and the
# unshifted minimum delays.
set io_fast_lead [expr {$io_latency_slow - $io_latency_fast}]
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency_slow [get_clocks clk_io]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_input_delay -clock clk_io -max $input_delay_max $data_inputs
set_input_delay -clock clk_io -min [expr {$input_delay_min - $io_fast_lead}] $data_inputs
set_output_delay -clock clk_io -max $output_delay_max $data_outputs
set_output_delay -clock clk_io -min [expr {$output_delay_min + $io_fast_lead}] $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 $data_outputs

# Drop the setup check of paths straight from an input to an output of a block placed
# as a macro, because the block above times them whole through the combinational arcs
# of this block's timing model
if {[info exists ::env(PNR_AS_MACRO)] && $::env(PNR_AS_MACRO) ne ""} {
  set_false_path -setup -from $data_inputs -to $data_outputs
}

# The reset is released by a synchronizer on clk_i in the top, so rst_ni keeps
# its input delays and the flow times recovery and removal on every flop it clears.
