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
set unit_spef {}
set boundary {}
foreach cell [get_cells *] {
  set box [get_property $cell ref_name]
  if {![dict exists $UNIT_PARASITICS $box]} {
    continue
  }
  lassign [dict get $UNIT_PARASITICS $box] unit spef
  set instance [get_full_name $cell]
  dict set unit_of $instance $unit
  dict set unit_spef $instance $spef
  foreach pin [get_pins -of_objects $cell] {
    if {[get_name $pin] ni {i_clk}} {
      lappend boundary $pin
    }
  }
}

# Unit instances, and what each net of the top meets
proc write_connections {path unit_spef} {
  set out [open $path w]
  dict for {instance spef} $unit_spef {
    puts $out "instance\t$instance\t$spef"
  }
  foreach net [get_nets *] {
    puts $out "net\t[get_full_name $net]"
    foreach pin [get_pins -quiet -of_objects $net] {
      set cell [get_property $pin instance]
      if {[get_property $pin is_hierarchical]} {
        if {![dict exists $unit_spef [get_full_name $cell]]} {
          error "[get_full_name $pin] is a pin of [get_full_name $cell], which is no unit"
        }
        puts $out "unit\t[get_full_name $cell]\t[get_property $pin name]"
      } else {
        puts $out "cell\t[get_full_name $pin]\t[get_property $pin direction]\t[get_property $cell ref_name]"
      }
    }
    foreach port [get_ports -quiet -of_objects $net] {
      puts $out "port\t[get_full_name $port]\t[get_property $port direction]"
    }
  }
  close $out
}

# A port net of a unit, read under its instance, is the top's net that the
# port meets, and the files of all units on that net would each add a
# network of their own, none joined to the driver. So the units' files are
# read without their port nets, and those nets come from one file of the
# top, in which the ports on each net of the top are joined.
set connections [file join $cross_dir connections.txt]
write_connections $connections $unit_spef
exec $::env(PYTHON) [file join $repo pnr cross_parasitics.py] --connections $connections \
  --design gbk_top --out [file join $cross_dir parasitics] >@ stdout 2>@ stderr
source [file join $cross_dir parasitics parasitics.tcl]
dict for {instance copy} $UNIT_SPEF_COPIES {
  read_spef -path $instance $copy
}
read_spef $TOP_SPEF

# Drivers whose nets have no parasitics, or parasitics that miss a load. A
# driver without parasitics passes only where its net reaches no other pin
# (an unused adder output, say), and one whose name is not found is counted
# as loaded.
set annotation_file [file join $cross_dir parasitics annotation.rpt]
report_parasitic_annotation -report_unannotated > $annotation_file
set file [open $annotation_file]
set annotation [split [read $file] \n]
close $file
set counts {unannotated none partial none}
set listed {unannotated {} partial {}}
set kind ""
foreach line $annotation {
  if {[regexp {^Found (\d+) (partially )?unannotated} $line -> count partially]} {
    set kind [expr {$partially eq "" ? "unannotated" : "partial"}]
    dict set counts $kind $count
    continue
  }
  if {$kind ne "" && [string trim $line] ne ""} {
    dict lappend listed $kind [string trim $line]
  }
}
set loaded 0
foreach name [dict get $listed unannotated] {
  set object [get_pins -quiet $name]
  if {$object eq ""} {
    set object [get_ports -quiet $name]
  }
  if {$object eq ""} {
    incr loaded
    continue
  }
  set net [get_nets -quiet -of_objects $object]
  if {$net ne "" && [llength [get_pins -of_objects $net]] + [llength [get_ports -quiet -of_objects $net]] > 1} {
    incr loaded
  }
}
set annotation_line [format "parasitics unannotated_drivers %s with_loads %d partial_drivers %s" \
  [dict get $counts unannotated] $loaded [dict get $counts partial]]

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
puts $report $annotation_line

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
