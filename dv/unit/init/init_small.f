-f dv/unit/init/init.f
-GNUM_CHANNELS=1
-GNUM_RANKS=1
