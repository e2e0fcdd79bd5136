# gatesyn synthesis and setup reports

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

set top [setting SYNTH_TOP]
set sdc [setting SYNTH_SDC]
set netlist [setting SYNTH_NETLIST]
set reports [setting SYNTH_REPORTS]
set goal [setting SYNTH_GOAL]
set units [setting SYNTH_UNITS]

# Read cells first, since the first library sets the time unit
puts "SYNTH libraries"
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use [setting SYNTH_DONT_USE]
set_thread_count [setting SYNTH_THREADS]

# Keep one module per unit, built in place with the timing of the whole design
set_design_rules -same_polarity
set unit_modules {}
foreach unit $units {
  lappend unit_modules [lindex [split $unit =] 1]
}
set_keep_hierarchy -in_place {*}$unit_modules

# Macros select a reduced build, and the full size has none
set define_args {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend define_args -D $define
  }
}

puts "SYNTH read $top"
read_slang -top $top {*}$define_args {*}[setting SYNTH_FILES]
read_sdc $sdc

puts "SYNTH build for goal $goal"
synthesize -goal $goal
write_netlist $netlist

# Write area, cells and the layout estimate
puts "SYNTH reports in $reports"
report_results > $reports/results.rpt
report_cell_usage > $reports/cells.rpt
report_memories > $reports/memories.rpt
report_estimate -path_count 4 > $reports/estimate.rpt

# Time the estimate's paths again with their cells listed
set estimate [open $reports/estimate.rpt]
set estimate_text [read $estimate]
close $estimate
set traced {}
foreach {line start end} [regexp -all -inline -line {^Path from (\S+) to (\S+):} $estimate_text] {
  set key "$start $end"
  if {[lsearch -exact $traced $key] >= 0} {
    continue
  }
  lappend traced $key
}
set trace_file $reports/estimate_paths.rpt
file delete $trace_file
foreach key $traced {
  lassign $key start end
  set from [get_ports -quiet $start]
  if {[llength $from] == 0} {
    set from [get_cells [file dirname $start]]
  }
  set to [get_ports -quiet $end]
  if {[llength $to] == 0} {
    set to [get_pins $end]
  }
  report_checks -from $from -to $to -as_given >> $trace_file
}

# Time every endpoint by ideal clocks, overall and per unit
report_checks -path_count 40 -format end -as_given > $reports/setup_ends.rpt
report_checks -as_given > $reports/setup_worst.rpt
foreach unit $units {
  set instance [lindex [split $unit =] 0]
  report_checks -to [get_cells $instance/*] -as_given > $reports/setup_$instance.rpt
}
report_checks -to [all_outputs] -as_given > $reports/setup_outputs.rpt
puts "SYNTH done"
