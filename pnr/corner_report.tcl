# =============================================================================
# corner_report.tcl : slack, worst paths and routing by corner
# =============================================================================

source [file join [file dirname [info script]] report_procs.tcl]

set report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]

# Constraints as timed, which the check compares with 6_final.sdc, because a
# hook of this stage could change them after that file was written
write_sdc [file join $::env(REPORTS_DIR) 6_timed.sdc]

# Recovery and removal are on by default; set here so that the slack below
# never leaves them out.
set ::sta_recovery_removal_checks_enabled 1

# Slack by corner
# A corner without a timed path gets the STA's infinite slack (1e30 s),
# which is written as none, so that it can never read as a slack that is met.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set scene [sta::find_corner $corner]
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    set worst_text none
    if {abs($worst) < 1e20} {
      set worst_text [format %.2f [sta::time_sta_ui $worst]]
    }
    puts $report [format "corner %-3s %-5s worst_slack %s total_negative_slack %.2f" \
      $corner $check $worst_text [sta::time_sta_ui $total]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"

# Set and clear pins
puts $report [async_pins_line]

# Constraint gaps
set setup_file [file join $::env(REPORTS_DIR) 6_check_setup.rpt]
puts $report [check_setup_line $setup_file]

close $report

# Worst paths by corner
set paths [file join $::env(REPORTS_DIR) 6_corner_paths.rpt]
file delete $paths
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -corner $corner -path_delay $min_max -group_path_count 3 \
      -endpoint_path_count 1 -digits 1 >> $paths
    report_checks -corner $corner -path_delay $min_max -group_path_count 20 \
      -format end -digits 1 >> $paths
  }
}
