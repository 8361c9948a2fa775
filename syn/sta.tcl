# ============================================================================
# sta.tcl : Slow-corner timing report of one synthesized unit
# ============================================================================

suppress_msg 1212
foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $env(STA_DIR)/blackboxes.v
read_verilog $env(STA_DIR)/netlist.v
link_design $env(STA_TOP)
read_sdc [file dirname [info script]]/constraints.sdc

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1

# ============================================================================
# Summary lines
# ============================================================================

# A register is named by the net on its output, the closest thing to the
# RTL name that survives flattening
proc register_name {pin} {
  if {[get_property $pin is_port]} {
    return [get_full_name $pin]
  }
  foreach cell_pin [get_pins -of_objects [get_cells -of_objects $pin]] {
    if {[get_property $cell_pin direction] eq "output"} {
      return [get_full_name [get_nets -of_objects $cell_pin]]
    }
  }
}

# Worst setup paths with their depth in cells, the clock port left out
set depths {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 -endpoint_path_count 1] {
  set pins [[$path_end path] pins]
  if {[get_name [lindex $pins end]] in {clk core_clk apb_clk}} {
    set pins [lrange $pins 0 end-1]
  }
  set levels 0
  foreach pin $pins {
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  if {![get_property [lindex $pins end] is_port]} {
    incr levels -1
  }
  lappend depths $levels
  puts [format "PATH %.1f %d %s %s" [expr {[$path_end slack] * 1e12}] $levels \
    [register_name [lindex $pins end]] [register_name [lindex $pins 0]]]
}

# Black boxes count as cells without area
set area 0.0
set cells 0
foreach cell [get_cells *] {
  incr cells
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell ne "NULL"} {
    set area [expr {$area + [get_property $lib_cell area]}]
  }
}

puts [format "RESULT %d %.1f %.1f %.1f %d" $cells $area \
  [expr {[sta::worst_slack_cmd max] * 1e12}] [expr {[sta::worst_slack_cmd min] * 1e12}] \
  [lindex $depths 0]]
