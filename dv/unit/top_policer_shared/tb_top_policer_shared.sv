// One policer shared by every Ethernet port, with frames started in the same cycle.
module tb_top_policer_shared;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenPolicerShared),
      .TrafficCycles(0),
      .CanGap(18800),
      .EthPorts(32'hF),
      .CanPorts(32'h0),
      .MinimumOnly(0),
      .Watchdog(600000),
      .ArmLead(42000)
  ) u_harness ();

endmodule
