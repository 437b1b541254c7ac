// Uncorrectable ACL words before, at and after the winner under traffic.
module tb_top_ecc_winner;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenEccWinner),
      .TrafficCycles(10000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(400000),
      .ArmLead(42000)
  ) u_harness ();

endmodule
