# hold buffers past the flow's limit
# At the fast corner nearly every register-to-register path is shorter than
# the hold time plus the clock uncertainty, and the stock repair stops at a
# fifth of the instance count, so the rest are buffered here before routing.
# Units whose wide inputs go straight into registers or out to ports need
# more buffers than they have cells (slv_dispatch, slv_stats_acc). A pass
# stops at one buffer per cell, so the repair runs again on what is left, up
# to three passes.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
for {set pass 1} {$pass <= 3} {incr pass} {
  if {![catch {repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 -verbose} message]} {
    break
  }
  if {$pass == 3 || ![string match "*RSZ-0060*" $message]} {
    error $message
  }
}
detailed_placement
check_placement -verbose
