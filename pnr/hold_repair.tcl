# =============================================================================
# hold_repair.tcl : buffer limit of hold repair
# =============================================================================

# The flow passes no buffer limit to repair_timing, so its calls are wrapped
# here to add one. The wrapper is set up once, whichever hook sources it first.
if {[info exists ::env(HOLD_MAX_BUFFER_PERCENT)] && [info procs repair_timing_flow] eq ""} {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper {args} {
    repair_timing_flow {*}$args -max_buffer_percent $::env(HOLD_MAX_BUFFER_PERCENT)
  }
}
