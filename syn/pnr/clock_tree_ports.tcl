# Port timing after clock tree synthesis

source [file join [file dirname [info script]] port_clock.tcl]

# Time the ports from the ends of the built tree for the later steps
bzd_time_ports_from_tree
