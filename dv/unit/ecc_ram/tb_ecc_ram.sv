// Unit test of the ECC RAM over a list of widths.
module tb_ecc_ram;

  localparam int unsigned NumWidths = 11;
  localparam int unsigned Widths[NumWidths] = '{8, 32, 45, 64, 69, 128, 138, 257, 273, 292, 552};
  localparam int unsigned Depths[NumWidths] = '{16, 32, 16, 64, 16, 16, 16, 16, 8, 16, 16};
  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  logic start;
  logic [NumWidths-1:0] done;
  int errors[NumWidths];
  int reads[NumWidths];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar index = 0; index < NumWidths; index++) begin : gen_width
    ecc_width_check #(
        .DataW(Widths[index]),
        .Depth(Depths[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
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
    start = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total = 0;
    for (int index = 0; index < NumWidths; index++) begin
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
