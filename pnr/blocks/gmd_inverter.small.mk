# Routed wires of the tag delay line in gmd_inv_single took 26 ps of hold slack at the fast corner.
export HOLD_SLACK_MARGIN = 35

# Hold repair padded the reset input by about 2.5 ns at the slow corner, and routing then left
# that path 21.5 ps short of setup, so the padding keeps 60 ps of setup slack aside.
export HOLD_REPAIR_SETUP_MARGIN = 60
