# =============================================================================
# synth.tcl : gatesyn synthesis and timing reports
# =============================================================================
# gatesyn tools/synth.tcl key=value ...   (tools/tools.mk gives every key)

array set opt {params "" dont_use "" units "" margin 0 netlist "" listed 500}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> k v]} { error "bad word '$word'" }
  set opt($k) $v
}
foreach k {top filelist sdc out libs threads} {
  if {![info exists opt($k)]} { error "missing $k=" }
}
set out $opt(out)

# -----------------------------------------------------------------------------
# Reading the design
# -----------------------------------------------------------------------------

# Files of a .f list: one or more a line, // and # comments, nested -f.
proc read_list {path} {
  set files {}
  set incs {}
  set fh [open $path r]
  set text [read $fh]
  close $fh
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach w [regexp -all -inline {\S+} $line] { lappend words $w }
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set w [lindex $words $i]
    if {$w eq "-f"} {
      incr i
      lassign [read_list [lindex $words $i]] f2 i2
      lappend files {*}$f2
      lappend incs {*}$i2
    } elseif {[regexp {^\+incdir\+(.*?)\+?$} $w -> d]} {
      lappend incs $d
    } else {
      lappend files $w
    }
  }
  return [list $files $incs]
}

foreach lib $opt(libs) { read_liberty $lib }
if {$opt(dont_use) ne ""} { set_dont_use $opt(dont_use) }
set_thread_count $opt(threads)

if {$opt(netlist) eq ""} {
  lassign [read_list $opt(filelist)] files incs
  set rtl_args [list -top $opt(top)]
  foreach d $incs { lappend rtl_args -include $d }
  foreach p [split $opt(params) ","] {
    if {$p ne ""} { lappend rtl_args -parameter $p }
  }
  read_rtl {*}$rtl_args {*}$files

  # Registers keep the polarity of the source, so that eqcheck can pair them.
  set_design_rules -same_polarity
  set_reset_inputs i_rst_n
  set ::env(GBK_SYNTH_MARGIN) $opt(margin)
  read_sdc $opt(sdc)

  # removed.txt: why register bits of the RTL have no flip-flop (constant, equal, unread).
  synthesize -removed $out/removed.txt

  # The netlist is timed at the constraints as written, without the margin.
  unset ::env(GBK_SYNTH_MARGIN)
  read_sdc $opt(sdc)
} else {
  # A netlist of an earlier run, timed again. The layout estimate needs
  # synthesis, so estimate.txt stays as that run left it.
  read_verilog $opt(netlist)
  link_design -as_written $opt(top)
  read_sdc $opt(sdc)
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results                > $out/results.txt
report_cell_usage             > $out/cells.txt
report_checks                 > $out/worst_path.txt
report_checks -path_count 1000000 -slack_max $opt(listed) -format end > $out/endpoints_listed.txt
if {$opt(netlist) eq ""} {
  report_estimate -path_count 4 > $out/estimate.txt
  write_netlist $out/$opt(top).v
}

proc read_text {file} {
  set fh [open $file r]
  set text [read $fh]
  close $fh
  return $text
}

# Paths of a report_checks report: endpoint -> {start slack levels}.
# Levels count every cell after the launching register, buffers and
# inverters included.
proc paths_of {file} {
  set paths [dict create]
  set end ""
  foreach line [split [read_text $file] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> end slack]} {
      set start ""
      set levels 0
      continue
    }
    if {$end eq ""} { continue }
    if {[regexp {^Startpoint (\S+)} $line -> start]} {
      regsub {,$} $start {} start
      continue
    }
    if {[regexp {\s(\S+) -> \S+ \(\S+\)} $line -> from]} {
      if {$from ne $start} { incr levels }
      continue
    }
    if {[regexp {^\s+-?[0-9.]+\s+slack} $line]} {
      dict set paths $end [list $start $slack $levels]
      set end ""
    }
  }
  return $paths
}

# Unit of a pin or port name: the longest unit that prefixes it, "port" for
# a port of the top, "top" for a cell of the top itself.
proc unit_of {name units} {
  set best ""
  foreach u $units {
    if {[string first "$u." $name] == 0 && [string length $u] > [string length $best]} {
      set best $u
    }
  }
  if {$best ne ""} { return $best }
  if {[string first / $name] < 0} { return port }
  return top
}

# Pin or port of a name as reports print it, brackets taken literally.
proc pin_or_port {name} {
  set pattern [string map {[ \\[ ] \\]} $name]
  if {[string first / $name] < 0} { return [get_ports $pattern] }
  return [get_pins $pattern]
}

# -----------------------------------------------------------------------------
# Worst path of each unit
# -----------------------------------------------------------------------------
# Endpoints are listed worst first, one path each, down to the listed slack.
# The first endpoint of a unit is its worst path in; the first whose start
# lies in the unit is its worst path out, among the listed paths.

array set worst_in {}
array set worst_out {}
set listed 0
foreach line [split [read_text $out/endpoints_listed.txt] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} { continue }
  incr listed
  set u_end [unit_of $end $opt(units)]
  set u_start [unit_of $start $opt(units)]
  if {![info exists worst_in($u_end)]} { set worst_in($u_end) [list $start $end] }
  if {![info exists worst_out($u_start)]} { set worst_out($u_start) [list $start $end] }
}

