# laypnr hold timing of the synthesized netlist

foreach name {SYNTH_TOP SYNTH_SDC SYNTH_NETLIST SYNTH_REPORTS SYNTH_HOLD_LIBS SYNTH_UNITS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "hold.tcl: $name is not set"
    exit 1
  }
}
set reports $::env(SYNTH_REPORTS)

# Read the fast corner, cells before macros
puts "HOLD libraries"
foreach lib $::env(SYNTH_HOLD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $::env(SYNTH_TOP)
read_sdc $::env(SYNTH_SDC)

# Time hold by ideal clocks, overall and per unit
puts "HOLD reports in $reports"
report_checks -path_delay min -group_path_count 40 -format end > $reports/hold_ends.rpt
report_checks -path_delay min > $reports/hold_worst.rpt
foreach unit $::env(SYNTH_UNITS) {
  set instance [lindex [split $unit =] 0]
  report_checks -path_delay min -to [get_cells $instance/*] > $reports/hold_$instance.rpt
}
report_checks -path_delay min -to [all_outputs] > $reports/hold_outputs.rpt
puts "HOLD done"
