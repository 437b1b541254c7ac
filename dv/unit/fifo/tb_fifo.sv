// Unit test of the FIFO against a queue model on several depths.
module tb_fifo;

  localparam int unsigned NumDepths = 5;
  localparam int unsigned Depths[NumDepths] = '{1, 2, 3, 4, 16};
  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  logic start;
  logic [NumDepths-1:0] done;
  int errors[NumDepths];
  int pops[NumDepths];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar index = 0; index < NumDepths; index++) begin : gen_depth
    fifo_depth_check #(
        .Depth(Depths[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .pops_o  (pops[index])
    );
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
    @(posedge clk);
    #1;
    start = 1'b1;
    wait (&done);
    total = 0;
    for (int index = 0; index < NumDepths; index++) begin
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

endmodule
