# ============================================================================
# constraints.sdc : Clocks and port delays of the block and its units
# ============================================================================

# ============================================================================
# Clocks
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries. The layout
# flow takes its ABC delay target from the line that sets clk_period.
set clk_period 1875.0
set apb_period  10000.0

# A unit has clk, the top level has core_clk and apb_clk, and the APB
# crossing timed alone has clk and apb_clk
if {[llength [get_ports -quiet core_clk]]} {
  set core_port core_clk
} else {
  set core_port clk
}
create_clock -name core_clk -period $clk_period [get_ports $core_port]

if {[llength [get_ports -quiet apb_clk]]} {
  create_clock -name apb_clk -period $apb_period [get_ports apb_clk]
}

# ============================================================================
# Port delays
# ============================================================================

# A port joins logic of this block and logic of its neighbour in one cycle.
# Either side may use 70% of the period, and the minimum delays stand for a
# neighbour's clock-to-output and a capturing flop's hold.
set input_max   0.30
set input_min   0.02
set output_max  0.30

# PORT_BUDGET times another split of the maximum delays, given as one share
# of the period for both (0.50) or as input/output shares (0.40/0.60)
if {[info exists ::env(PORT_BUDGET)] && $::env(PORT_BUDGET) ne ""} {
  set shares [split $::env(PORT_BUDGET) /]
  if {[llength $shares] == 1} {
    lappend shares [lindex $shares 0]
  }
  foreach share $shares {
    if {[llength $shares] != 2 || ![string is double -strict $share] || $share < 0.0 ||
        $share >= 1.0} {
      error "constraints.sdc: PORT_BUDGET is $::env(PORT_BUDGET), not a share or input/output shares"
    }
  }
  lassign $shares input_max output_max
}

# The minimum output delay is the same 18.75 ps (1% of the core period) on
# both clocks. It stands for the hold time and clock skew of the capturing
# flop, which do not grow with a slower clock, so 1% of the APB period
# (100 ps) would be no real receiver's requirement.
set output_min  [expr {-0.01 * $clk_period}]

# Ports of one direction whose name, without a bit index, matches any
# pattern (keep 1) or none (keep 0)
proc ports_matching {direction patterns keep} {
  set found {}
  foreach port [get_ports -quiet -filter "direction == $direction" *] {
    regsub {\[[0-9]+\]$} [get_name $port] {} name
    set hit 0
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set hit 1
      }
    }
    if {$hit == $keep} {
      lappend found $port
    }
  }
  return $found
}

# APB ports of the block, or of the APB crossing timed alone, where they
# have no prefix and the resets come from synchronizers on apb_clk
set apb_ports {apb_clk apb_p* apb_rst_n}
if {![llength [get_ports -quiet core_clk]] && [llength [get_ports -quiet apb_clk]]} {
  set apb_ports {apb_clk apb_rst core_rst_apb psel penable pwrite paddr pwdata prdata pready pslverr}
  foreach name $apb_ports {
    if {![llength [get_ports -quiet $name]]} {
      error "constraints.sdc: the APB crossing has no port $name"
    }
  }
}
set apb_inputs   [ports_matching input [lrange $apb_ports 1 end] 1]
set apb_outputs  [ports_matching output $apb_ports 1]
set core_inputs  [ports_matching input [concat $apb_ports clk core_clk] 0]
set core_outputs [ports_matching output $apb_ports 0]

# ============================================================================
# Clock outputs
# ============================================================================

# An output driven from a clock network (the gated clock of jj_clock_gate
# timed alone) carries a clock, not data. It gets a generated clock at its
# driver, named after the port, and no output delay. The gate inputs keep
# the clock gating check of the ICG cell.
set clock_outputs {}
foreach port $core_outputs {
  foreach pin [get_fanin -to $port -flat -pin_levels 1] {
    if {![get_property $pin is_port] && [llength [get_property $pin clocks]]} {
      create_generated_clock -name [get_name $port] -source [get_ports $core_port] -divide_by 1 \
        $pin
      lappend clock_outputs $port
    }
  }
}
set data_outputs {}
foreach port $core_outputs {
  if {$port ni $clock_outputs} {
    lappend data_outputs $port
  }
}
set core_outputs $data_outputs

