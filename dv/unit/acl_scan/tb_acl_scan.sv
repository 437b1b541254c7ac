// ACL scan bench on the small build.
module tb_acl_scan;

  tb_acl_scan_bench #(
      .Build (wg_pkg::BUILD_SMALL),
      .Passes(4)
  ) u_bench ();

endmodule
