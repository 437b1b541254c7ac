// Frame-end unit test on the two Ethernet ports of the formal build.
module tb_frame_end_formal;
  import wg_pkg::*;

  tb_frame_end #(.Build(BUILD_FORMAL)) u_bench ();

endmodule
