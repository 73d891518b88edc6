# Hold repair of port paths

# Repair hold again with a larger buffer budget, then legalize. The input
# delays reach the registers before the clock tree does, so every input bit
# needs hold buffers, more than the default budget of the repair allows.
repair_timing -hold -max_buffer_percent 80 -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement
