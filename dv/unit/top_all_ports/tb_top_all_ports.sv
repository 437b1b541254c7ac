// Minimum-size frames on every port of the large build with shadow writes running.
module tb_top_all_ports;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_LARGE),
      .Scenario(ScenAllPorts),
      .TrafficCycles(40000),
      .CanGap(4400),
      .EthPorts(32'h3FF),
      .CanPorts(32'hFFFF),
      .MinimumOnly(1),
      .Watchdog(600000),
      .ArmLead(122000),
      .LogOn(1)
  ) u_harness ();

endmodule
