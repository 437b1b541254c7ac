// Bursts of headers on one port that overflow its key queue and release queue.
module tb_top_overrun;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenOverrun),
      .TrafficCycles(0),
      .CanGap(2000),
      .EthPorts(32'hE),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(300000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
