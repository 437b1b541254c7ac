# CLOCK
# Times are in picoseconds, the unit of the ASAP7 cell libraries.

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT BUDGET
# Logic outside the block may use up to 30% of the period on either side of
# every port, and a path through a port may also be as short as a flop.

set port_max [expr {0.3 * $clock_period}]
set port_min 0

# PORT CLOCK
# In the chip every port of a unit faces a flop of another unit on the same
# clock tree. A layout of one unit may model that with WG_PORT_LATENCY_PS,
# set by its layout settings to the insertion delay of its tree. The port
# delays then count from a virtual copy of clk_i with that source latency.
# Without it they count from clk_i, as in synthesis.

set port_clock clk_i
if {[info exists ::env(WG_PORT_LATENCY_PS)]} {
  set port_clock port_clk
  create_clock -name $port_clock -period $clock_period
  set_clock_latency -source $::env(WG_PORT_LATENCY_PS) [get_clocks $port_clock]
}

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock $port_clock -max $port_max $data_inputs
set_input_delay -clock $port_clock -min $port_min $data_inputs
set_output_delay -clock $port_clock -max $port_max $data_outputs
set_output_delay -clock $port_clock -min $port_min $data_outputs

# RESET
# No path from rst_ni is timed. The port is asynchronous, its release is
# synchronized inside the block, and its net is buffered only at placement.

set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
