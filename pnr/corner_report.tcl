# =============================================================================
# corner_report.tcl : slack, worst paths and routing by corner
# =============================================================================

set report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]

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

# Asynchronous set and clear pins. A pin tied off by a tie cell is constant
# and has no check; every other one must show a recovery and a removal slack.
set async_pins 0
set async_tied 0
set async_timed 0
set recovery 1e30
set removal 1e30
foreach pin [all_registers -async_pins] {
  incr async_pins
  set tied 0
  foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
    if {[string match -nocase "TIE*" [get_property [get_cells -of_objects $driver] ref_name]]} {
      set tied 1
    }
  }
  if {$tied} {
    incr async_tied
    continue
  }
  set max_slack [get_property $pin slack_max]
  set min_slack [get_property $pin slack_min]
  if {[string is double -strict $max_slack] && [string is double -strict $min_slack]
      && abs($max_slack) < 1e20 && abs($min_slack) < 1e20} {
    incr async_timed
    set recovery [expr {min($recovery, $max_slack)}]
    set removal [expr {min($removal, $min_slack)}]
  }
}
puts $report [format "async_pins %d tied %d timed %d recovery_slack %s removal_slack %s" \
  $async_pins $async_tied $async_timed \
  [expr {$async_timed ? [format %.2f $recovery] : "none"}] \
  [expr {$async_timed ? [format %.2f $removal] : "none"}]]

# Constraint gaps
# Every line of the report that is not a message of the tool itself is
# counted as a finding: the warnings and the pins, ports or loops they list.
set setup_file [file join $::env(REPORTS_DIR) 6_check_setup.rpt]
check_setup -verbose > $setup_file
set findings 0
set file [open $setup_file]
foreach line [split [read $file] \n] {
  if {[string trim $line] ne "" && ![regexp {^\[(INFO|WARNING) [A-Z]+-[0-9]+\]} $line]} {
    incr findings
  }
}
close $file
puts $report "check_setup findings $findings"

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
