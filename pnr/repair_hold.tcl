# Hold repair after the clock tree, with room for more buffers than the default fifth of the
# cells. The unit's inputs go almost straight into registers that see the clock late in the tree,
# so nearly every input bit needs its own delay.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
