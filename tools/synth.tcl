# =============================================================================
# synth.tcl : gatesyn synthesis of Grosbeak-RXDSP, run by `make synth`
# =============================================================================
# gatesyn tools/synth.tcl key=value ...   (tools/tools.mk gives every key)
#   top      top module                 filelist  .f file, paths from the cwd
#   sdc      constraints                out       folder for netlist and reports
#   libs     Liberty files, in order    dont_use  cell patterns not to use
#   threads  thread count               params    NAME=VALUE,... for the top
#   units    instances whose worst paths are reported apart
#   margin   ps kept in hand while the netlist is built (GBK_SYNTH_MARGIN
#            of the SDC); every report times the SDC as written
# Nothing here is a pass/fail decision: tools/tools.mk reads the log.

array set opt {params "" dont_use "" units "" margin 0}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> k v]} { error "bad word '$word'" }
  set opt($k) $v
}
foreach k {top filelist sdc out libs threads} {
  if {![info exists opt($k)]} { error "missing $k=" }
}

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
set_thread_count $opt(threads)
set ::env(GBK_SYNTH_MARGIN) $opt(margin)
read_sdc $opt(sdc)

# removed.txt: why register bits of the RTL have no flip-flop (constant, equal, unread).
synthesize -removed $opt(out)/removed.txt

# Reports at the constraints as written, without the margin
unset ::env(GBK_SYNTH_MARGIN)
read_sdc $opt(sdc)

set out $opt(out)
report_results              > $out/results.txt
report_cell_usage           > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -format end > $out/worst_endpoints.txt
report_checks               > $out/worst_path.txt
write_netlist $out/$opt(top).v

# Worst slack of a report file written by report_checks, or "none".
proc slack_of {file} {
  set fh [open $file r]
  set text [read $fh]
  close $fh
  if {[regexp {(-?[0-9.]+)\s+slack} $text -> s]} { return $s }
  if {[regexp {slack (-?[0-9.]+)} $text -> s]} { return $s }
  return none
}

set fh [open $out/results.txt r]
set res [read $fh]
close $fh
regexp {cells\s+(\d+)} $res -> cells
regexp {area\s+([0-9.]+)} $res -> area
regexp {worst slack\s+(\S+)} $res -> wns

# Worst slack by the layout estimate at the SDC as written: the least of the
# paths that report_estimate lists, or none.
set fh [open $out/estimate.txt r]
set est none
foreach {all s} [regexp -all -inline {slack (-?[0-9.]+)} [read $fh]] {
  if {$est eq "none" || $s < $est} { set est $s }
}
close $fh

set sum [open $out/summary.txt w]
puts $sum "top           $opt(top) ($opt(params))"
puts $sum "cells         $cells"
puts $sum "area_um2      $area"
puts $sum "worst_slack   $wns ps (ideal clock, wires by fan-out, the SDC as written)"
puts $sum "estimate      $est ps (layout estimate of wires, clock tree and port buffers, the SDC as written)"
puts $sum "margin        $opt(margin) ps kept in hand while the netlist was built"
puts $sum "note          FLOW-040 in the log is taken while the margin is in force"
foreach u $opt(units) {
  set regs [get_cells -quiet "$u.*"]
  if {[llength $regs] == 0} {
    puts $sum [format "%-13s no registers found" $u]
    continue
  }
  # Worst path inside the unit, worst ending in it, worst starting in it.
  report_checks -from $regs -to $regs > $out/path_${u}_within.txt
  report_checks -to $regs             > $out/path_${u}_in.txt
  report_checks -from $regs           > $out/path_${u}_out.txt
  puts $sum [format "%-13s within %s ps, into %s ps, out of %s ps (path_%s_*.txt)" $u \
    [slack_of $out/path_${u}_within.txt] [slack_of $out/path_${u}_in.txt] \
    [slack_of $out/path_${u}_out.txt] $u]
}
close $sum
