// Each interrupt cause raised by its own source, masked, cleared and seen on its own line.
module tb_top_irq;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenIrq),
      .TrafficCycles(0),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(1),
      .Watchdog(900000),
      .ArmLead(42000)
  ) u_harness ();

endmodule
