# hold buffers past the flow's limit
# At the fast corner nearly every register-to-register path is shorter than
# the hold time plus the clock uncertainty, and the stock repair stops at a
# fifth of the instance count, so the rest are buffered here before routing.
repair_timing -hold -hold_margin 0 -max_buffer_percent 80 -verbose
detailed_placement
check_placement -verbose
