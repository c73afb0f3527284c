# The resets reach every register unbuffered until placement buffers them, so their timing
# before that says nothing and would only steer the floorplan repair. Data ports are timed.
set_false_path -from [get_ports {i_rst_n i_rst_tmr_n*}]
