# Core clock, 440 MHz
set clk_period 2273
set clk_port [get_ports clk_i]
create_clock -name core_clk -period $clk_period $clk_port

# The far-side flops hang on the same clock tree, so input delays count from
# the clock arrival at one of our own flops. With the port at an ideal edge
# instead, every input flop failed hold by the whole insertion delay and the
# hold repair ran out of buffers. This also takes the insertion delay out of
# the setup budget of every input path.
set far_clock_pin [lindex [all_registers -clock_pins] 0]

# Every unit registers its outputs, so a port sees a flop's clock-to-output
# and the wire on the far side. We give each port a maximum delay of a fifth
# of the period and a minimum of zero. The resets are synchronous, so they are
# timed as data inputs with the same pair of delays.
set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -clock core_clk -max [expr {0.2 * $clk_period}] -reference_pin $far_clock_pin $data_inputs
set_input_delay -clock core_clk -min 0 -reference_pin $far_clock_pin $data_inputs
set_output_delay -clock core_clk -max [expr {0.2 * $clk_period}] [all_outputs]
set_output_delay -clock core_clk -min 0 [all_outputs]
