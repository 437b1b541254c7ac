// Large build under the top-level harness, scenario and traffic set by plusargs.
module tb_top_large;
  import wg_pkg::*;

  wg_top_harness #(
      .Build(BUILD_LARGE)
  ) u_harness ();

endmodule
