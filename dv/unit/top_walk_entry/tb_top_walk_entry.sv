// A wrong trie entry in the shadow rejects the arm on the checksum, and the restored one flips.
module tb_top_walk_entry;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenWalkEntry),
      .TrafficCycles(10000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(600000),
      .LogOn(1),
      .ArmLead(42000)
  ) u_harness ();

endmodule
