// A two-kick insert held in DRAIN moves entries of both views while traffic looks them up across the flip.
module tb_top_cuckoo_flip;
  import wg_pkg::*;
  import wg_tb_pkg::*;

  wg_top_harness #(
      .Build(BUILD_SMALL),
      .Scenario(ScenCuckooFlip),
      .TrafficCycles(10000),
      .CanGap(2000),
      .EthPorts(32'hF),
      .CanPorts(32'hFF),
      .MinimumOnly(1),
      .Watchdog(600000),
      .LogOn(1),
      .ArmLead(42000)
  ) u_harness ();

endmodule
