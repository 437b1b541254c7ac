# Every step keeps the module ports of a hierarchical netlist as they are:
# buffers, ties, clock trees and new logic stay on one side of a port. Without
# it the router's netlist gets new module ports (a reset buffer tree in the
# top feeding the units, say), and the units no longer match their boxes.
set_opt_config -keep_module_ports 1

# Dead logic is left in place. Its removal cuts a unit output whose loads are
# all dead from the net that still reaches the other units' input pins, and
# the glue then has undriven nets at the pins that its proof compares.
if {[info commands eliminate_dead_logic] ne "" && [info commands flow_eliminate_dead_logic] eq ""} {
  rename eliminate_dead_logic flow_eliminate_dead_logic
  proc eliminate_dead_logic {args} {
    puts "eliminate_dead_logic: skipped, the units are proved at their ports"
  }
}
