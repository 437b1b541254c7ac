// Log record builder unit test over the large, small and formal builds at once.
module tb_log_rec;
  import wg_pkg::*;

  localparam longint unsigned Cycles = 20000;
  localparam longint unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic done_large;
  logic done_small;
  logic done_formal;
  int   errors_large;
  int   errors_small;
  int   errors_formal;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  log_rec_bench #(
      .Build (BUILD_LARGE),
      .Cycles(Cycles)
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_large),
      .errors(errors_large)
  );

  log_rec_bench #(
      .Build (BUILD_SMALL),
      .Cycles(Cycles)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_small),
      .errors(errors_small)
  );

  log_rec_bench #(
      .Build (BUILD_FORMAL),
      .Cycles(Cycles)
  ) u_formal (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_formal),
      .errors(errors_formal)
  );

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (done_large && done_small && done_formal);
    @(negedge clk);
    if (errors_large + errors_small + errors_formal == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors_large + errors_small + errors_formal);
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
