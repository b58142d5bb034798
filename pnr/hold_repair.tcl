# Hold repair after the clock tree. The flow's own pass stops at a buffer count of a fifth of
# the design, and blocks made of delay lines need more than that to meet hold with the full
# clock uncertainty at the fast corner.
# A block file may keep setup slack aside while hold is padded (HOLD_REPAIR_SETUP_MARGIN, ps).
set setup_margin 0
if {[info exists ::env(HOLD_REPAIR_SETUP_MARGIN)]} {
  set setup_margin $::env(HOLD_REPAIR_SETUP_MARGIN)
}
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $setup_margin \
  -max_buffer_percent 100 -verbose
