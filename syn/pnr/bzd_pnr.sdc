# Brazos-DIR layout constraints

# ASAP7 cell libraries time in picoseconds, so 2780 is 2.78 ns (360 MHz)
set clock_period 2780
set input_max [expr {0.25 * $clock_period}]
set input_min 50
set output_max [expr {0.25 * $clock_period}]

# Model a 20 ps hold requirement at the receiving flops
set output_min -20

create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against the registers of the neighbouring tiles, whose clock the hook at
# clock tree synthesis delays by their insertion delay. Until then it is ideal, as clk is.
create_clock -name clk_io -period $clock_period

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $input_max $data_inputs
set_input_delay -clock clk_io -min $input_min $data_inputs

set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

# Leave the reset untimed until the hook at clock tree synthesis takes this back. Before
# placement the reset net drives every control register through no buffer tree.
set_false_path -from [get_ports rst_n]
