# Unit static timing with OpenROAD

set out $::env(UNIT_DIR)
set platform $::env(FLOW_HOME)/platforms/asap7

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(MACRO_LIBS) {
  read_lef $platform/lef/[file rootname [file tail $lib]].lef
}
foreach lib [concat $::env(CELL_LIBS) $::env(MACRO_LIBS)] {
  read_liberty $lib
}
if {[info exists ::env(UNIT_NETLISTS)]} {
  foreach netlist $::env(UNIT_NETLISTS) {
    read_verilog $netlist
  }
}
read_verilog $out/netlist.v
link_design $::env(UNIT_TOP)
read_sdc $::env(SDC_FILE)

# Buffer the input ports and high-fanout nets by gain, as placement would, so
# that a flop driving a wide enable, or a port driving the address pins of every
# table macro, is not timed with its whole load on one output
set_dont_use [get_lib_cells {*/*x1p*_ASAP7* */*xp*_ASAP7* */SDF* */ICG*}]
buffer_ports -inputs
repair_design -pre_placement

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/paths.txt

# Record the worst slack and the three worst endpoints with their logic depth,
# which leaves out buffers
set result [open $out/timing.txt w]
puts $result "slack [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd max]]]"
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 -endpoint_path_count 1] {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[$pin is_driver] && ![$pin is_top_level_port]
        && ![string match BUF* [get_property [$pin instance] ref_name]]} {
      incr depth
    }
  }
  set slack [format %.1f [get_property $path_end slack]]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $result "path $slack $depth $start $end"
}
close $result
