# Layout figures for the report script

set report_file [open $::env(REPORTS_DIR)/6_layout_figures.rpt w]
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set um2 [expr {double($dbu) * $dbu}]

# Count cells, macros and physical-only cells
set physical_masters [find_physical_only_masters]
set cells 0
set macros 0
set physical 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $um2}]
  if {[lsearch -exact $physical_masters [$master getName]] >= 0} {
    incr physical
  } elseif {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $um2}]
set die [$block getDieArea]
puts $report_file "section cells"
puts $report_file "cells $cells"
puts $report_file "macros $macros"
puts $report_file "physical_cells $physical"
puts $report_file [format "cell_area_um2 %.1f" $cell_area]
puts $report_file [format "macro_area_um2 %.1f" $macro_area]
puts $report_file [format "core_area_um2 %.1f" $core_area]
puts $report_file [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $report_file [format "die_um %.2f %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]

# Time setup and hold at each corner on the extracted parasitics, with the ports
# against the first and last register clock arrival of that corner's own tree.
# The worst path of each check goes to a report of its own.
source [file join [file dirname [info script]] port_clock.tcl]
set paths_file $::env(REPORTS_DIR)/6_layout_paths.rpt
file delete $paths_file
puts $report_file "section timing"
foreach corner $::env(CORNERS) {
  lassign [bzd_tree_ends $corner] early late early_time late_time
  bzd_time_ports $early $late $early $late
  puts $report_file [format "port_clock %s early_ps %.2f late_ps %.2f" $corner $early_time $late_time]
  foreach {check side delay} {setup -max max hold -min min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report_file [format "%s %s worst_slack_ps %.2f tns_ps %.2f" $check $corner $worst $total]
    report_checks -scenes $corner -path_delay $delay -format full_clock_expanded >> $paths_file
  }
}

# Count signal nets with two or more pins and those of them without wires
puts $report_file "section nets"
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $report_file "unrouted_net [$net getName]"
  }
}
puts $report_file "signal_nets $nets"
puts $report_file "unrouted_nets $unrouted"
puts $report_file "section end"
close $report_file
