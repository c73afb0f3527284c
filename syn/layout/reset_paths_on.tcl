# The floorplan is written without the reset exception, so placement on times the resets.
unset_path_exceptions -from [get_ports {i_rst_n i_rst_tmr_n*}]
