// Stream gate bench on the small build: commands, walk, schedules under time jumps, flags and ECC.
module tb_stream_gate;

  tb_stream_gate_bench #(.Build(wg_pkg::BUILD_SMALL)) u_bench ();

endmodule
