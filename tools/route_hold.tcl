# Hold repair on the routed wires

# Ends that the repair on global routes left at zero hold slack come out up
# to 48 ps short once the routed wires are extracted. Repair hold once more
# on the extracted wires, then route the changed nets again.
repair_routed_timing -hold_margin 2 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
