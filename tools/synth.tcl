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

# Unit of a pin or port name: the longest unit that prefixes it (flattened
# with a dot, or a kept instance with a slash), "port" for
# a port of the top, "top" for a cell of the top itself.
proc unit_of {name units} {
  set best ""
  foreach u $units {
    set next [string index $name [string length $u]]
    if {[string first $u $name] == 0 && ($next eq "." || $next eq "/")
        && [string length $u] > [string length $best]} {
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
set listed_unparsed {}
foreach line [split [read_text $out/endpoints_listed.txt] "\n"] {
  if {[string trim $line] eq ""} { continue }
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} {
    lappend listed_unparsed $line
    continue
  }
  incr listed
  set u_end [unit_of $end $opt(units)]
  set u_start [unit_of $start $opt(units)]
  if {![info exists worst_in($u_end)]} { set worst_in($u_end) [list $start $end] }
  if {![info exists worst_out($u_start)]} { set worst_out($u_start) [list $start $end] }
}

# Units of this build: those with a register. A build without the MLSE or
# the monitor has no cell of that unit, and its row says so.
array set present {}
set missing $opt(units)
foreach cell [all_registers -cells] {
  if {[llength $missing] == 0} { break }
  set name [get_full_name $cell]
  foreach u $missing {
    set next [string index $name [string length $u]]
    if {[string first $u $name] == 0 && ($next eq "." || $next eq "/")} {
      set present($u) 1
      set missing [lsearch -all -inline -not -exact $missing $u]
    }
  }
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
    if {[lsearch -exact $opt(units) $u] >= 0 && ![info exists present($u)]} {
      lappend rows [format "%-20s %-3s not in this build" $u $way]
      set unit_row($u,$way) absent
      continue
    }
    if {![info exists ${table}($u)]} {
      lappend rows [format "%-20s %-3s none below %s ps" $u $way $opt(listed)]
      set unit_row($u,$way) none
      continue
    }
    lassign [set ${table}($u)] start end
    if {![dict exists $paths $end]} {
      lappend rows [format "%-20s %-3s no full path to %s in unit_paths.txt" $u $way $end]
      set unit_row($u,$way) missing
      continue
    }
    lassign [dict get $paths $end] start slack levels
    lappend rows [format "%-20s %-3s %9.1f %6d  %s -> %s" $u $way $slack $levels $start $end]
    set unit_row($u,$way) [list $slack $levels $start $end]
  }
}

# -----------------------------------------------------------------------------
# Paths from the reset input
# -----------------------------------------------------------------------------
# The worst path from i_rst_n of any check, and the worst into an asynchronous
# set or clear (recovery). Either is "none" if the reset reaches no such end.

proc reset_row {file} {
  set paths [paths_of $file]
  set worst ""
  dict for {end path} $paths {
    lassign $path start slack levels
    if {$worst eq "" || $slack < [lindex $worst 1]} { set worst [list $end $slack $levels $start] }
  }
  if {$worst eq ""} { return none }
  lassign $worst end slack levels start
  return [format "%9.1f %6d  %s -> %s" $slack $levels $start $end]
}

report_checks -from [get_ports i_rst_n] > $out/reset_path.txt
set reset_any [reset_row $out/reset_path.txt]
set reset_async none
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  report_checks -from [get_ports i_rst_n] -to $async_pins > $out/reset_recovery.txt
  set reset_async [reset_row $out/reset_recovery.txt]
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
# Layout estimate
# -----------------------------------------------------------------------------
# report_estimate has a section for the top and for each module built apart
# (repeated ones, such as the MLSE trees and blocks), with the latest paths
# of each kind from a port or register to a port or register. Every line
# must be one of the forms below; any other is counted as unparsed and fails
# the step.
#
# The margin is in the clock uncertainty while the estimate is taken, so a
# path between registers, or to or from a port of the top, gets the margin
# back at the constraints as written. A port of a module built apart has a
# budget that synthesis shares out across the border, which the margin need
# not move in full, so such a path is counted as built.

set est_paths {}
set est_unparsed {}
set est_lines 0
set top_section ""
if {[file exists $out/estimate.txt]} {
  set module ""
  foreach line [split [read_text $out/estimate.txt] "\n"] {
    incr est_lines
    if {[regexp {^Module (\S+): period} $line -> module]} {
      if {$top_section eq ""} { set top_section $module }
      continue
    }
    if {[regexp {^Path from (\S+) to (\S+): starts at -?[0-9.]+, arrives at -?[0-9.]+, is needed at -?[0-9.]+, slack (-?[0-9.]+)$} \
           $line -> from to slack]} {
      if {$module eq ""} {
        lappend est_unparsed $line
        continue
      }
      set kept [expr {$module ne $top_section}]
      set at_port [expr {[string first / $from] < 0 || [string first / $to] < 0}]
      if {$kept && $at_port} {
        set written $slack
        set basis "built, kept module port"
      } else {
        set written [expr {$slack + $opt(margin)}]
        set basis "margin added back"
      }
      lappend est_paths [list $module $from $to $slack $written $basis]
      continue
    }
    if {[string trim $line] eq ""} { continue }
    if {[regexp {^Figures \(ps, fF\): } $line]} { continue }
    if {[regexp {^Times count from the edge at the registers\.} $line]} { continue }
    if {[regexp {^Cells have no names here: } $line]} { continue }
    if {[regexp {^\s+arrival\s+load\s+slew\s+pins\s+cell$} $line]} { continue }
    if {[regexp {^\s+-?[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+\s+[0-9]+\s+\S+ \(.*\)$} $line]} { continue }
    if {[regexp {^Operators that were built whole} $line]} { continue }
    if {[regexp {^\s+[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+\s+[0-9]+ bits, } $line]} { continue }
    lappend est_unparsed $line
  }
  set fh [open $out/estimate_unparsed.txt w]
  foreach line $est_unparsed { puts $fh $line }
  close $fh
}

# Least of each module, and of the top's paths that end in each unit
array set est_module {}
array set est_unit {}
foreach path $est_paths {
  lassign $path module from to slack written
  if {![info exists est_module($module)] || $written < [lindex $est_module($module) 4]} {
    set est_module($module) $path
  }
  if {$module eq $top_section} {
    set u [unit_of $to $opt(units)]
    if {![info exists est_unit($u)] || $written < [lindex $est_unit($u) 4]} {
      set est_unit($u) $path
    }
  }
}
set est none
set est_written none
foreach path $est_paths {
  lassign $path module from to slack written
  if {$est eq "none" || $slack < $est} { set est $slack }
  if {$est_written eq "none" || $written < $est_written} { set est_written $written }
}
if {$est_written ne "none"} { set est_written [format %.3f $est_written] }

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set res [read_text $out/results.txt]
regexp {cells\s+(\d+)} $res -> cells
regexp {area\s+([0-9.]+)} $res -> area
regexp {worst slack\s+(\S+)} $res -> wns

# Report names without the cell suffixes of synthesis, for the tables
proc plain {name} {
  regsub {\$_[A-Z0-9_]+_} $name {} name
  regsub {/(CLK|QN|Q|D)$} $name {} name
  return $name
}

# An RST simple table of rows of cells, the header first
proc rst_table {rows} {
  set widths {}
  foreach row $rows {
    set column 0
    foreach cell $row {
      set width [string length $cell]
      if {$column >= [llength $widths]} {
        lappend widths $width
      } elseif {$width > [lindex $widths $column]} {
        lset widths $column $width
      }
      incr column
    }
  }
  set rule {}
  foreach width $widths { lappend rule [string repeat = $width] }
  set rule [join $rule "  "]
  set lines [list $rule]
  set first 1
  foreach row $rows {
    set cells {}
    set column 0
    foreach cell $row {
      lappend cells [format "%-*s" [lindex $widths $column] $cell]
      incr column
    }
    lappend lines [string trimright [join $cells "  "]]
    if {$first} { lappend lines $rule; set first 0 }
  }
  lappend lines $rule
  return [join $lines "\n"]
}

proc signed {value} { return [format %+.1f $value] }

set sum [open $out/summary.txt w]
puts $sum "top           $opt(top) ($opt(params))"
puts $sum "cells         $cells"
puts $sum "area_um2      $area"
puts $sum "worst_slack   $wns ps (ideal clock, wires by fan-out, the SDC as written)"
puts $sum "estimate      $est_written ps (least of the [llength $est_paths] paths that the layout estimate lists, the SDC as written)"
puts $sum "estimate_built $est ps (the same paths with the margin in the clock uncertainty, estimate.txt)"
puts $sum "margin        $opt(margin) ps kept in hand while the netlist was built"
puts $sum "note          FLOW-040 in the log is taken while the margin is in force"
puts $sum "estimate_lines $est_lines read, [llength $est_unparsed] unparsed (estimate_unparsed.txt)"
foreach line [lrange $est_unparsed 0 4] { puts $sum "estimate_unparsed_line $line" }
if {[llength $bad_bits] == 0} {
  puts $sum "outputs       all $outputs output bits from a flip-flop"
} else {
  puts $sum "outputs       [llength $bad_bits] of $outputs output bits not from a flip-flop (output_sources.txt)"
  foreach bus [lsort [array names bad_bus]] {
    puts $sum [format "not_from_flop %-20s %4d bits, such as %s" $bus \
      [llength $bad_bus($bus)] [lindex $bad_bus($bus) 0]]
  }
}
puts $sum "endpoints     $listed below $opt(listed) ps (endpoints_listed.txt), [llength $listed_unparsed] lines unparsed"
foreach line [lrange $listed_unparsed 0 4] { puts $sum "endpoints_unparsed_line $line" }
puts $sum "reset_path    $reset_any (reset_path.txt)"
puts $sum "reset_recovery $reset_async (reset_recovery.txt)"
puts $sum [format "path %-20s %-3s %9s %6s  %s" unit way slack levels "start -> end"]
foreach row $rows { puts $sum "path $row" }

# Every path of the estimate, for the check of each one
puts $sum [format "estimate_path %-28s %9s %9s  %s" module written built "from, to (basis)"]
foreach path $est_paths {
  lassign $path module from to slack written basis
  puts $sum [format "estimate_path %-28s %9.1f %9.1f  %s -> %s (%s)" $module $written $slack $from $to $basis]
}

# Per-unit table: the worst path ending in each unit with an ideal clock,
# and the least of the estimate's paths of the top that end in it
set table [list [list Unit "Ideal clock, ps" Levels "Start point" "End point" "Estimate, ps"]]
foreach u $opt(units) {
  set row $unit_row($u,in)
  if {[info exists est_unit($u)]} {
    set estimate [signed [lindex $est_unit($u) 4]]
  } else {
    set estimate "not listed"
  }
  switch -- $row {
    absent  { lappend table [list $u "not in this build" "" "" "" ""] }
    none    { lappend table [list $u "above +$opt(listed)" "" "" "" $estimate] }
    missing { lappend table [list $u "no full path" "" "" "" $estimate] }
    default {
      lassign $row slack levels start end
      lappend table [list $u [signed $slack] $levels "``[plain $start]``" "``[plain $end]``" $estimate]
    }
  }
}
puts $sum ""
puts $sum "Worst path ending in each unit, with an ideal clock, and the least slack"
puts $sum "of the layout estimate's paths of the top that end in the unit (the"
puts $sum "latest 4 paths of each kind, port or register to port or register, at the"
puts $sum "constraints as written):"
puts $sum ""
puts $sum [rst_table $table]

# Per-module table of the estimate
set table [list [list Module "Paths listed" "Least, ps" "As built, ps" "Start point" "End point"]]
foreach module [lsort [array names est_module]] {
  set count 0
  foreach path $est_paths { if {[lindex $path 0] eq $module} { incr count } }
  lassign $est_module($module) m from to slack written
  lappend table [list $module $count [signed $written] [signed $slack] "``[plain $from]``" "``[plain $to]``"]
}
puts $sum ""
puts $sum "Least slack of the paths that the layout estimate lists for each module, at"
puts $sum "the constraints as written (ports of kept modules as built):"
puts $sum ""
puts $sum [rst_table $table]
close $sum
