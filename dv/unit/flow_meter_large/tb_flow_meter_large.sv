// Flow meter bench on the large build.
module tb_flow_meter_large;

  tb_flow_meter_bench #(.Build(wg_pkg::BUILD_LARGE)) u_bench ();

endmodule
