# Hold repair after the clock tree

# Pad hold past the flow's limit of 20 % new buffers. The ports' minimum
# delays count from the ideal clock edge while the tree puts 150 to 200 ps
# of latency at the registers, and the 50 ps uncertainty holds for hold too,
# so every input path and many short register paths need padding.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
