// ACL scan bench on the large build, one short pass.
module tb_acl_scan_large;

  tb_acl_scan_bench #(
      .Build (wg_pkg::BUILD_LARGE),
      .Passes(1)
  ) u_bench ();

endmodule
