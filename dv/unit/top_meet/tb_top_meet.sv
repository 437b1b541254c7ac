// Counter clears, interrupt clears and their events taking effect in one cycle.
module tb_top_meet;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenMeet),
      .TrafficCycles(10000),
      .CanGap(2000),
      .EthPorts(32'hE),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(1500000),
      .LogOn(1),
      .ArmLead(42000)
  ) u_harness ();

endmodule
