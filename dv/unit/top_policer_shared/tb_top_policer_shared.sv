// One policer shared by every Ethernet port, with frames started in the same cycle.
module tb_top_policer_shared;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  // The watchdog covers the slowest run the scenario can draw, about 750,000 cycles: 62,000 to
  // bring up and arm, 30 idle gaps of 13,000, 120 rounds of up to 2,450 (1,505 until quiet and
  // a pause of up to 900) and 3,000 to read back the counters. A typical run takes 600,000.
  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenPolicerShared),
      .TrafficCycles(0),
      .CanGap(18800),
      .EthPorts(32'hF),
      .CanPorts(32'h0),
      .MinimumOnly(0),
      .Watchdog(800000),
      .ArmLead(42000)
  ) u_harness ();

endmodule
