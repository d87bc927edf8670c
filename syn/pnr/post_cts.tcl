# finish hold repair past the stock buffer limit, because every flop that feeds
# back through its own enable mux can need padding at the fast corner and wide
# units run out of the default budget
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 80 -verbose
detailed_placement
check_placement -verbose
