// Random stimulus for the gate divider proof harness, its properties checked in simulation.
module tb_fv_gate_divider;
  import wg_pkg::*;
  import wg_gate_pkg::*;

  localparam int unsigned Divisions = 3000;
  localparam int unsigned RunCycles = TimeW + 4;
  localparam int unsigned Watchdog = Divisions * (RunCycles + 4) + 1000;

  logic clk;
  logic rst_n;
  logic [TimeW-1:0] dividend;
  logic [CycleSumW-1:0] divisor;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_gate_divider_fv u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dividend_i  (dividend),
      .divisor_i   (divisor),
      .fail_count_o(fail_count)
  );

  // STIMULUS
  // Each division starts after a reset. Divisors and dividends of every size, a third of the
  // dividends below twice the divisor as in the proof, and some exactly at the divisor.

  function automatic logic [CycleSumW-1:0] random_divisor();
    logic [CycleSumW-1:0] value;
    void'(std::randomize(value));
    value = value >> $urandom_range(0, CycleSumW - 1);
    return (value == '0) ? CycleSumW'(1) : value;
  endfunction

  function automatic logic [TimeW-1:0] random_dividend(logic [CycleSumW-1:0] d);
    logic [TimeW-1:0] value;
    void'(std::randomize(value));
    case ($urandom_range(0, 5))
      0, 1: return value % (TimeW'(d) << 1);
      2: return TimeW'(d) * TimeW'($urandom_range(0, 3));
      3: return TimeW'(d) - 1'b1;
      default: return value >> $urandom_range(0, TimeW - 1);
    endcase
  endfunction

  // COVERAGE

  int unsigned done_count;
  int unsigned below_bound;
  int unsigned exact;

  always @(posedge clk) begin
    if (rst_n && u_fv.done) begin
      done_count++;
      below_bound += 32'(u_fv.dividend_q < (TimeW'(u_fv.divisor_q) << 1));
      exact += 32'(u_fv.remainder == '0);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    dividend = '0;
    divisor = CycleSumW'(1);
    done_count = 0;
    below_bound = 0;
    exact = 0;
    for (int run = 0; run < Divisions; run++) begin
      rst_n = 1'b0;
      divisor = random_divisor();
      dividend = random_dividend(divisor);
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (RunCycles) @(negedge clk);
    end
    $display("%0d divisions, %0d below twice the divisor, %0d exact", done_count, below_bound,
             exact);
    if (done_count != Divisions || below_bound == 0 || exact == 0) begin
      $display("TEST FAILED: a property left untriggered");
    end else if (fail_count != 0) begin
      $display("TEST FAILED: %0d property failures", fail_count);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
