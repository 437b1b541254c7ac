// Log records of minimum-size frames on every port of the small build, ring full, FIFO full,
// an error response, ENABLE toggles and a reset with writes outstanding.
module tb_top_log;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenLog),
      .TrafficCycles(0),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(1),
      .Watchdog(700000),
      .ArmLead(42000)
  ) u_harness ();

endmodule
