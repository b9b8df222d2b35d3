# Hold repair after the clock tree, without the flow's cap on hold buffers
# Every input may change right at the clock edge, while the registers behind it see the clock after
# the tree's insertion delay, so each input path needs about that much delay. The default cap of a
# fifth of the instances stops short on blocks whose inputs go straight into registers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
