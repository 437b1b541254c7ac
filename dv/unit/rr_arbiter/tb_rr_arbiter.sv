// Unit test of the round-robin arbiter against a search model on several widths.
module tb_rr_arbiter;

  localparam int unsigned NumWidths = 6;
  localparam int unsigned Widths[NumWidths] = '{1, 2, 3, 5, 11, 61};
  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  logic start;
  logic [NumWidths-1:0] done;
  int errors[NumWidths];
  int grants[NumWidths];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar index = 0; index < NumWidths; index++) begin : gen_width
    rr_arbiter_width_check #(
        .Width(Widths[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .grants_o(grants[index])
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
