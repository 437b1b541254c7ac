export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# The ports count from the clock pin of the phase counter's first bit, a
# leaf of the unit's own tree, because the drivers and loads of these ports
# inside wg_top hang on the same tree.
export WG_PORT_REFERENCE = phase_q[0]
