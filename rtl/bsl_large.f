-f rtl/bsl_common.f
-GNUM_CHANNELS=2
-GNUM_RANKS=2
-GNUM_PORTS=4
