# Slow-corner timing of one module, with each child replaced by its extracted
# model, and the model of the module itself, run by sta
foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MODELS)] {
  read_liberty $lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $::env(SYNTH_MODULE)
read_sdc $::env(SYNTH_SDC)

report_checks -path_delay max -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
write_timing_model -library_name $::env(SYNTH_MODULE) $::env(SYNTH_MODEL)
