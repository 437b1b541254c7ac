# CLOCK
# The decoder has no clock of its own, so it is timed against a virtual
# clock of the core period. Times are in picoseconds.

set clock_period 2500
create_clock -name clk_i -period $clock_period

# PORT BUDGET
# The code word comes from a fakeram read port (218 ps after the clock at the
# slow corner) through the RAM wrapper's row select, and the data goes to
# the read register of the SECDED wrapper, which needs its setup time.

set_input_delay -clock clk_i -max 400 [all_inputs]
set_input_delay -clock clk_i -min 0 [all_inputs]
set_output_delay -clock clk_i -max 100 [all_outputs]
set_output_delay -clock clk_i -min 0 [all_outputs]
