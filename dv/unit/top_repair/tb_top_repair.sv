// Repairs of trie, label and ACL words under traffic, refused repairs of the active view, and the flip that hands them over.
module tb_top_repair;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenRepair),
      .TrafficCycles(10000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(600000),
      .ArmLead(42000)
  ) u_harness ();

endmodule
