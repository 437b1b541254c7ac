// Policer bench on the large build.
module tb_policer_large;

  tb_policer_bench #(.Build(wg_pkg::BUILD_LARGE)) u_bench ();

endmodule
