# 360 MHz block clock; ASAP7 time unit is the picosecond
set clk_period 2777
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

# Port budgets: 30 % of the period for the neighbour's logic, 2 % minimum for hold
set_input_delay  -max [expr {$clk_period * 0.30}] -clock core_clock $data_inputs
set_input_delay  -min [expr {$clk_period * 0.02}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.02}] -clock core_clock [all_outputs]

# The reset is synchronous but unbuffered before placement, so it is timed as a data input with the
# same budget once the flow has buffered it.
set_input_delay  -max [expr {$clk_period * 0.30}] -clock core_clock [get_ports i_rst_n]
set_input_delay  -min [expr {$clk_period * 0.02}] -clock core_clock [get_ports i_rst_n]
