-GNUM_RANKS=1
-f dv/unit/refresh/refresh.f
