# Timing repair after the clock tree, with a larger buffer budget

# Most flops of this unit load a port straight, so every such path needs hold
# buffers and the flow's default budget of 20% of the cells runs out
repair_timing -setup_margin 0 -hold_margin 0 -repair_tns 100 -max_buffer_percent 60 -verbose

# Legalize the added buffers
detailed_placement
check_placement -verbose
