# Hold repair after the clock tree, with room for more buffers than the default fifth of the
# cells. The unit's ports sit almost straight on registers that see the clock early or late in the
# tree, so nearly every port bit needs its own delay.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
