# =============================================================================
# gbk_top.sdc : timing constraints of Grosbeak-RXDSP, before placement
# =============================================================================
# Units are those of the first Liberty file read (ASAP7: ps).
#
# One clock: the lane's word clock, 53.125 GBd / 128 symbols per word
# = 415.0390625 MHz, 2409.4 ps, rounded down to 2409 ps (the tighter side).
#
# Port budget. Every data port is launched or captured by a register of the
# same clock just outside the block (ADC capture flops, PCS, trim and PI
# registers, APB bridge). The block keeps 60% of the period for its own
# first and last stage, and the neighbour gets 40% for its clock-to-q and
# the wire across the lane. The -min figures are 0: the neighbour may launch
# at the clock edge with no wire delay, the earliest arrival a hold check
# has to allow for (synthesis does not time hold; layout does).
# i_rst_n gets the same budget, on an ideal net (below).

set PERIOD        2409.0
set IN_MAX_SHARE  0.40
set OUT_MAX_SHARE 0.40
set IN_MIN        0.0
set OUT_MIN       0.0

create_clock -name i_clk -period $PERIOD [get_ports i_clk]

# Layout margin: synthesis keeps none of its own; 5% of the period covers
# clock-tree skew and jitter that the estimate before placement leaves out.
# GBK_SYNTH_MARGIN (ps, from the environment, 0 when unset) adds to it while
# full-width synthesis builds the netlist, which is then timed without it.
# Synthesis spends every picosecond it is not told to keep on area, and two
# runs of the same RTL differ by about 100 ps, so the netlist is built with
# time in hand. Layout never sets it.
set SYNTH_MARGIN [expr {[info exists ::env(GBK_SYNTH_MARGIN)] ? $::env(GBK_SYNTH_MARGIN) : 0}]
set_clock_uncertainty -setup [expr {0.05 * $PERIOD + $SYNTH_MARGIN}] [get_clocks i_clk]

# Data inputs: every input but the clock and the reset (at the top level the
# ADC word and the APB request). The ports are taken by direction, not by
# name, so that a unit laid out as its own top gets a -min and a -max delay
# on each of its ports from this same file.
set DATA_IN [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -clock i_clk -max [expr {$IN_MAX_SHARE * $PERIOD}] $DATA_IN
set_input_delay -clock i_clk -min $IN_MIN $DATA_IN

# Data outputs: every output (at the top level the trims, PI code, PCS
# symbols, APB response and interrupt).
set DATA_OUT [all_outputs]
set_output_delay -clock i_clk -max [expr {$OUT_MAX_SHARE * $PERIOD}] $DATA_OUT
set_output_delay -clock i_clk -min $OUT_MIN $DATA_OUT

# Ports next to flip-flops. A unit laid out as its own top reads the file
# named by GBK_PORT_BUDGET, which pnr/port_budget.py derives from the
# elaborated block: REG_IN holds the inputs that a flip-flop of the block
# drives through wires alone, and REG_OUT the outputs that only data pins of
# flip-flops without enable or synchronous reset read. Outside the unit an
# output of REG_OUT holds a wire and a setup time, so it gets 10% of the
# period. An input of REG_IN waits for the launching unit's clock tree as
# well as for a clock-to-q (about 135 ps at the slow corner, with the
# inverter after the QN-only flops) and a wire: on one assembled block the
# FFE's MLSE samples reached the first cells of the MLSE trees and front
# 277 to 410 ps after the ideal edge, so such an input gets 20%.
# Whole-block synthesis and layout do not set the variable, and their port
# delays stay as above.
set REG_IN_MAX_SHARE  0.20
set REG_OUT_MAX_SHARE 0.10
set REG_IN  {}
set REG_OUT {}
if {[info exists ::env(GBK_PORT_BUDGET)]} {
  source $::env(GBK_PORT_BUDGET)
}
if {[llength $REG_IN] > 0} {
  set_input_delay -clock i_clk -max [expr {$REG_IN_MAX_SHARE * $PERIOD}] [get_ports $REG_IN]
}
if {[llength $REG_OUT] > 0} {
  set_output_delay -clock i_clk -max [expr {$REG_OUT_MAX_SHARE * $PERIOD}] [get_ports $REG_OUT]
}

# Reset input
# i_rst_n qualifies APB writes and drives the synchronous resets, so its
# paths are timed like those of a data input, and its clear of PREADY by the
# recovery check. The net itself is ideal (no load, wire or slew) because it
# has no buffers before placement, and every cell after it is timed. Layout
# takes an ideal network as an ordinary net, so there the reset is timed as
# placed and buffered. The arc through the clear pin of PREADY stays
# untimed, because timing it would time every reader of PREADY from the
# reset edge.
set_input_delay -clock i_clk -max [expr {$IN_MAX_SHARE * $PERIOD}] [get_ports i_rst_n]
set_input_delay -clock i_clk -min $IN_MIN [get_ports i_rst_n]
set_ideal_network [get_ports i_rst_n]
