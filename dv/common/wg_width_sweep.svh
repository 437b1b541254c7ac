// SWEEP DRIVER
// The bench declares NumChecks and WatchdogCycles, and one check instance per entry drives done
// and errors. Benches without a reset leave rst_n unconnected.

logic clk;
logic rst_n;
logic start;
logic [NumChecks-1:0] done;
int errors[NumChecks];

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

initial begin
  int unsigned seed;
  int total;
  // The simulator seeds $urandom itself; +seed= overrides it.
  if ($value$plusargs("seed=%d", seed)) begin
    void'($urandom(seed));
  end
  start = 1'b0;
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  #1;
  rst_n = 1'b1;
  repeat (2) @(posedge clk);
  #1;
  start = 1'b1;
  wait (&done);
  total = 0;
  for (int index = 0; index < NumChecks; index++) begin
    total += errors[index];
  end
  if (total == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d mismatches", total);
  end
  $finish;
end

// WATCHDOG

initial begin
  repeat (WatchdogCycles) @(posedge clk);
  $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
  $finish;
end
