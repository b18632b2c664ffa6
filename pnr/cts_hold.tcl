# hold repair without the flow's cap on buffers
# A register clocked later than the one that the port delays count from needs a hold buffer on each of its input
# bits, and on a wide input bus these can pass the 20 % of cells that repair_timing allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement -verbose
