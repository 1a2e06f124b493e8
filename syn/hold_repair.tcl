# Hold repair after the clock tree

# The flow's own repair stops once its hold buffers reach a fifth of the
# cell count. The fast corner needs padding on nearly every register pair,
# a register's path back to itself included, so the repair is run again
# here with no limit on the share.
repair_timing_helper -hold -max_buffer_percent 100

# Legalize the new buffers
detailed_placement
check_placement -verbose
