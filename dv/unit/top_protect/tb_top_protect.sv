// Writes that would touch the active view or the locked shadow are refused.
module tb_top_protect;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenProtect),
      .TrafficCycles(20000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(300000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
