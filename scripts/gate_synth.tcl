# Flattened ASAP7 netlist of lth_cpr for the gate-level checks, run by yosys -c
#
# This follows the flow's synth step (slang front end, -noabc coarse synthesis,
# flops from the SEQ library, abc against the slow-corner libraries), but every
# module is mapped to cells on its own before the design is flattened. The
# flow's step on the whole flattened design went past 3.7 GB with its
# Kogge-Stone adder map, and without it ran for over 50 minutes.
yosys -import

set lanes $::env(GATE_LANES)
set libs $::env(GATE_LIBS)
set dont_use $::env(GATE_DONT_USE)
set period $::env(GATE_PERIOD)
set netlist $::env(GATE_NETLIST)

# Cells as black boxes
foreach lib $libs {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top lth_cpr \
  -G LANES=$lanes {*}$::env(GATE_SOURCES)
setattr -unset init
hierarchy -check -top lth_cpr
synth -top lth_cpr -run :fine -noabc -booth

# Liberty arguments
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# Per-module mapping
yosys tee -q -o $netlist.modules ls
set handle [open $netlist.modules r]
set modules {}
foreach line [split [read $handle] "\n"] {
  set name [string trim $line]
  if {$name ne "" && ![string match "*:*" $name] && ![string match "*_ASAP7_*" $name]} {
    lappend modules $name
  }
}
close $handle

foreach module $modules {
  if {[catch {yosys cd $module}]} {
    continue
  }
  opt -fast -full
  memory_map
  opt -full
  techmap
  opt -fast
  techmap -map $::env(GATE_LATCH_MAP)
  dfflibmap {*}$lib_args {*}$dont_use_args
  opt
  setundef -zero
  abc -D $period {*}$lib_args {*}$dont_use_args
  opt_clean -purge
  yosys cd ..
}

# Flat netlist
flatten
opt_clean -purge
setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped
tee -o $netlist.stat stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $netlist
