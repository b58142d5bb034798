# Hold repair after the clock tree. The flow's own pass stops at a buffer count of a fifth of
# the design, and blocks made of delay lines need more than that to meet hold with the full
# clock uncertainty at the fast corner.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
