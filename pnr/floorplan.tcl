# =============================================================================
# floorplan.tcl : core size that holds every pin of a unit
# =============================================================================

# A unit laid out as its own top can have more pins than the die edge holds
# at CORE_UTILIZATION. Such a unit gets a core just large enough for its pins
# to take four fifths of the edge tracks, to leave the router some tracks
# between them. Every other unit keeps CORE_UTILIZATION. Pins go on every track (PLACE_PINS_ARGS).
set pin_share 0.8

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set dbu   [$tech getDbUnitsPerMicron]
set pins  [llength [$block getBTerms]]

# Pin pitch
if {![info exists ::env(UNIT_PIN_LAYERS)] || [llength $::env(UNIT_PIN_LAYERS)] == 0} {
  error "floorplan: UNIT_PIN_LAYERS is not set"
}
set pitch 0.0
foreach name $::env(UNIT_PIN_LAYERS) {
  set layer [$tech findLayer $name]
  if {$layer eq "NULL"} {
    error "floorplan: no layer $name"
  }
  set pitch [expr {max($pitch, double([$layer getPitch]) / $dbu)}]
}

# Cell area
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# Core edge that the pins need, and the utilization that gives it
set ratio $::env(CORE_ASPECT_RATIO)
set edge  [expr {$pins * $pitch / $pin_share - 8.0 * $::env(CORE_MARGIN)}]
if {$edge > 0} {
  set width [expr {$edge / (2.0 * (1.0 + $ratio))}]
  set limit [expr {floor(1000.0 * $cell_area / ($width * $width * $ratio)) / 10.0}]
  if {$limit < $::env(CORE_UTILIZATION)} {
    puts [format "floorplan: %d pins need a core edge of %.1f um, CORE_UTILIZATION %.1f in place of %s" \
            $pins $edge $limit $::env(CORE_UTILIZATION)]
    set ::env(CORE_UTILIZATION) $limit
  }
}
