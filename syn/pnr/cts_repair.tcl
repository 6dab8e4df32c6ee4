# Timing repair after the clock tree, with a larger buffer budget

# Flops that load a port straight need hold buffers, because the port's
# minimum delay does not include the launching flop's clock tree, and the
# write-path units hold enough of them to exhaust the flow's default budget
# of 20% of the cells
repair_timing -setup_margin 0 -hold_margin 0 -repair_tns 100 -max_buffer_percent 60 -verbose

# Legalize the added buffers
detailed_placement
check_placement -verbose
