# ============================================================================
# pins.tcl : Pin placement check on the floorplan
# ============================================================================

# The same pin placement as the flow's step after global placement, run on
# the floorplan so that a die too small for the pins shows without placing
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V) \
  {*}[env_var_or_empty PLACE_PINS_ARGS]

# Pins, die width and height in um, and utilization of the core in %
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
  }
}
set result [open $::env(RESULTS_DIR)/pins w]
puts $result [format "%d %.1f %.1f %.1f" [llength [$block getBTerms]] \
  [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}] \
  [expr {100.0 * $area / (double([$core dx]) * [$core dy])}]]
close $result
