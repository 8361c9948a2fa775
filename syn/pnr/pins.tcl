# ============================================================================
# pins.tcl : Pin placement check on the floorplan
# ============================================================================

# The same pin placement as the flow's step after global placement, run on
# the floorplan so that a die too small for the pins shows without placing
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V) \
  {*}[env_var_or_empty PLACE_PINS_ARGS]

set block [ord::get_db_block]
set die [$block getDieArea]
set micron [$block getDbUnitsPerMicron]
set result [open $::env(RESULTS_DIR)/pins w]
puts $result [format "%d %.1f %.1f" [llength [$block getBTerms]] \
  [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}]]
close $result
