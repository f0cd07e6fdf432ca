# 480 MHz core clock, with separate minimum and maximum delays on every port
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# Inputs come from flops of the neighbouring unit and outputs go to flops of
# the next one, so the minimum delays stand for a clock-to-output time and a
# short wire rather than zero.
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.2}] -clock core_clock $non_clock_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]
