# Port timing of the layout

# The flow sources its hooks inside procedures, so the values live in a namespace
namespace eval bzd_ports {
  # ASAP7 cell libraries time in picoseconds, so 2780 is 2.78 ns (360 MHz)
  variable clock_period 2780
  variable input_max [expr {0.25 * $clock_period}]
  variable input_min 50
  variable output_max [expr {0.25 * $clock_period}]

  # Model a 20 ps hold requirement at the receiving flops
  variable output_min -20
}

# Time every port but the clock against a register of a neighbouring tile, whose
# clock comes through a tree like this tile's own. Each delay counts from clk's
# arrival at a register clock pin of this tile, so each corner takes the arrival
# of its own tree. Inputs launch at the late pin for setup and the early pin for
# hold, and outputs capture at the early pin for setup and the late pin for hold.
proc bzd_time_ports {setup_early setup_late hold_early hold_late} {
  namespace upvar bzd_ports input_max input_max input_min input_min output_max output_max \
    output_min output_min
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  foreach clock {clk clk_io} {
    unset_input_delay -clock $clock $inputs
    unset_output_delay -clock $clock $outputs
  }
  set_input_delay -clock clk -max $input_max -reference_pin $setup_late $inputs
  set_input_delay -clock clk -min $input_min -reference_pin $hold_early -add_delay $inputs
  set_output_delay -clock clk -max $output_max -reference_pin $setup_early $outputs
  set_output_delay -clock clk -min $output_min -reference_pin $hold_late -add_delay $outputs
}

# Find the register clock pins that clk reaches first and last at one corner,
# from the rising-edge part of the latency report. Returns the two pins and
# their arrival times in ps.
proc bzd_tree_ends {scene} {
  with_output_to_variable text { report_clock_latency -clocks clk -scenes $scene -digits 2 }
  set ends {}
  set rising 0
  foreach line [split $text "\n"] {
    if {[regexp {^\s*rise\s*->\s*rise} $line]} {
      set rising 1
    } elseif {[regexp {^\s*fall\s*->} $line]} {
      set rising 0
    } elseif {$rising && [regexp {^\s*(-?[0-9.]+)\s+network latency\s+(\S+)\s*$} $line -> time pin]} {
      lappend ends $pin $time
    }
  }
  if {[llength $ends] != 4} {
    error "cannot find the first and last register clock pins of clk at $scene in:\n$text"
  }
  lassign $ends early_pin early_time late_pin late_time
  if {$early_time > $late_time} {
    error "the earliest clock arrival at $scene ($early_time) is after the latest ($late_time)"
  }
  return [list [get_pins $early_pin] [get_pins $late_pin] $early_time $late_time]
}

# Time the ports against the ends of the clock tree: setup from the slow corner,
# hold from the fast one. The final report times each corner against its own.
proc bzd_time_ports_from_tree {} {
  lassign [bzd_tree_ends WC] setup_early setup_late
  lassign [bzd_tree_ends BC] hold_early hold_late
  bzd_time_ports $setup_early $setup_late $hold_early $hold_late
}

# Pick the register clock pins nearest to and farthest from the clock input.
# They stand in for the ends of the tree until the tree is built.
proc bzd_tree_ends_by_distance {} {
  set box [[[ord::get_db_block] findBTerm clk] getBBox]
  set root_x [$box xCenter]
  set root_y [$box yCenter]
  set near ""
  set far ""
  foreach pin [all_registers -clock_pins] {
    lassign [[sta::sta_to_db_inst [$pin instance]] getLocation] x y
    set distance [expr {abs($x - $root_x) + abs($y - $root_y)}]
    if {$near eq "" || $distance < $near_distance} {
      set near $pin
      set near_distance $distance
    }
    if {$far eq "" || $distance > $far_distance} {
      set far $pin
      set far_distance $distance
    }
  }
  if {$near eq ""} {
    error "no register clock pin found"
  }
  return [list $near $far]
}
