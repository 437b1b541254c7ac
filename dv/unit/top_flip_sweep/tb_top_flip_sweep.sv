// Sixteen activations on the small build, one at each cycle position of a slot, under traffic.
module tb_top_flip_sweep;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenFlipSweep),
      .TrafficCycles(0),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(0),
      .Watchdog(1000000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
