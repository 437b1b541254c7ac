// Uncorrectable policer state, policer configuration and rule counter words with frames in flight.
module tb_top_ecc_rmw;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenEccRmw),
      .TrafficCycles(20000),
      .CanGap(4000),
      .EthPorts(32'hF),
      .CanPorts(32'hF),
      .MinimumOnly(0),
      .Watchdog(500000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
