export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# The tree of the first try reached its flops after 289 to 293 ps.
export WG_PORT_LATENCY_PS = 290
