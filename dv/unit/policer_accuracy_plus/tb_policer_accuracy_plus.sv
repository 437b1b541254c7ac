// Policer accuracy over 1 ms windows with the timebase increment trimmed by +100 ppm.
module tb_policer_accuracy_plus;

  tb_policer_bench #(
      .Build   (wg_pkg::BUILD_SMALL),
      .Accuracy(1'b1),
      .TrimPpm (100)
  ) u_bench ();

endmodule
