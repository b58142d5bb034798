-GNUM_RX=8
-GNUM_STREAMS=8
-GMAX_SUBCARRIERS=1024
-f rtl/gmd.f
