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
# 4,604 at 16 symbols). pnr/floorplan.tcl reads the pin layers to enlarge
# the core of a unit whose pins the edge would not hold.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export UNIT_PIN_LAYERS = $(IO_PLACER_H) $(IO_PLACER_V)

# Hold repair
# An input that loads a flip-flop directly is held against the unit's whole
# clock tree latency, because its -min delay of 0 is taken from the ideal
# edge. The alignment unit's sample inputs take some 300 hold buffers that
# way, about 42 % of its cells before the repair, past the default limit of
# 20 %, and each MLSE tree some 20,000 to 24,000. With a limit given,
# reaching it stops the step, so it is set well above the largest share.
export HOLD_MAX_BUFFER_PERCENT = 60

# Hooks
export PRE_FLOORPLAN_TCL     = $(abspath $(dir $(DESIGN_CONFIG))floorplan.tcl)
export PRE_CTS_TCL           = $(abspath $(dir $(DESIGN_CONFIG))pre_cts.tcl)
export PRE_GLOBAL_ROUTE_TCL  = $(abspath $(dir $(DESIGN_CONFIG))hold_repair.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))corner_report.tcl)
