// Activations on a boundary and mid-slot under minimum-size frames on every port of the large build.
module tb_top_all_ports_act;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_LARGE),
      .Scenario(ScenActCorner),
      .TrafficCycles(20000),
      .CanGap(4400),
      .EthPorts(32'h3FF),
      .CanPorts(32'hFFFF),
      .MinimumOnly(1),
      .Watchdog(900000),
      .ArmLead(122000)
  ) u_harness ();

endmodule
