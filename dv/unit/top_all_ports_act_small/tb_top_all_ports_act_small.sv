// Activations on a boundary and mid-slot under minimum-size frames on every port of the small build.
module tb_top_all_ports_act_small;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenActCorner),
      .TrafficCycles(20000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(1),
      .Watchdog(400000),
      .LogOn(1),
      .ArmLead(42000)
  ) u_harness ();

endmodule
