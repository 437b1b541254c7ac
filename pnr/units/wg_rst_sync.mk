# The unit is too small for the power straps at any utilization, so its die
# and core are set instead.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 12 12
export CORE_AREA = 2 2 10 10

# rst_ni is the synchronizer's asynchronous input and clears both of its
# flops, which have no other reset, so no reset pin is timed.
export WG_RESET_INPUT = async
export PNR_RESET_CHECKS = none
