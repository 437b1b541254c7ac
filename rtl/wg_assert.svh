// Assertion macros shared by every module.
`ifndef WG_ASSERT_SVH
`define WG_ASSERT_SVH

`ifndef SYNTHESIS
`define WG_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");
`define WG_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define WG_ASSERT(name, prop)
`define WG_COVER(name, prop)
`endif

`endif
