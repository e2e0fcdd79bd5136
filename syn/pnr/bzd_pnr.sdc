# Brazos-DIR layout constraints

source $::env(BZD_PNR_DIR)/port_clock.tcl

create_clock -name clk -period $bzd_ports::clock_period [get_ports clk]

# Time the ports against a virtual clock of the same period until the tree is built.
# Both clocks are ideal until then, and the hooks of clock tree synthesis move the
# port delays onto the ends of the tree.
create_clock -name clk_io -period $bzd_ports::clock_period

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $bzd_ports::input_max $data_inputs
set_input_delay -clock clk_io -min $bzd_ports::input_min $data_inputs

set_output_delay -clock clk_io -max $bzd_ports::output_max [all_outputs]
set_output_delay -clock clk_io -min $bzd_ports::output_min [all_outputs]

# Leave the reset untimed until the hook at clock tree synthesis takes this back. Before
# placement the reset net drives every control register through no buffer tree.
set_false_path -from [get_ports rst_n]
