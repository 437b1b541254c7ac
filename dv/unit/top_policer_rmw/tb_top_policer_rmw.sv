// A frame end swept across the policer check of another port, from 80 cycles before to 80 after.
module tb_top_policer_rmw;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenPolicerRmw),
      .TrafficCycles(0),
      .CanGap(18800),
      .EthPorts(32'h3),
      .CanPorts(32'h0),
      .MinimumOnly(0),
      .Watchdog(900000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
