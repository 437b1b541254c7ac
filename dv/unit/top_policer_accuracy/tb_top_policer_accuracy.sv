// Three policers of 10 Mb/s to 1 Gb/s over a 1 ms window with the timebase increment trimmed by 100 ppm.
module tb_top_policer_accuracy;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenPolicerAccuracy),
      .TrafficCycles(0),
      .CanGap(18800),
      .EthPorts(32'hF),
      .CanPorts(32'h0),
      .MinimumOnly(0),
      .Watchdog(800000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
