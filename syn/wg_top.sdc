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
# clock tree. A layout of one unit may model that with WG_PORT_REFERENCE, set
# by its layout settings to the name of one of its own registers. The port
# delays then count from the arrival of clk_i at that register's clock pin,
# so they follow the tree at each corner, which one source latency cannot.
# Without it they count from the ideal edge, as in synthesis.

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

if {[info exists ::env(WG_PORT_REFERENCE)]} {
  set reference_pins {}
  foreach pin [all_registers -clock_pins] {
    if {[string first $::env(WG_PORT_REFERENCE) [get_full_name $pin]] == 0} {
      lappend reference_pins $pin
    }
  }
  if {[llength $reference_pins] != 1} {
    error "WG_PORT_REFERENCE $::env(WG_PORT_REFERENCE) names [llength $reference_pins] register clock pins, not one"
  }
  set reference_pin [lindex $reference_pins 0]
  set_input_delay -clock clk_i -reference_pin $reference_pin -max $port_max $data_inputs
  set_input_delay -clock clk_i -reference_pin $reference_pin -min $port_min $data_inputs
  set_output_delay -clock clk_i -reference_pin $reference_pin -max $port_max $data_outputs
  set_output_delay -clock clk_i -reference_pin $reference_pin -min $port_min $data_outputs
} else {
  set_input_delay -clock clk_i -max $port_max $data_inputs
  set_input_delay -clock clk_i -min $port_min $data_inputs
  set_output_delay -clock clk_i -max $port_max $data_outputs
  set_output_delay -clock clk_i -min $port_min $data_outputs
}

# RESET
# No path from rst_ni is timed. The port is asynchronous, its release is
# synchronized inside the block, and its net is buffered only at placement.

set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
