# =============================================================================
# reset_timing.tcl : reset timed as data from clock tree synthesis on
# =============================================================================

# Recovery and removal of the asynchronous clears
set ::sta_recovery_removal_checks_enabled 1

# Reset paths
# The step stops here if i_rst_n has loads but no finite setup or hold slack,
# because an exception on it would leave the synchronous resets, the APB
# qualifier and the clear of PREADY untimed through the rest of the layout.
set reset [get_ports i_rst_n]
set loads 0
foreach net [get_nets -quiet -of_objects $reset] {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "input"} { incr loads }
  }
}
if {$loads == 0} {
  puts "reset_timing: i_rst_n has no loads"
} else {
  foreach property {slack_max slack_min} {
    set slack [get_property $reset $property]
    if {![string is double -strict $slack] || abs($slack) >= 1e20} {
      error "reset_timing: i_rst_n drives $loads pins but is not timed ($property $slack)"
    }
  }
  puts [format "reset_timing: i_rst_n drives %d pins, setup slack %.1f, hold slack %.1f" \
    $loads [get_property $reset slack_max] [get_property $reset slack_min]]
}
