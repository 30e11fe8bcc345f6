# =============================================================================
# reset_timing.tcl : time the reset input from clock tree synthesis on
# =============================================================================

read_sdc [file join [file dirname [info script]] .. syn gbk_top_reset.sdc]
