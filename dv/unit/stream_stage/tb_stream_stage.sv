// Stream stage unit test over the large, small and formal builds at once.
module tb_stream_stage;
  import wg_pkg::*;

  localparam int unsigned Slots = 4000;
  localparam int unsigned Watchdog = (Slots + 8) * SlotCycles;

  logic clk;
  logic rst_n;
  logic done_large;
  logic done_small;
  logic done_formal;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  stream_stage_bench #(
      .Build(BUILD_LARGE),
      .Slots(Slots)
  ) u_large (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_large)
  );

  stream_stage_bench #(
      .Build(BUILD_SMALL),
      .Slots(Slots)
  ) u_small (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_small)
  );

  stream_stage_bench #(
      .Build(BUILD_FORMAL),
      .Slots(Slots)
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
