// Release-line unit test over the large, small and formal builds at once.
module tb_release;
  import wg_pkg::*;

  localparam longint unsigned Cycles = 200000;
  localparam longint unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic done_large;
  logic done_small;
  logic done_formal;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  release_bench #(
      .Build (BUILD_LARGE),
      .Cycles(Cycles)
  ) u_large (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_large)
  );

  release_bench #(
      .Build (BUILD_SMALL),
      .Cycles(Cycles)
  ) u_small (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_small)
  );

  release_bench #(
      .Build (BUILD_FORMAL),
      .Cycles(Cycles)
  ) u_formal (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_formal)
  );

  initial begin
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (done_large && done_small && done_formal);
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