# One report of the full paths to every endpoint that the table names,
# because each report_checks times the whole design again.
set ends {}
foreach table {worst_in worst_out} {
  foreach {u path} [array get $table] {
    if {[lsearch -exact $ends [lindex $path 1]] < 0} { lappend ends [lindex $path 1] }
  }
}
set paths [dict create]
if {[llength $ends] > 0} {
  set objects {}
  foreach end $ends { lappend objects {*}[pin_or_port $end] }
  report_checks -to $objects -path_count [llength $ends] > $out/unit_paths.txt
  set paths [paths_of $out/unit_paths.txt]
}

set rows {}
foreach u [concat $opt(units) top port] {
  foreach {way table} {in worst_in out worst_out} {
    if {![info exists ${table}($u)]} {
      lappend rows [format "%-20s %-3s none below %s ps" $u $way $opt(listed)]
      continue
    }
    lassign [set ${table}($u)] start end
    if {![dict exists $paths $end]} {
      lappend rows [format "%-20s %-3s no full path to %s in unit_paths.txt" $u $way $end]
      continue
    }
    lassign [dict get $paths $end] start slack levels
    lappend rows [format "%-20s %-3s %9.1f %6d  %s -> %s" $u $way $slack $levels $start $end]
  }
}

# -----------------------------------------------------------------------------
# Output ports and their drivers
# -----------------------------------------------------------------------------
# Every output of the top must come from a flip-flop, through at most the
# buffers and inverters that synthesis or layout may add.

set flops {}
foreach cell [all_registers -cells] { dict set flops [get_full_name $cell] 1 }

proc output_source {port flops} {
  set net [get_nets -quiet -of_objects $port]
  for {set hop 0} {$hop < 16} {incr hop} {
    if {[llength $net] == 0} { return "no net" }
    set driver ""
    foreach pin [get_pins -quiet -of_objects $net] {
      if {[get_property $pin direction] eq "output"} { set driver $pin }
    }
    if {$driver eq ""} { return "an input port or nothing" }
    set cell [$driver instance]
    set name [get_full_name $cell]
    if {[dict exists $flops $name]} { return flop }
    set type [get_property $cell ref_name]
    if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} {
      return "$type $name"
    }
    set inputs [get_pins -quiet -of_objects $cell -filter "direction == input"]
    if {[llength $inputs] != 1} { return "$type $name" }
    set net [[lindex $inputs 0] net]
  }
  return "a chain of more than 16 buffers"
}

set outputs 0
set bad_bits {}
array set bad_bus {}
set fh [open $out/output_sources.txt w]
foreach port [all_outputs] {
  incr outputs
  set name [get_full_name $port]
  set source [output_source $port $flops]
  puts $fh [format "%-28s %s" $name $source]
  if {$source ne "flop"} {
    lappend bad_bits $name
    regsub {\[[0-9]+\]$} $name {} bus
    lappend bad_bus($bus) $source
  }
}
close $fh

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set res [read_text $out/results.txt]
regexp {cells\s+(\d+)} $res -> cells
regexp {area\s+([0-9.]+)} $res -> area
regexp {worst slack\s+(\S+)} $res -> wns

# Worst slack by the layout estimate: the least of the paths listed.
set est none
if {[file exists $out/estimate.txt]} {
  foreach {all s} [regexp -all -inline {slack (-?[0-9.]+)} [read_text $out/estimate.txt]] {
    if {$est eq "none" || $s < $est} { set est $s }
  }
}

set sum [open $out/summary.txt w]
puts $sum "top           $opt(top) ($opt(params))"
puts $sum "cells         $cells"
puts $sum "area_um2      $area"
puts $sum "worst_slack   $wns ps (ideal clock, wires by fan-out, the SDC as written)"
# report_estimate gives the figures that FLOW-040 rests on, taken while the
# margin is in the clock uncertainty. The margin enters every required time
# there and nowhere else, so the constraints as written add it back.
if {$est eq "none"} {
  set est_written none
} else {
  set est_written [format %.3f [expr {$est + $opt(margin)}]]
}
puts $sum "estimate      $est_written ps (layout estimate of wires, clock tree and port buffers, the SDC as written)"
puts $sum "estimate_built $est ps (the same paths with the margin in the clock uncertainty, estimate.txt)"
puts $sum "margin        $opt(margin) ps kept in hand while the netlist was built"
puts $sum "note          FLOW-040 in the log is taken while the margin is in force"
if {[llength $bad_bits] == 0} {
  puts $sum "outputs       all $outputs output bits from a flip-flop"
} else {
  puts $sum "outputs       [llength $bad_bits] of $outputs output bits not from a flip-flop (output_sources.txt)"
  foreach bus [lsort [array names bad_bus]] {
    puts $sum [format "not_from_flop %-20s %4d bits, such as %s" $bus \
      [llength $bad_bus($bus)] [lindex $bad_bus($bus) 0]]
  }
}
puts $sum "endpoints     $listed below $opt(listed) ps (endpoints_listed.txt)"
puts $sum [format "path %-20s %-3s %9s %6s  %s" unit way slack levels "start -> end"]
foreach row $rows { puts $sum "path $row" }
close $sum
