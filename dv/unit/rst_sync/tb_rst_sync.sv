// Unit test of the reset synchronizer with resets at random instants.
module tb_rst_sync;

  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned NumResets = 200;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Stages = 2;

  logic clk;
  logic rst_n;
  logic rst_sync_n;

  wg_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("TEST FAILED: %s", what);
    end
  endtask

  // STIMULUS AND CHECKS

  initial begin
    int unsigned seed;
    int edges;
    // The simulator seeds $urandom itself; +seed= overrides it.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    rst_n  = 1'b0;
    #23;
    for (int reset = 0; reset < NumResets; reset++) begin
      // Release between edges, then count edges until rst_no rises.
      @(posedge clk);
      #(0.5 + $urandom_range(8));
      rst_n = 1'b1;
      #0.1;
      if (rst_sync_n !== 1'b0) begin
        fail("released with rst_ni");
      end
      edges = 0;
      while (edges < 5 && rst_sync_n !== 1'b1) begin
        @(posedge clk);
        #0.1;
        edges++;
      end
      if (edges != Stages) begin
        fail($sformatf("released after %0d edges", edges));
      end

      // Assert off the clock edge, it must act at once.
      repeat ($urandom_range(6) + 1) @(posedge clk);
      #(0.5 + $urandom_range(8));
      rst_n = 1'b0;
      #0.1;
      if (rst_sync_n !== 1'b0) begin
        fail("not asserted at once");
      end
      repeat ($urandom_range(3)) @(posedge clk);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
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
