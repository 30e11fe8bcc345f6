# =============================================================================
# pre_cts.tcl : hooks run before clock tree synthesis
# =============================================================================

source [file join [file dirname [info script]] reset_timing.tcl]
source [file join [file dirname [info script]] hold_repair.tcl]
