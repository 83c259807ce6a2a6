# Worst slack at each corner

set report_file $::env(REPORTS_DIR)/6_corner_slack.rpt
set report [open $report_file w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $report "$corner $check [sta::format_time $slack 1]"
  }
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

# Keep the worst paths of each corner beside it
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 3 -format end \
    > $::env(REPORTS_DIR)/6_paths_${corner}_setup.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 3 -format end \
    > $::env(REPORTS_DIR)/6_paths_${corner}_hold.rpt
}
