# Routed wires of the tag delay line in gmd_inv_single took 26 ps of hold slack at the fast corner.
export HOLD_SLACK_MARGIN = 35
