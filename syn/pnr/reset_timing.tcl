# Reset timing after placement

# Take back the reset exception of the SDC now that the reset net is buffered
unset_path_exceptions -from [get_ports rst_n]
