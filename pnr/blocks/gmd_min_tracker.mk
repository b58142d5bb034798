# Routed wires took 21 ps of hold slack at the slow corner from the short input path of
# metric.prior[26] into prior_q[26], which hold repair had left 20 ps above zero.
export HOLD_SLACK_MARGIN = 35
