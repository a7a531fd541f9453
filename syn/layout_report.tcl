# worst slack of each corner, and signal nets left without wires
set report [open [file join $::env(REPORTS_DIR) 6_layout_check.rpt] w]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.2f hold %.2f" $corner $setup $hold]
}

set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"
close $report
