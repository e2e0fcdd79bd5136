# Port and reset timing at clock tree synthesis

source [file join [file dirname [info script]] port_clock.tcl]

# Take back the reset exception of the SDC now that the reset net is buffered
unset_path_exceptions -from [get_ports rst_n]

# Time the ports from the registers nearest to and farthest from the clock input,
# which the tree about to be built will reach early and late. After the tree the
# hook at its end takes its real ends.
lassign [bzd_tree_ends_by_distance] near far
bzd_time_ports $near $far $near $far
