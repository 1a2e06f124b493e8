# Hold repair after the clock tree

# Pad the remaining hold ends with the buffer share open
log_cmd repair_timing -hold -max_buffer_percent 100 -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
