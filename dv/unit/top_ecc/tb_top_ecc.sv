// A single-bit error in a label word, read by one test lookup.
module tb_top_ecc;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenEcc),
      .TrafficCycles(10000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(300000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
