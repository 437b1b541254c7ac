# The unit is too small for the power straps at any utilization, so its die
# and core are set instead.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 12 12
export CORE_AREA = 2 2 10 10
