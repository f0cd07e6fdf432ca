# Liberty functions of the simulation netlist against the platform's Verilog models, run by yosys -c
yosys -import

read_verilog {*}$::env(GATE_COMB_MODELS)
set types $::env(GATE_COMB_TYPES)
foreach type $types {
  yosys rename $type gold_$type
}
read_verilog $::env(GATE_FUNCTIONS)
hierarchy -check

foreach type $types {
  yosys miter -equiv -flatten -make_assert gold_$type $type miter_$type
  yosys sat -verify -prove-asserts miter_$type
  log "cell check: $type equal"
}
