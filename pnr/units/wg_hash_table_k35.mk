export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60

# The lookup's key flops take their inputs straight from the ports, and
# their hold slack at WC fell by about 19 ps from the global route's wires
# to the extracted ones, so repair here aims at 30 ps.
export HOLD_SLACK_MARGIN = 30
