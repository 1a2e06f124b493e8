-f dv/unit/regs/regs.f
-GNUM_CHANNELS=2
-GNUM_RANKS=2
-GNUM_PORTS=4
