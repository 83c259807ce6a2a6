# Block macros in synthesis

proc selected_cells {args} {
  return [tee -q -s result.string select -list {*}$args]
}

# Pick the block of each instance of a shared module by the parameters on the
# block's line. The values are compared as integers, because an equality match
# in a selection also compares the widths of the constants.
set shared [dict create]
foreach entry [env_var_or_empty PNR_BLOCK_NAMES] {
  lassign [split $entry :] module macro params
  set match [list t:$module]
  foreach pair [split $params ,] {
    lassign [split $pair =] name value
    lappend match r:$name<=$value %i r:$name>=$value %i
  }
  select -set $macro {*}$match
  dict lappend shared $module $macro
}

# Give every instance the macro name of exactly one block
dict for {module macros} $shared {
  set unmatched [list t:$module]
  foreach macro $macros {
    lappend unmatched @$macro %d
    foreach other [lrange $macros [lsearch $macros $macro]+1 end] {
      set both [selected_cells @$macro @$other %i]
      if {$both ne ""} {
        error "pnr: [join $both] ($module) match the blocks of both $macro and $other"
      }
    }
  }
  set unmatched [selected_cells {*}$unmatched]
  if {$unmatched ne ""} {
    error "pnr: no block placed here has the parameters of [join $unmatched] ($module)"
  }
  foreach macro $macros {
    copy $module $macro
    chtype -set $macro @$macro
  }
}

# Keep the parameters of every block macro for the runner's check, then drop
# them, because OpenSTA cannot read parameters on a cell instance
set report [open $::env(REPORTS_DIR)/synth_blocks.txt w]
foreach macro $::env(PNR_BLOCK_MACROS) {
  set dump [tee -q -s result.string dump t:$macro]
  puts $report $dump
  foreach {line name} [regexp -all -inline -line {^\s*parameter (?:signed )?\\(\S+)} $dump] {
    setparam -unset $name t:$macro
  }
}
close $report
