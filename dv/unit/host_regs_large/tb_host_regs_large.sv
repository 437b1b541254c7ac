// Register file bench on the large build.
module tb_host_regs_large;

  tb_host_regs_bench #(.Build(wg_pkg::BUILD_LARGE)) u_bench ();

endmodule
