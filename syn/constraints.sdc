# 360 MHz block clock, ASAP7 libraries count in picoseconds
set clk_period 2777
create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

# Port budgets: 30 % of the period for the neighbour's logic, 2 % as the hold minimum
set_input_delay  -max [expr {$clk_period * 0.30}] -clock core_clock $data_inputs
set_input_delay  -min [expr {$clk_period * 0.02}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.02}] -clock core_clock [all_outputs]

# The synchronous reset gets the same budget as the data inputs. Before placement it drives every
# register unbuffered, so the synthesis check in syn/sta.tcl leaves it out.
set_input_delay  -max [expr {$clk_period * 0.30}] -clock core_clock [get_ports i_rst_n]
set_input_delay  -min [expr {$clk_period * 0.02}] -clock core_clock [get_ports i_rst_n]
