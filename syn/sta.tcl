# ============================================================================
# sta.tcl : Two-corner timing report of a synthesized netlist
# ============================================================================

# Slow corner (WC) and fast corner (BC)
suppress_msg 1212
define_corners WC BC
foreach lib $env(STA_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $env(STA_FAST_LIBS) {
  read_liberty -corner BC $lib
}
foreach netlist $env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $env(STA_TOP)
read_sdc [file dirname [info script]]/constraints.sdc

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1

# ============================================================================
# Path description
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

# Named nets along a path, bit indices dropped. Clocks and the nets that
# synthesis made up (_123_) are left out.
proc path_nets {pins} {
  set names {}
  foreach pin $pins {
    if {[get_property $pin is_port]} {
      set name [get_full_name $pin]
    } else {
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      set name [get_full_name $net]
    }
    regsub {\[[0-9]+\]$} $name {} name
    if {[regexp {(^|/)(_[0-9]+_|clk|core_clk|apb_clk)$} $name]} {
      continue
    }
    if {[lindex $names end] ne $name} {
      lappend names $name
    }
  }
  return $names
}

# Pins from endpoint back to startpoint, without the clock port, which is
# not a logic level
proc path_pins {path_end} {
  set pins [[$path_end path] pins]
  if {[get_name [lindex $pins end]] in {clk core_clk apb_clk}} {
    set pins [lrange $pins 0 end-1]
  }
  return $pins
}

# ============================================================================
# Summary lines
# ============================================================================

# Worst setup paths over every clock group, with their depth in cells
set depths {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 -endpoint_path_count 1 \
                    -sort_by_slack] {
  set pins [path_pins $path_end]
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

# Every failing endpoint, worst path only
foreach {check delay} {setup max hold min} {
  foreach path_end [find_timing_paths -path_delay $delay -group_path_count 1000000 \
                      -endpoint_path_count 1 -slack_max -1e-15] {
    set pins [path_pins $path_end]
    puts [format "VIOLATION %s %.1f %s %s THROUGH %s" $check [expr {[$path_end slack] * 1e12}] \
      [register_name [lindex $pins end]] [register_name [lindex $pins 0]] \
      [join [path_nets [lreverse $pins]] " "]]
  }
}

# Leaf cells with their area, macros counted apart
set area 0.0
set cells 0
set macros 0
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell eq "NULL" || $lib_cell eq ""} {
    continue
  }
  incr cells
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[get_name $lib_cell] eq $env(STA_MACRO)} {
    incr macros
  }
}

# A netlist with no timed path of a kind reports none for that slack
proc slack_text {delay corner} {
  set slack [sta::worst_slack_scene [sta::find_scene $corner] $delay]
  if {abs($slack) > 1.0} {
    return none
  }
  return [format %.1f [expr {$slack * 1e12}]]
}

if {![llength $depths]} {
  set depths none
}
puts [format "RESULT %d %d %.1f %s %s %s %s %s" $cells $macros $area [slack_text max WC] \
  [slack_text min WC] [slack_text max BC] [slack_text min BC] [lindex $depths 0]]
