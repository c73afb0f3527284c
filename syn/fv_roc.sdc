# CLOCK
create_clock -name core_clock -period 12.5 [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks core_clock]

# INPUTS
# The front end, the command deserializer and the link serializer are clocked by the core clock.
set data_inputs [list i_rst_n i_bc_strobe i_fe_hit i_fe_toa i_fe_tot i_fe_cal i_command i_i2c_address]
set_input_delay -clock core_clock -max 3.0 [get_ports $data_inputs]
set_input_delay -clock core_clock -min 0.5 [get_ports $data_inputs]

# The I2C lines are asynchronous and enter through synchronizers.
set_input_delay -clock core_clock -max 3.0 [get_ports {i_scl i_sda}]
set_input_delay -clock core_clock -min 0.5 [get_ports {i_scl i_sda}]
set_false_path -from [get_ports {i_scl i_sda}]

# OUTPUTS
set outputs [list o_inject o_sda_oe o_link_word o_link_valid o_busy]
set_output_delay -clock core_clock -max 3.0 [get_ports $outputs]
set_output_delay -clock core_clock -min 0.5 [get_ports $outputs]
