// Unit test of the timebase against a plain 96-bit model.
module tb_timebase;

  localparam int unsigned NumCycles = 8000;
  localparam int unsigned WatchdogCycles = 12000;
  localparam int unsigned ReqLat = 5;  // request in c shows in time_o of c+5
  localparam logic [63:0] Incr400 = 64'h0000_0002_8000_0000;
  localparam logic [63:0] TrimStep = Incr400 / 10000;  // 100 ppm

  logic clk;
  logic rst_n;
  logic [63:0] incr;
  logic adjust_valid;
  logic [31:0] adjust;
  logic step_valid;
  logic [63:0] step_value;
  logic [63:0] time_now;
  logic [63:0] time_next;
  logic [63:0] timer_cmp;
  logic timer_irq;
  logic jump;
  logic [7:0] jump_gen;

  wg_timebase u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .incr_i        (incr),
      .adjust_valid_i(adjust_valid),
      .adjust_i      (adjust),
      .step_valid_i  (step_valid),
      .step_i        (step_value),
      .time_o        (time_now),
      .time_next_o   (time_next),
      .jump_o        (jump),
      .jump_gen_o    (jump_gen),
      .timer_cmp_i   (timer_cmp),
      .timer_irq_o   (timer_irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // NEXT VALUE ASSERTION

  property p_next_exact;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> (time_now == $past(
        time_next
    ));
  endproperty
  a_next_exact :
  assert property (p_next_exact)
  else $display("TEST FAILED: time_next_o differs from the next time_o");

  // MODEL
  // Inputs of cycle c drive the model step into cycle c + ReqLat.

  typedef struct {
    logic [63:0] incr;
    logic adjust_valid;
    logic [31:0] adjust;
    logic step_valid;
    logic [63:0] step_value;
    logic [63:0] timer_cmp;
  } inputs_t;

  inputs_t history[int];
  logic [95:0] model[int];
  int errors;

  function automatic inputs_t inputs_of(input int cycle);
    inputs_t none;
    none.incr = '0;
    none.adjust_valid = 1'b0;
    none.adjust = '0;
    none.step_valid = 1'b0;
    none.step_value = '0;
    none.timer_cmp = '1;
    if (history.exists(cycle)) begin
      return history[cycle];
    end
    return none;
  endfunction

  function automatic logic [95:0] model_at(input int cycle);
    inputs_t cause;
    logic [95:0] value;
    if (cycle <= 0) begin
      return '0;
    end
    if (model.exists(cycle)) begin
      return model[cycle];
    end
    cause = inputs_of(cycle - ReqLat);
    if (cause.step_valid) begin
      value = {cause.step_value, 32'h0};
    end else begin
      value = model_at(cycle - 1) + {32'h0, cause.incr};
      if (cause.adjust_valid) begin
        value = value + {{32{cause.adjust[31]}}, cause.adjust, 32'h0};
      end
    end
    model[cycle] = value;
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("TEST FAILED: %s", what);
    end
  endtask

  // STIMULUS

  initial begin
    int unsigned seed;
    int cycle;
    int adjusts;
    int steps;
    int jumps;
    logic [7:0] gen_expected;
    logic jump_expected;
    logic [63:0] expected;
    inputs_t now;
    // The simulator seeds $urandom itself; +seed= overrides it.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    adjusts = 0;
    steps = 0;
    jumps = 0;
    gen_expected = '0;
    rst_n = 1'b0;
    incr = '0;
    adjust_valid = 1'b0;
    adjust = '0;
    step_valid = 1'b0;
    step_value = '0;
    timer_cmp = '1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;

    while (cycle < NumCycles) begin
      // Checks of this cycle
      expected = model_at(cycle) [95:32];
      if (time_now !== expected) begin
        fail($sformatf("cycle %0d: time %h, expected %h", cycle, time_now, expected));
      end
      expected = model_at(cycle + 1) [95:32];
      if (time_next !== expected) begin
        fail($sformatf("cycle %0d: time_next %h, expected %h", cycle, time_next, expected));
      end
      if (cycle > 0 && timer_irq !== (time_now >= inputs_of(cycle - 1).timer_cmp)) begin
        fail($sformatf("cycle %0d: timer_irq %b", cycle, timer_irq));
      end

      // A step or adjust of cycle c counts in the first cycle of its time, c + ReqLat
      jump_expected = inputs_of(cycle - ReqLat).step_valid ||
          inputs_of(cycle - ReqLat).adjust_valid;
      gen_expected += 8'(jump_expected);
      jumps += int'(jump_expected);
      if (jump !== jump_expected || jump_gen !== gen_expected) begin
        fail($sformatf(
             "cycle %0d: jump %b generation %0d, expected %b %0d",
             cycle,
             jump,
             jump_gen,
             jump_expected,
             gen_expected
             ));
      end

      // Inputs of this cycle
      if (cycle == 10) begin
        incr = Incr400;
      end else if (cycle > 10 && $urandom_range(49) == 0) begin
        case ($urandom_range(
            5
        ))
          0: incr = Incr400;
          1: incr = Incr400 + TrimStep;
          2: incr = Incr400 - TrimStep;
          3: incr = Incr400 + 64'($urandom_range(int'(TrimStep)));
          4: incr = Incr400 - 64'($urandom_range(int'(TrimStep)));
          default: incr = {32'h0, $urandom()};
        endcase
      end
      if (cycle >= 3000 && cycle < 3400) begin
        incr = 64'hFFFF_FFF0_C000_0000;  // carries into the high word every cycle
      end
      adjust_valid = (cycle > 20) && ($urandom_range(29) == 0);
      case ($urandom_range(
          3
      ))
        0: adjust = $urandom_range(1000);
        1: adjust = -$urandom_range(1000);
        2: adjust = 32'h8000_0000;
        default: adjust = $urandom();
      endcase
      step_valid = (cycle > 20) && ($urandom_range(79) == 0);
      case ($urandom_range(
          4
      ))
        0: step_value = model_at(cycle) [95:32] + 64'($urandom_range(100000));
        1: step_value = model_at(cycle) [95:32] - 64'($urandom_range(100000));
        2: step_value = 64'h0000_0000_FFFF_FFF0;
        3: step_value = 64'hFFFF_FFFF_FFFF_FF00;
        default: step_value = {$urandom(), $urandom()};
      endcase
      if ($urandom_range(3) == 0) begin
        timer_cmp = model_at(cycle) [95:32] + 64'($urandom_range(40)) - 64'd20;
      end
      adjusts += int'(adjust_valid && !step_valid);
      steps += int'(step_valid);
      now.incr = incr;
      now.adjust_valid = adjust_valid && !step_valid;
      now.adjust = adjust;
      now.step_valid = step_valid;
      now.step_value = step_value;
      now.timer_cmp = timer_cmp;
      history[cycle] = now;

      @(posedge clk);
      #1;
      cycle++;
    end

    $display("%0d cycles, %0d adjusts, %0d steps, %0d jumps", cycle, adjusts, steps, jumps);
    if (adjusts < 50 || steps < 20) begin
      fail("too few adjusts or steps");
    end
    if (jumps <= 256) begin
      fail("the jump generation never wrapped");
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
