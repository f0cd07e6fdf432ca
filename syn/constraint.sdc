# Core clock at 480 MHz, ASAP7 units (ps)
set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]

# Ports
# An output must not change before 0.05 T, the earliest change each input
# is assumed to make, so the minimum output delay is negative.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
if {[llength [get_ports -quiet rst_n]] > 0} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
}
set_input_delay -max [expr {$clk_period * 0.2}] -clock core_clock $data_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock core_clock [all_outputs]
set_output_delay -min [expr {-$clk_period * 0.05}] -clock core_clock [all_outputs]

# The reset is not timed before placement. It reaches every flop as one
# unbuffered net, so its recovery and removal checks only mean something once
# the reset tree is built in layout.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
