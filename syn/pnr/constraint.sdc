# 480 MHz core clock, with separate minimum and maximum delays on every port
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# Units are laid out one at a time, so the hold checks of two neighbours must
# meet at their boundary. Every input is assumed to change no earlier than
# 0.05 T after the edge, and every output is held to change no earlier than
# that, which is why the minimum output delay is negative.
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.2}] -clock core_clock $non_clock_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock core_clock [all_outputs]
set_output_delay -min [expr {-$clk_period * 0.05}] -clock core_clock [all_outputs]
