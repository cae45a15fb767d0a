# ============================================================================
# unit.sdc : core clock and port delays for one unit alone
# ============================================================================

# ASAP7 time unit is the picosecond
set core_period 1666.7

create_clock -name core_clk -period $core_period [get_ports i_clk]

# Port delays as fractions of the clock period, as at the chip pins
set unit_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {$core_period * 0.40}] -clock core_clk $unit_inputs
set_input_delay -min [expr {$core_period * 0.05}] -clock core_clk $unit_inputs
set_output_delay -max [expr {$core_period * 0.40}] -clock core_clk [all_outputs]
set_output_delay -min [expr {$core_period * 0.05}] -clock core_clk [all_outputs]
