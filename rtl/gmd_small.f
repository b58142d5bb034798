-GNUM_RX=4
-GNUM_STREAMS=4
-GMAX_SUBCARRIERS=256
-f rtl/gmd.f
