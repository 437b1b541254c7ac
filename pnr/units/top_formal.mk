export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# rst_ni reaches only the reset synchronizer
export WG_RESET_INPUT = async
