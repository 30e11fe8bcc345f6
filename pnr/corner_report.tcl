# =============================================================================
# corner_report.tcl : slack, worst paths and routing by corner
# =============================================================================

set report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]

# Slack by corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set scene [sta::find_corner $corner]
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $report [format "corner %-3s %-5s worst_slack %.2f total_negative_slack %.2f" \
      $corner $check [sta::time_sta_ui $worst] [sta::time_sta_ui $total]]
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
