// Small build under the top-level harness, scenario and traffic set by plusargs.
module tb_top_small;
  import wg_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL)
  ) u_harness ();

endmodule
