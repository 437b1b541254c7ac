// Unit test of the interrupt status and lines against a model.
module tb_irq;

  import wg_pkg::NumIrq;
  import wg_pkg::IRQ_STREAM;

  localparam int unsigned NumCycles = 4000;
  localparam int unsigned WatchdogCycles = 6000;

  logic clk;
  logic rst_n;
  logic [NumIrq-1:0] set;
  logic [NumIrq-1:0] level;
  logic [NumIrq-1:0] clear;
  logic [NumIrq-1:0] enable;
  logic block_rise;
  logic close_rise;
  logic [NumIrq-1:0] status;
  logic [NumIrq-1:0] irq;

  wg_irq u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .set_i       (set),
      .level_i     (level),
      .clear_i     (clear),
      .enable_i    (enable),
      .block_rise_i(block_rise),
      .close_rise_i(close_rise),
      .status_o    (status),
      .irq_o       (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [NumIrq-1:0] random_bits(input int unsigned one_in);
    logic [NumIrq-1:0] value;
    for (int index = 0; index < NumIrq; index++) begin
      value[index] = ($urandom_range(one_in - 1) == 0);
    end
    return value;
  endfunction

  // MODEL AND STIMULUS

  initial begin
    int unsigned seed;
    int errors;
    int raised;
    int stream_sets;
    logic [NumIrq-1:0] sticky;
    logic [NumIrq-1:0] level_seen;
    logic [NumIrq-1:0] irq_expected;
    // The simulator seeds $urandom itself; +seed= overrides it.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    raised = 0;
    stream_sets = 0;
    sticky = '0;
    level_seen = '0;
    irq_expected = '0;
    rst_n = 1'b0;
    set = '0;
    level = '0;
    clear = '0;
    enable = '0;
    block_rise = 1'b0;
    close_rise = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int cycle = 0; cycle < NumCycles; cycle++) begin
      if (status !== (sticky | level_seen) || irq !== irq_expected) begin
        errors++;
        if (errors <= 10) begin
          $display("TEST FAILED: cycle %0d: status %b irq %b, expected %b %b", cycle, status, irq,
                   sticky | level_seen, irq_expected);
        end
      end
      raised += $countones(irq);

      set = random_bits(12);
      clear = random_bits(4);
      // The stream cause also comes from the flag rises, alone or with its set bit
      block_rise = $urandom_range(15) == 0;
      close_rise = $urandom_range(15) == 0;
      if ($urandom_range(7) == 0) begin
        level = random_bits(3);
      end
      if ($urandom_range(31) == 0) begin
        enable = random_bits(2);
      end

      sticky = (sticky & ~clear) | set;
      if (block_rise || close_rise) begin
        sticky[IRQ_STREAM] = 1'b1;
        stream_sets++;
      end
      level_seen   = level;
      irq_expected = (sticky | level) & enable;
      @(posedge clk);
      #1;
    end

    if (raised == 0) begin
      errors++;
      $display("TEST FAILED: no interrupt line was ever raised");
    end
    if (stream_sets == 0) begin
      errors++;
      $display("TEST FAILED: no flag rise was driven");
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
