// Flow meter bench on the small build: commands, walk, sync, traffic, flags, ECC and scrub.
module tb_flow_meter;

  tb_flow_meter_bench #(.Build(wg_pkg::BUILD_SMALL)) u_bench ();

endmodule
