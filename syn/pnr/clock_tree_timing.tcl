# Port and reset timing at clock tree synthesis

# Take back the reset exception of the SDC now that the reset net is buffered
unset_path_exceptions -from [get_ports rst_n]

# Delay the port clock by the insertion delay of a neighbouring tile's tree, taken as 250 ps,
# under the shortest branch of this tile's own tree at either corner. Without it every input
# needs hold padding for the whole insertion delay, and the padding that a shared net takes
# lands on setup paths through it.
set_clock_latency -source 250 [get_clocks clk_io]
