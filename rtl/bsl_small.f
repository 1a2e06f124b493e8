-f rtl/bsl_common.f
-GNUM_CHANNELS=1
-GNUM_RANKS=1
-GNUM_PORTS=2
