// Resets in mid-traffic, mid-frame, in a walk and with a command in flight, and accesses in the open cycle.
module tb_top_reset;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenResetCorner),
      .TrafficCycles(20000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(400000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