# A unit's neighbours hang on the same clock tree, so its port delays are
# referred to the clock arrival at one of its own flops (the first by name).
# Before the clock tree is built that arrival is the ideal edge, as before.
# After it, a port is launched and captured with the latency of a leaf
# rather than at the root, which would ask layout to buffer every input
# flop by the whole insertion delay.
proc reference_pin {clock} {
  set names {}
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    lappend names [get_full_name $pin]
  }
  if {![llength $names]} {
    return {}
  }
  return [list -reference_pin [get_pins [lindex [lsort $names] 0]]]
}

proc constrain_ports {clock period inputs outputs} {
  global input_max input_min output_max output_min
  set reference [reference_pin $clock]
  if {[llength $inputs]} {
    set_input_delay -clock $clock {*}$reference -max [expr {$input_max * $period}] $inputs
    set_input_delay -clock $clock {*}$reference -min [expr {$input_min * $period}] $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock {*}$reference -max [expr {$output_max * $period}] $outputs
    set_output_delay -clock $clock {*}$reference -min $output_min $outputs
  }
}

constrain_ports core_clk $clk_period $core_inputs $core_outputs
if {[llength [get_clocks -quiet apb_clk]]} {
  constrain_ports apb_clk $apb_period $apb_inputs $apb_outputs
}

# ============================================================================
# APB crossing
# ============================================================================

# Registers of a clock whose output net carries the name of a field or of
# its alias, the crossing output that synthesis names the net after (acc_addr
# for addr_q). A field that matches no register stops the run.
proc field_registers {clock fields} {
  set pins [all_registers -clock $clock -edge_triggered -output_pins]
  set found {}
  foreach {field alias} $fields {
    set count 0
    foreach pin $pins {
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      regsub {\[[0-9]+\]$} [get_full_name $net] {} name
      if {[lindex [split $name /] end] in [list $field $alias]} {
        lappend found [get_cells -of_objects $pin]
        incr count
      }
    }
    if {!$count} {
      error "constraints.sdc: no register of $field on $clock in the APB crossing"
    }
  }
  return $found
}

# Input ports and registers that a clock launches, less some registers
proc launch_points {clock inputs excluded} {
  set skip {}
  foreach cell $excluded {
    dict set skip [get_full_name $cell] 1
  }
  set found $inputs
  foreach cell [all_registers -clock $clock -cells] {
    if {![dict exists $skip [get_full_name $cell]]} {
      lappend found $cell
    }
  }
  return $found
}

# The two clocks are unrelated. Every crossing goes through the two-flop
# synchronizers and handshake of the APB crossing, so every path between
# them is false, except the paths of the held fields below. These are cut
# by launch point rather than by a clock group, because a clock group also
# removes a maximum delay between registers.
#
# addr_q, wdata_q and write_q are read by the core once req has passed its
# synchronizer, and rdata_q by the APB side once ack has passed its own, so
# these fields cross without one. Their delay is bounded to one core period,
# half the shortest latency of the two-flop req synchronizer, so that every
# bit has settled when it is read whatever the delay of req and ack, which
# also bounds their skew against the handshake. The bound ignores clock
# latency, because the two clock trees are unrelated. Hold is not checked,
# because the fields do not change while they are read.
set crossing_delay $clk_period

# The logic around the units, timed with the units as black boxes, has no
# register on apb_clk and no crossing
if {[llength [get_clocks -quiet apb_clk]]} {
  set request_fields {}
  set read_fields    {}
  if {[llength [all_registers -clock apb_clk -cells]]} {
    set request_fields [field_registers apb_clk {addr_q acc_addr wdata_q acc_wdata write_q acc_write}]
    set read_fields    [field_registers core_clk {rdata_q rdata_q}]
  }

  foreach {from to inputs fields} [list apb_clk core_clk $apb_inputs $request_fields \
                                     core_clk apb_clk $core_inputs $read_fields] {
    set launches [launch_points $from $inputs $fields]
    if {[llength $launches]} {
      set_false_path -from $launches -to [get_clocks $to]
    }
    if {[llength $fields]} {
      set_max_delay -ignore_clock_latency -from $fields -to [get_clocks $to] $crossing_delay
      set_false_path -hold -from $fields -to [get_clocks $to]
    }
  }
}

# ============================================================================
# Drive and load
# ============================================================================

# A unit reset (rst, and apb_rst of the APB crossing) is one high-fanout
# net that layout buffers, so it is driven ideally here. Every other input
# is driven by a two-fold buffer.
set driven_inputs [ports_matching input {clk core_clk apb_clk rst apb_rst} 0]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 4.0 [all_outputs]
