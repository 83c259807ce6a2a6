# Worst slack at each corner, each corner timed with its own port budget

# Read the budget into the global scope, because the flow sources this file inside a proc
uplevel #0 [list source [file join [file dirname $::env(DESIGN_CONFIG)] io_budget.tcl]]

proc set_io_corner {latency} {
  set_clock_latency -source $latency [get_clocks clk_io]
  set_input_delay -clock clk_io -min $::input_delay_min [all_inputs -no_clocks]
  set_output_delay -clock clk_io -min $::output_delay_min [all_outputs]
}

set report_file $::env(REPORTS_DIR)/6_corner_slack.rpt
set report [open $report_file w]
foreach corner $::env(CORNERS) {
  set_io_corner [expr {$corner eq "BC" ? $::io_latency_fast : $::io_latency_slow}]
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $report "$corner $check [sta::format_time $slack 1]"
  }
  # Keep the worst paths of the corner beside it
  report_checks -path_delay max -scenes $corner -group_path_count 3 -format end \
    > $::env(REPORTS_DIR)/6_paths_${corner}_setup.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 3 -format end \
    > $::env(REPORTS_DIR)/6_paths_${corner}_hold.rpt
}

# Count connected signal nets without a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
