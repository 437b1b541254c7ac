// One 1G port and one CAN port end to end on the small build.
module tb_top_e2e;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenE2e),
      .TrafficCycles(80000),
      .CanGap(18800),
      .EthPorts(32'h1),
      .CanPorts(32'h1),
      .MinimumOnly(0),
      .Watchdog(300000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
