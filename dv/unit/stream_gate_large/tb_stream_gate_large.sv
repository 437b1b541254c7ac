// Stream gate bench on the large build, for the restart time of 64 records.
module tb_stream_gate_large;

  tb_stream_gate_bench #(.Build(wg_pkg::BUILD_LARGE)) u_bench ();

endmodule
