// Register file bench on the small build.
module tb_host_regs;

  tb_host_regs_bench #(.Build(wg_pkg::BUILD_SMALL)) u_bench ();

endmodule
