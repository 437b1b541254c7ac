// Policer bench on the small build: commands, walk, sync, traffic, flipped words and scrub.
module tb_policer;

  tb_policer_bench #(.Build(wg_pkg::BUILD_SMALL)) u_bench ();

endmodule
