# Hold repair on the routed wires

# The global routes that the earlier repairs time differ from the extracted
# wires by up to 25 ps at the fast corner, and ends padded to exactly zero on
# the estimate come out negative. Repair hold once more on the extracted
# wires, then route the changed nets again.
repair_routed_timing -hold_margin 2 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
