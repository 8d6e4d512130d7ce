# the reset buffer tree exists from here on, so the reset input is timed
unset_path_exceptions -from [get_ports rst_n]
