# Hold is repaired a second time with a larger budget of delay cells. Port
# bits that go straight into flops need about the clock insertion delay of
# padding, because the inputs have a minimum delay of zero, and the stock
# repair stops at a fifth of the cell count.

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
