-f dv/unit/qos_arb/qos_arb.f
-GNUM_PORTS=2
