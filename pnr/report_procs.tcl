# =============================================================================
# report_procs.tcl : set and clear pins, constraint gaps
# =============================================================================

# Asynchronous set and clear pins. A pin tied off by a tie cell is constant
# and has no check; every other one must show a recovery and a removal slack.
proc async_pins_line {} {
  set pins 0
  set tied_pins 0
  set timed 0
  set recovery 1e30
  set removal 1e30
  foreach pin [all_registers -async_pins] {
    incr pins
    set tied 0
    foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
      if {[string match -nocase "TIE*" [get_property [get_cells -of_objects $driver] ref_name]]} {
        set tied 1
      }
    }
    if {$tied} {
      incr tied_pins
      continue
    }
    set max_slack [get_property $pin slack_max]
    set min_slack [get_property $pin slack_min]
    if {[string is double -strict $max_slack] && [string is double -strict $min_slack]
        && abs($max_slack) < 1e20 && abs($min_slack) < 1e20} {
      incr timed
      set recovery [expr {min($recovery, $max_slack)}]
      set removal [expr {min($removal, $min_slack)}]
    }
  }
  return [format "async_pins %d tied %d timed %d recovery_slack %s removal_slack %s" \
    $pins $tied_pins $timed \
    [expr {$timed ? [format %.2f $recovery] : "none"}] \
    [expr {$timed ? [format %.2f $removal] : "none"}]]
}

# Constraint gaps, written to setup_file. Every line of the report that is
# not a message of the tool itself counts as a finding: the warnings and the
# pins, ports or loops they list.
proc check_setup_line {setup_file} {
  check_setup -verbose > $setup_file
  set findings 0
  set file [open $setup_file]
  foreach line [split [read $file] \n] {
    if {[string trim $line] ne "" && ![regexp {^\[(INFO|WARNING) [A-Z]+-[0-9]+\]} $line]} {
      incr findings
    }
  }
  close $file
  return "check_setup findings $findings"
}
