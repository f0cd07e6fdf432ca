# Slow-corner timing of one module, with each child replaced by its extracted
# model, and the model of the module itself, run by sta
foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MODELS)] {
  read_liberty $lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $::env(SYNTH_MODULE)
read_sdc $::env(SYNTH_SDC)

# Fan-out buffering
#
# With SYNTH_MAX_FANOUT set, every data net with more loads than that gets a
# tree of buffers before timing. abc buffers only the nets it maps, so a flop
# or an input port that drives flops or the pins of a child directly is left
# with one driver, and layout would buffer it. The clock stays ideal and the
# reset is not timed, so both are left alone. The buffered netlist is written
# beside the mapped one, and its buffers are counted with the cells.
set buffers 0
if {[info exists ::env(SYNTH_MAX_FANOUT)] && $::env(SYNTH_MAX_FANOUT) ne ""} {
  set max_fanout $::env(SYNTH_MAX_FANOUT)
  set buffer_cell [lindex [get_lib_cells */$::env(SYNTH_FANOUT_BUFFER)] 0]
  set skipped {}
  foreach port {clk rst_n} {
    foreach net [get_nets -quiet $port] {
      lappend skipped [get_full_name $net]
    }
  }

  foreach net [get_nets *] {
    if {[lsearch -exact $skipped [get_full_name $net]] >= 0} {
      continue
    }
    set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
    if {[llength $loads] <= $max_fanout} {
      continue
    }

    # One level of buffers a pass, each taking max_fanout of the loads,
    # until the net itself drives no more than that
    while {[llength $loads] > $max_fanout} {
      set inputs {}
      for {set first 0} {$first < [llength $loads]} {incr first $max_fanout} {
        set name fanout_buffer_$buffers
        set buffer [make_instance $name $buffer_cell]
        set branch [make_net ${name}_net]
        foreach pin [lrange $loads $first [expr {$first + $max_fanout - 1}]] {
          disconnect_pin $net $pin
          connect_pin $branch $pin
        }
        connect_pin $branch [get_pins $name/Y]
        connect_pin $net [get_pins $name/A]
        lappend inputs [get_pins $name/A]
        incr buffers
      }
      set loads $inputs
    }
  }
  write_verilog $::env(SYNTH_NETLIST).buffered.v
}
puts "fanout buffers $buffers"

report_checks -path_delay max -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1

# Named paths, as SYNTH_NAMED_PATHS="name=flop_pattern ...", into the data
# pins of the flops whose names match
if {[info exists ::env(SYNTH_NAMED_PATHS)]} {
  foreach entry $::env(SYNTH_NAMED_PATHS) {
    lassign [split $entry =] name pattern
    set flops [get_cells -quiet $pattern]
    if {[llength $flops] == 0} {
      continue
    }
    set paths [find_timing_paths -path_delay max -to [get_pins -of_objects $flops -filter "direction == input"]]
    if {[llength $paths] > 0} {
      set path [lindex $paths 0]
      puts "named path $name [format %.1f [get_property $path slack]] from [get_full_name [get_property $path startpoint]]"
      report_checks -path_delay max -digits 1 -to [get_pins -of_objects $flops -filter "direction == input"]
    }
  }
}
write_timing_model -library_name $::env(SYNTH_MODULE) $::env(SYNTH_MODEL)
