// Records of words found by scrub in the MAC label table: none for a corrected word, at
// least one for an uncorrectable word.
module tb_top_log_ue;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenLogUe),
      .TrafficCycles(0),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(1),
      .Watchdog(600000),
      .ArmLead(42000)
  ) u_harness ();

endmodule
