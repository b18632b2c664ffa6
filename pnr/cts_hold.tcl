# hold repair without the flow's cap on buffers
# A unit whose tree reaches its registers well after the port clock's estimate needs hold buffers on every bit
# of a wide input bus, which can pass the 20 % of cells that repair_timing allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement -verbose
