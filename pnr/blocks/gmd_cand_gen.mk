# Hold repair padded a pin of z_3 by about 300 ps at the slow corner, ahead of the ripple adder
# that forms 7 z in the pair engine u_near_b, and the routed block missed setup by 9.3 ps on that
# path. With 60 ps of setup slack kept aside during the padding it meets with 57.1 ps.
export HOLD_REPAIR_SETUP_MARGIN = 60
