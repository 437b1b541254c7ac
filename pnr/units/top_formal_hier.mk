export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# The netlist keeps every unit as a module, and so does the layout
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1

# rst_ni reaches only the reset synchronizer
export WG_RESET_INPUT = async
