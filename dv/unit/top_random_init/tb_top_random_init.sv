// Decisions from a random initial state before the first activation.
module tb_top_random_init;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenRandomInit),
      .TrafficCycles(30000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(300000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
