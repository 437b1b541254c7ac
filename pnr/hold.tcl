# Second hold repair after the clock tree, with a larger buffer budget.
# A unit with thousands of port bits that go straight into flops needs about
# two delay cells a bit at both corners, because the inputs have a minimum
# delay of zero and the tree puts 70 to 110 ps on the capturing clocks. The
# stock repair stops at a fifth of the cell count.

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
