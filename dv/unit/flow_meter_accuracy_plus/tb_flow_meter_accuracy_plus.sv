// Flow meter accuracy over 1 ms windows with the timebase increment trimmed by +100 ppm.
module tb_flow_meter_accuracy_plus;

  tb_flow_meter_bench #(
      .Build   (wg_pkg::BUILD_SMALL),
      .Accuracy(1'b1),
      .TrimPpm (100)
  ) u_bench ();

endmodule
