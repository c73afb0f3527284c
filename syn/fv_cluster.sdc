# CLOCK
create_clock -name core_clock -period 12.5 [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks core_clock]

# INPUTS
# The readout chip's link words and the output handshake are timed by the core clock.
set data_inputs [list i_rst_n i_link_word i_link_valid i_ready i_i2c_address]
set_input_delay -clock core_clock -max 3.0 [get_ports $data_inputs]
set_input_delay -clock core_clock -min 0.5 [get_ports $data_inputs]

# The I2C lines are asynchronous and enter through synchronizers.
set_input_delay -clock core_clock -max 3.0 [get_ports {i_scl i_sda}]
set_input_delay -clock core_clock -min 0.5 [get_ports {i_scl i_sda}]
set_false_path -from [get_ports {i_scl i_sda}]

# OUTPUTS
set outputs [list o_word o_valid o_sda_oe]
set_output_delay -clock core_clock -max 3.0 [get_ports $outputs]
set_output_delay -clock core_clock -min 0.5 [get_ports $outputs]
