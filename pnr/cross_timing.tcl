# =============================================================================
# cross_timing.tcl : paths between laid-out units, whole block
# =============================================================================

set cross_dir $::env(CROSS_DIR)
set repo      [file normalize [file join [file dirname [info script]] ..]]
set corners   {WC BC}
source [file join [file dirname [info script]] report_procs.tcl]

# -----------------------------------------------------------------------------
# Libraries and netlists
# -----------------------------------------------------------------------------
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

source [file join $cross_dir units.tcl]
foreach netlist $UNIT_NETLISTS {
  read_verilog $netlist
}
read_verilog [file join $cross_dir top.v]
link_design -hier gbk_top

# -----------------------------------------------------------------------------
# Parasitics of every unit instance
# -----------------------------------------------------------------------------
# The top must hold wiring alone, which pnr-check confirms. Its nets are
# never laid out and keep no parasitics, so they add pin loads alone.
set unit_of {}
set boundary {}
foreach cell [get_cells *] {
  set box [get_property $cell ref_name]
  if {![dict exists $UNIT_PARASITICS $box]} {
    continue
  }
  lassign [dict get $UNIT_PARASITICS $box] unit spef
  set instance [get_full_name $cell]
  read_spef -path $instance $spef
  dict set unit_of $instance $unit
  foreach pin [get_pins -of_objects $cell] {
    if {[get_name $pin] ni {i_clk}} {
      lappend boundary $pin
    }
  }
}

# Parasitics as read. A driver without parasitics whose net reaches another
# pin means that its unit's file was not read for that net. The adders'
# unused carry outputs drive nets with no other pin, which carry none, so
# they are not counted.
set annotation_file [file join $cross_dir annotation.rpt]
report_parasitic_annotation -report_unannotated > $annotation_file
set unannotated 0
set unannotated_loaded 0
set file [open $annotation_file]
set section ""
while {[gets $file line] >= 0} {
  if {[regexp {^Found \d+ (unannotated|partially)} $line -> section]} {
    continue
  }
  set name [string trim $line]
  if {$section ne "unannotated" || $name eq ""} {
    continue
  }
  incr unannotated
  set pin [get_pins -quiet $name]
  if {[llength $pin] == 0} {
    incr unannotated_loaded
    continue
  }
  foreach other [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin]] {
    if {[get_full_name $other] ne [get_full_name $pin]} {
      incr unannotated_loaded
      break
    }
  }
}
close $file

# -----------------------------------------------------------------------------
# Constraints of the block, no unit budget
# -----------------------------------------------------------------------------
read_sdc [file join $repo syn gbk_top.sdc]
set_propagated_clock [all_clocks]
set ::sta_recovery_removal_checks_enabled 1
write_sdc [file join $cross_dir block.sdc]

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
set report [open [file join $cross_dir crossing.rpt] w]
set paths  [file join $cross_dir crossing_paths.rpt]
file delete $paths

proc unit_name {pin} {
  upvar unit_of unit_of
  set name [get_full_name $pin]
  foreach instance [dict keys $unit_of] {
    if {[string first "$instance/" $name] == 0} {
      return [dict get $unit_of $instance]
    }
  }
  return top
}

# One line: label, corner, check, worst slack, failing endpoints, and the
# unit and pin at each end of the worst path. A group without a timed path,
# or whose worst slack is the STA's infinity, is written as none.
proc worst {label corner check options} {
  upvar report report paths paths unit_of unit_of
  set min_max [expr {$check eq "setup" ? "max" : "min"}]
  lappend options -path_delay $min_max -corner $corner
  set found [find_timing_paths {*}$options -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  set path [lindex $found 0]
  if {[llength $found] == 0 || ![string is double -strict [get_property $path slack]]
      || abs([get_property $path slack]) >= 1e20} {
    puts $report [format "%-18s %-3s %-5s none" $label $corner $check]
    return
  }
  set start [get_property $path startpoint]
  set end   [get_property $path endpoint]
  set failing [llength [find_timing_paths {*}$options -group_path_count 100000 \
                          -endpoint_path_count 1 -slack_max 0]]
  puts $report [format "%-18s %-3s %-5s worst_slack %.2f failing_endpoints %d from %s %s to %s %s" \
    $label $corner $check [get_property $path slack] $failing \
    [unit_name $start] [get_full_name $start] [unit_name $end] [get_full_name $end]]
  set out [open $paths a]
  puts $out "==== $label $corner $check"
  close $out
  report_checks {*}$options -group_path_count 1 -digits 1 -fields {fanout cap slew} >> $paths
}

puts $report "units_missing [llength $UNITS_MISSING] $UNITS_MISSING"
puts $report "unit_instances [dict size $unit_of] boundary_pins [llength $boundary]"
puts $report "unannotated_drivers $unannotated with_loads $unannotated_loaded"

# Every path, every path through a port of a unit, and those of the second
# that run from a register to a register
set launch  [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach corner $corners {
  foreach check {setup hold} {
    worst block $corner $check {}
    worst crossing $corner $check [list -through $boundary]
    worst crossing_reg $corner $check [list -from $launch -through $boundary -to $capture]
  }
}

# -----------------------------------------------------------------------------
# Crossings with logic on both sides
# -----------------------------------------------------------------------------
# Each crossing from any start, and again from registers alone, because the
# reset input runs through some of them. The receiving pins alone are named,
# because their nets have no other driver, and two -through lists on one net
# find no path.
set examples {
  penable_seq       {-from i_penable -through u_seq/i_cfg*}
  set_ahead_cdr     {-through u_cdr/i_set_ahead*}
  restart_adapt     {-through u_adapt/i_cfg*}
  residue_corr      {-through u_corr/i_res_*}
  set_ahead_cdr_reg {-from registers -through u_cdr/i_set_ahead*}
  restart_adapt_reg {-from registers -through u_adapt/i_cfg*}
  residue_corr_reg  {-from registers -through u_corr/i_res_*}
}
foreach {label patterns} $examples {
  set options {}
  foreach {option pattern} $patterns {
    if {$pattern eq "registers"} {
      set objects $launch
    } else {
      set objects [get_pins -quiet $pattern]
    }
    if {[llength $objects] == 0} {
      set objects [get_ports -quiet $pattern]
    }
    if {[llength $objects] == 0} {
      puts $report [format "%-18s no pins %s" $label $pattern]
      set options {}
      break
    }
    lappend options $option $objects
  }
  if {[llength $options] == 0} {
    continue
  }
  foreach corner $corners {
    foreach check {setup hold} {
      worst $label $corner $check $options
    }
  }
}

# -----------------------------------------------------------------------------
# Set and clear pins
# -----------------------------------------------------------------------------
puts $report [async_pins_line]

# -----------------------------------------------------------------------------
# Constraint gaps
# -----------------------------------------------------------------------------
set setup_file [file join $cross_dir check_setup.rpt]
puts $report [check_setup_line $setup_file]

close $report
