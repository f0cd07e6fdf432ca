# 480 MHz core clock; ports carry separate minimum and maximum delays
# An output must not change before 0.05 T, the earliest change each input
# is assumed to make, so the minimum output delay is negative.
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max [expr $clk_period * 0.2] -clock core_clock $non_clock_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock $non_clock_inputs
set_output_delay -max [expr $clk_period * 0.2] -clock core_clock [all_outputs]
set_output_delay -min [expr -$clk_period * 0.05] -clock core_clock [all_outputs]
