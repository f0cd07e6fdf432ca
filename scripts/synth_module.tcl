# One module of the merged design mapped to ASAP7 cells, run by yosys -c
#
# The steps are those of the gate flow (scripts/gate_synth.tcl). The file
# holds every child as a black box, so the module's own logic is all that is
# mapped.
yosys -import

set module $::env(SYNTH_MODULE)
set netlist $::env(SYNTH_NETLIST)
set lib_args {}
foreach lib $::env(SYNTH_LIBS) {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(SYNTH_DONT_USE) {
  lappend dont_use_args -dont_use $cell
}

foreach lib $::env(SYNTH_LIBS) {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}
read_rtlil $::env(SYNTH_DESIGN)
hierarchy -check -top $module
setattr -unset init
synth -top $module -run :fine -noabc -booth

# Cells. Carry chains take the Kogge-Stone map that the flow's own synthesis
# uses, because the default ripple map puts every product's final add past the
# clock period.
opt -fast -full
memory_map
opt -full
techmap -map +/techmap.v -map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -fast
yosys rename -wire
techmap -map $::env(SYNTH_LATCH_MAP)
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
# With a driving cell and load, abc's default script buffers and sizes as it
# maps. Without that a valid or select that reaches every lane of a 128-lane
# module is driven by one small cell, and the timing means nothing. The
# flow's speed script maps better but takes two to four times as long, so it
# is kept for modules that miss timing.
set constr [open $netlist.constr w]
puts $constr "set_driving_cell $::env(SYNTH_DRIVER_CELL)"
puts $constr "set_load $::env(SYNTH_LOAD)"
close $constr
set script_args {}
if {$::env(SYNTH_ABC_SCRIPT) ne ""} {
  set script_args [list -script $::env(SYNTH_ABC_SCRIPT)]
}
abc {*}$script_args -constr $netlist.constr -D $::env(SYNTH_PERIOD) {*}$lib_args {*}$dont_use_args
opt_clean -purge
setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped $module
tee -q -o $netlist.json stat -json $module
write_verilog -noattr -noexpr -nohex -nodec $netlist
