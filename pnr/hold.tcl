# Hold is repaired a second time with a larger budget of delay cells. The
# stock repair stops at a fifth of the cell count, which ran out on the
# lookup controller.

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
