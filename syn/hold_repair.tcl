# hold buffers past the flow's limit
# At the fast corner nearly every register-to-register path is shorter than
# the hold time plus the clock uncertainty, and the stock repair stops at a
# fifth of the instance count, so the rest are buffered here before routing.
# Units whose wide inputs go straight into registers or out to ports need
# more buffers than they have cells (slv_dispatch, slv_stats_acc), so the
# limit is three buffers per cell.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 300 -verbose
detailed_placement
check_placement -verbose
