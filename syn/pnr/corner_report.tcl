# Sign-off figures per corner for the layout check

set corner_report [open $::env(REPORTS_DIR)/6_pnr_signoff.rpt w]

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $corner_report [format "corner %s setup_ws_ps %.2f hold_ws_ps %.2f" $corner $setup $hold]
}

# Nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $corner_report "signal_nets $signal_nets"
puts $corner_report "unrouted_nets $unrouted"

close $corner_report
