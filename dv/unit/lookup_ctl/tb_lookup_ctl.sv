// Lookup control unit test over the large and small builds at once.
module tb_lookup_ctl;
  import wg_pkg::*;

  localparam int unsigned Slots = 3000;
  localparam int unsigned Watchdog = (Slots + 8) * SlotCycles;

  logic clk;
  logic rst_n;
  logic done_large;
  logic done_small;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  lookup_ctl_bench #(
      .Build(BUILD_LARGE),
      .Slots(Slots)
  ) u_large (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_large)
  );

  lookup_ctl_bench #(
      .Build(BUILD_SMALL),
      .Slots(Slots)
  ) u_small (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_small)
  );

  initial begin
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (done_large && done_small);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
