# CLOCK
create_clock -name core_clock -period 12.5 [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks core_clock]

# INPUTS
# A unit port faces a register of a neighbouring unit on the same clock. The input delays
# budget the neighbour's clock-to-output and wire, and the resets come from the reset
# synchronizers at the top level, so they take the same budget.
set unit_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max 3.0 $unit_inputs
set_input_delay -clock core_clock -min 0.5 $unit_inputs

# OUTPUTS
set_output_delay -clock core_clock -max 3.0 [all_outputs]
set_output_delay -clock core_clock -min 0.5 [all_outputs]
