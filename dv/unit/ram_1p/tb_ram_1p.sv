// Unit test of the one-port RAM wrapper on several sizes.
module tb_ram_1p;

  localparam int unsigned NumSizes = 6;
  localparam int unsigned Depths[NumSizes] = '{1024, 8192, 32, 600, 100, 64};
  localparam int unsigned Widths[NumSizes] = '{560, 283, 267, 70, 50, 16};
  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic start;
  logic [NumSizes-1:0] done;
  int errors[NumSizes];
  int reads[NumSizes];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar index = 0; index < NumSizes; index++) begin : gen_size
    ram_size_check #(
        .Width(Widths[index]),
        .Depth(Depths[index])
    ) u_check (
        .clk_i   (clk),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .reads_o (reads[index])
    );
  end

  initial begin
    int unsigned seed;
    int total;
    // The simulator seeds $urandom itself; +seed= overrides it.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
`ifdef WG_FAKERAM
    $display("macro composition above %0d bits", 4096);
`else
    $display("flop arrays only");
`endif
    start = 1'b0;
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total = 0;
    for (int index = 0; index < NumSizes; index++) begin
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
