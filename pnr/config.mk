# =============================================================================
# config.mk : layout settings of gbk_top and its units, 16 symbols
# =============================================================================

export DESIGN_NAME     = gbk_top
export DESIGN_NICKNAME = gbk_top_s16
export PLATFORM        = asap7

# Constraints
export SDC_FILE        = $(abspath $(dir $(DESIGN_CONFIG))../syn/gbk_top.sdc)

# Corners
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Pins on every track of the die edge. A unit laid out as its own top can
# have more ports than every second track holds (a tree of the MLSE has
# 8,856 at 16 symbols).
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold repair
# Each of the MLSE tree's 3,584 branch-metric inputs loads a flip-flop
# directly. With a -min input delay of 0 against the latency of the clock
# tree, these paths take some 46,000 hold buffers, past the default limit of
# 20 % of the cell count.
export HOLD_MAX_BUFFER_PERCENT = 40

# Hooks
export PRE_CTS_TCL           = $(abspath $(dir $(DESIGN_CONFIG))pre_cts.tcl)
export PRE_GLOBAL_ROUTE_TCL  = $(abspath $(dir $(DESIGN_CONFIG))hold_repair.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))corner_report.tcl)
