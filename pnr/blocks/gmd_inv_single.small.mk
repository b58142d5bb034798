# At the default 20 ps margin the routed clock tree left a register of the A^-1 delay line 4.4 ps
# short of hold at the fast corner, into the block multiplier's operand register.
export HOLD_SLACK_MARGIN = 35
