# CLOCK
# Times are in picoseconds, the unit of the ASAP7 cell libraries.

set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT BUDGET
# Logic outside the unit may use up to 30% of the period on either side of
# every port, which sets the maximum delays. The shortest path through a
# port is a neighbour's flop wired straight to it, so the minimum delays are
# zero and leave that flop's clock to output time as hold margin.

set port_max [expr {0.3 * $clock_period}]
set port_min 0

# PORT CLOCK
# In the chip every port of a unit faces a flop of another unit on the same
# clock tree, so a layout times its ports from that tree rather than from
# the ideal edge. With WG_PORT_CLOCK set to tree, as the layout settings do
# for every unit and for the top, the port delays count from the arrival of
# clk_i at the clock pin of the first register in name order. That pin
# follows the tree at each corner, which one source latency cannot. Synthesis
# leaves it unset, and with an ideal clock the two coincide.

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set port_reference {}

if {[info exists ::env(WG_PORT_CLOCK)]} {
  if {$::env(WG_PORT_CLOCK) ne "tree"} {
    error "WG_PORT_CLOCK is $::env(WG_PORT_CLOCK), not tree"
  }
  set clock_pins {}
  foreach pin [all_registers -clock_pins] {
    lappend clock_pins [list [get_full_name $pin] $pin]
  }
  if {[llength $clock_pins] == 0} {
    error "WG_PORT_CLOCK: the design has no register clock pin"
  }
  set port_reference [lindex [lsort -index 0 $clock_pins] 0 1]
  puts "port clock: [get_full_name $port_reference]"
}

if {$port_reference ne ""} {
  set_input_delay -clock clk_i -reference_pin $port_reference -max $port_max $data_inputs
  set_input_delay -clock clk_i -reference_pin $port_reference -min $port_min $data_inputs
  set_output_delay -clock clk_i -reference_pin $port_reference -max $port_max $data_outputs
  set_output_delay -clock clk_i -reference_pin $port_reference -min $port_min $data_outputs
} else {
  set_input_delay -clock clk_i -max $port_max $data_inputs
  set_input_delay -clock clk_i -min $port_min $data_inputs
  set_output_delay -clock clk_i -max $port_max $data_outputs
  set_output_delay -clock clk_i -min $port_min $data_outputs
}

# RESET
# Where rst_ni is the asynchronous input of the reset synchronizer (the whole
# top and the synchronizer's own job), the layout settings set
# WG_RESET_INPUT to async and no path from it is timed. In every other unit
# rst_ni is the synchronizer's output, launched on clk_i, so it keeps the
# port delays above and its release is timed by the recovery and removal
# checks of the reset pins.
# Synthesis leaves WG_RESET_INPUT unset and does not time the reset either,
# because the reset net is buffered only at placement. Before that only the
# data pins are timed.

set reset_ports [get_ports -quiet rst_ni]
if {[info exists ::env(WG_RESET_INPUT)]} {
  set reset_input $::env(WG_RESET_INPUT)
} else {
  set reset_input async
}
if {$reset_input ni {async synchronized}} {
  error "WG_RESET_INPUT is $reset_input, not async or synchronized"
}
if {$reset_input eq "async" && [llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
