# =============================================================================
# gbk_top_reset.sdc : reset input delays for layout after placement
# =============================================================================
# Read on top of gbk_top.sdc before clock tree synthesis. Placement has
# buffered i_rst_n by then, so the cut of gbk_top.sdc is taken back and the
# reset gets the same port budget as the data inputs. From here on the
# synchronous resets are timed as data, and the asynchronous clear of PREADY
# by its recovery and removal checks.

set PERIOD       [get_property [get_clocks i_clk] period]
set IN_MAX_SHARE 0.40
set IN_MIN       0.0

# Reason: the cut only holds while the reset is unbuffered (see gbk_top.sdc).
unset_path_exceptions -from [get_ports i_rst_n]

set_input_delay -clock i_clk -max [expr {$IN_MAX_SHARE * $PERIOD}] [get_ports i_rst_n]
set_input_delay -clock i_clk -min $IN_MIN [get_ports i_rst_n]
