// Timebase steps backward and forward across a pending activation, and past it in the walk.
module tb_top_step;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenStep),
      .TrafficCycles(10000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(600000),
      .LogOn(1),
      .ArmLead(42000)
  ) u_harness ();

endmodule
