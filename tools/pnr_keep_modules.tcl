# Every step keeps the module ports of a hierarchical netlist as they are:
# buffers, ties, clock trees and new logic stay on one side of a port. Without
# it the router's netlist gets new module ports (a reset buffer tree in the
# top feeding the units, say), and the units no longer match their boxes.
set_opt_config -keep_module_ports 1

# Dead logic stays. The floorplan script calls eliminate_dead_logic with no
# variable to turn it off, so the command is replaced by a message. Its removal
# cut unit outputs whose loads were all dead from nets that still reach other
# units' input pins.
proc eliminate_dead_logic {args} {
  puts "eliminate_dead_logic: skipped, the units are proved at their ports"
}
