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

# Worst setup path at each corner, as a WORST line with the corner, slack
# and the start and end registers
foreach corner {WC BC} {
  set path_ends [find_timing_paths -path_delay max -scene $corner -group_path_count 1 \
                   -endpoint_path_count 1 -sort_by_slack]
  if {[llength $path_ends]} {
    set pins [path_pins [lindex $path_ends 0]]
    puts [format "WORST %s %.1f %s %s" $corner [expr {[[lindex $path_ends 0] slack] * 1e12}] \
      [register_name [lindex $pins end]] [register_name [lindex $pins 0]]]
  }
}

# ============================================================================
# Feedthroughs
# ============================================================================

# A path from an input port to an output port has the period less both
# port delays. The FEEDTHROUGH line gives the number of such endpoints,
# their worst setup slack at the slow and at the fast corner, or none, and
# the number that miss. Each of these is listed as a FEEDTHROUGH_VIOLATION
# line with the start and end of its worst path.
set through_count 0
set through_slack {}
foreach corner {WC BC} {
  set path_ends [find_timing_paths -path_delay max -scene $corner -from [all_inputs -no_clocks] \
                   -to [all_outputs] -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  set through_count [expr {max($through_count, [llength $path_ends])}]
  if {[llength $path_ends]} {
    lappend through_slack [format %.1f [expr {[[lindex $path_ends 0] slack] * 1e12}]]
  } else {
    lappend through_slack none
  }
}
set through_misses [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
                      -to [all_outputs] -group_path_count 1000000 -endpoint_path_count 1 -slack_max -1e-15]
foreach path_end $through_misses {
  set pins [path_pins $path_end]
  puts [format "FEEDTHROUGH_VIOLATION %.1f %s %s" [expr {[$path_end slack] * 1e12}] \
    [get_full_name [lindex $pins end]] [get_full_name [lindex $pins 0]]]
}
puts [format "FEEDTHROUGH %d %s %s %d" $through_count {*}$through_slack [llength $through_misses]]

# ============================================================================
# Macro pins
# ============================================================================

# The macro's hold time (50 ps) is longer than a flop's clock-to-output at
# the fast corner, so with ideal clocks every path into a macro pin that has
# no logic misses hold there. Layout repairs these paths with hold buffers
# after the clock tree is built, so they are counted apart from the other
# endpoints and listed as MACRO_HOLD lines.
set macro_pins {}
set other_ends [all_outputs]
foreach pin [all_registers -data_pins] {
  if {[get_property [get_cells -of_objects $pin] ref_name] eq $env(STA_MACRO)} {
    lappend macro_pins $pin
  } else {
    lappend other_ends $pin
  }
}

# Leaf cells with their area, macros counted apart, and the ENA and SE
# pins of the ICG cells
set area 0.0
set cells 0
set macros 0
set gate_pins {}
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
  if {[string match ICG* [get_name $lib_cell]]} {
    foreach name {ENA SE} {
      lappend gate_pins [get_pins [get_full_name $cell]/$name]
    }
  }
}

# The clock gating hold of ENA and SE is checked with the flop hold, so a
# miss there shows in the hold columns and fails the run
set gate_names {}
foreach pin $gate_pins {
  dict set gate_names [get_full_name $pin] 1
}
lappend other_ends {*}$gate_pins

# Every failing endpoint, worst path only
foreach {check delay ends} [list setup max {} hold min $other_ends macro_hold min $macro_pins] {
  if {$check ne "setup" && ![llength $ends]} {
    continue
  }
  set to {}
  if {$check ne "setup"} {
    set to [list -to $ends]
  }
  set label "VIOLATION $check"
  if {$check eq "macro_hold"} {
    set label MACRO_HOLD
  }
  foreach path_end [find_timing_paths -path_delay $delay {*}$to -group_path_count 1000000 \
                      -endpoint_path_count 1 -slack_max -1e-15] {
    set pins [path_pins $path_end]
    set end [register_name [lindex $pins 0]]
    if {$check eq "macro_hold" || [dict exists $gate_names [get_full_name [lindex $pins 0]]]} {
      set end [get_full_name [lindex $pins 0]]
    }
    puts [format "%s %.1f %s %s THROUGH %s" $label [expr {[$path_end slack] * 1e12}] \
      [register_name [lindex $pins end]] $end [join [path_nets [lreverse $pins]] " "]]
  }
}

# ============================================================================
# Clock gates
# ============================================================================

# The ENA and SE pins of an ICG cell are timed by the cell's clock gating
# check. The worst setup and hold path into them is reported, and a GATE
# line gives the number of cells and the worst setup and hold slack at the
# slow and then at the fast corner.
if {[llength $gate_pins]} {
  report_checks -to $gate_pins -path_delay max -digits 1
  report_checks -to $gate_pins -path_delay min -digits 1
  set gate_slack {}
  foreach corner {WC BC} {
    foreach delay {max min} {
      set path_ends [find_timing_paths -to $gate_pins -path_delay $delay -scene $corner \
                       -group_path_count 1 -endpoint_path_count 1]
      if {[llength $path_ends]} {
        lappend gate_slack [format %.1f [expr {[[lindex $path_ends 0] slack] * 1e12}]]
      } else {
        lappend gate_slack none
      }
    }
  }
  puts [format "GATE %d %s %s %s %s" [expr {[llength $gate_pins] / 2}] {*}$gate_slack]
}

# A netlist with no timed path of a kind reports none for that slack
proc slack_text {delay corner} {
  set slack [sta::worst_slack_scene [sta::find_scene $corner] $delay]
  if {abs($slack) > 1.0} {
    return none
  }
  return [format %.1f [expr {$slack * 1e12}]]
}

# Worst hold slack at one corner of some endpoints, or none
proc hold_text {corner ends} {
  if {![llength $ends]} {
    return none
  }
  set path_ends [find_timing_paths -path_delay min -scene $corner -to $ends -group_path_count 1 \
                   -endpoint_path_count 1]
  if {![llength $path_ends] || abs([[lindex $path_ends 0] slack]) > 1.0} {
    return none
  }
  return [format %.1f [expr {[[lindex $path_ends 0] slack] * 1e12}]]
}

# Macro pins that miss hold at either corner
set macro_misses 0
if {[llength $macro_pins]} {
  set macro_misses [llength [find_timing_paths -path_delay min -to $macro_pins \
                               -group_path_count 1000000 -endpoint_path_count 1 -slack_max -1e-15]]
}

if {![llength $depths]} {
  set depths none
}
puts [format "RESULT %d %d %.1f %s %s %s %s %s %s %s %d" $cells $macros $area [slack_text max WC] \
  [hold_text WC $other_ends] [slack_text max BC] [hold_text BC $other_ends] [lindex $depths 0] \
  [hold_text WC $macro_pins] [hold_text BC $macro_pins] $macro_misses]
