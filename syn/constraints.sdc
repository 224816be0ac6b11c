# Core clock 440 MHz. Every unit registers its outputs, so a port sees a
# flop's clock-to-output plus wire on the far side; we give each port a
# maximum delay of a fifth of the period and a minimum of zero.
set clk_period 2273
set clk_port [get_ports clk_i]
create_clock -name core_clk -period $clk_period $clk_port

set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -clock core_clk -max [expr {0.2 * $clk_period}] $data_inputs
set_input_delay -clock core_clk -min 0 $data_inputs
set_output_delay -clock core_clk -max [expr {0.2 * $clk_period}] [all_outputs]
set_output_delay -clock core_clk -min 0 [all_outputs]
