// Dropped, repeated and early frame ends, a quiet port, the header timeout and frame ends during reset.
module tb_top_frame_end;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenFrameEnd),
      .TrafficCycles(20000),
      .CanGap(4000),
      .EthPorts(32'hF),
      .CanPorts(32'h0),
      .MinimumOnly(0),
      .Watchdog(700000),
      .ArmLead(42000),
      .LogOn(1)
  ) u_harness ();

endmodule
