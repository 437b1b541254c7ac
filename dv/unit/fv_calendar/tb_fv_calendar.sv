// Random stimulus for the calendar proof harness, its properties checked in simulation.
module tb_fv_calendar;
  import wg_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic [NumPorts-1:0] req_valid;
  lookup_req_t [NumPorts-1:0] req;
  logic epoch;
  logic test_valid;
  lookup_req_t test_req;
  logic test_view;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_calendar_fv #(
      .Build(Build)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_i       (req),
      .epoch_i     (epoch),
      .test_valid_i(test_valid),
      .test_req_i  (test_req),
      .test_view_i (test_view),
      .fail_count_o(fail_count)
  );

  // STIMULUS
  // Each port has its own load level, drawn again every phase, so queues run empty, full and
  // overflowing. Every port takes its turn at a heavy load, so each seed overflows each queue.

  function automatic lookup_req_t random_req();
    logic [$bits(lookup_req_t)-1:0] bits;
    void'(std::randomize(bits));
    return lookup_req_t'(bits);
  endfunction

  localparam int unsigned PhaseCycles = 4000;

  int unsigned load[NumPorts];
  int unsigned stimulus_cycle = 0;

  always @(negedge clk) begin
    if (stimulus_cycle % PhaseCycles == 0) begin
      for (int p = 0; p < NumPorts; p++) begin
        if ((stimulus_cycle / PhaseCycles) % NumPorts == p) load[p] = $urandom_range(300, 900);
        else load[p] = $urandom_range(2, 40);
      end
    end
    stimulus_cycle++;
    for (int p = 0; p < NumPorts; p++) begin
      req_valid[p] <= $urandom_range(0, 999) < load[p];
      req[p] <= random_req();
    end
    epoch <= $urandom_range(0, 1);
    test_valid <= $urandom_range(0, 3) == 0;
    test_req <= random_req();
    test_view <= $urandom_range(0, 1);
  end

  // COVERAGE

  int unsigned dispatches[NumPorts];
  int unsigned overflows[NumPorts];
  int unsigned longest_waits[NumPorts];
  int unsigned tests;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        dispatches[p] += 32'(u_fv.dispatched[p]);
        overflows[p] += 32'(u_fv.expect_overflow[p]);
        longest_waits[p] += 32'(u_fv.dispatched[p] && u_fv.age_q[p] == u_fv.longest[p]);
      end
      tests += 32'(u_fv.expect_test);
    end
  end

  // SEQUENCE

  initial begin
    int untriggered;
    rst_n = 1'b0;
    req_valid = '0;
    tests = 0;
    for (int p = 0; p < NumPorts; p++) begin
      dispatches[p] = 0;
      overflows[p] = 0;
      longest_waits[p] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    untriggered = -1;
    for (int p = 0; p < NumPorts; p++) begin
      $display("port %0d: %0d dispatches, %0d overflows, %0d at the longest wait", p,
               dispatches[p], overflows[p], longest_waits[p]);
      if (untriggered < 0 && (dispatches[p] == 0 || overflows[p] == 0 || longest_waits[p] == 0))
        untriggered = p;
    end

    // A $finish under Verilator lets the process run on to its next wait, so it comes last
    if (untriggered >= 0) begin
      $display("TEST FAILED: port %0d left a property untriggered", untriggered);
    end else if (tests == 0) begin
      $display("TEST FAILED: no test lookup taken");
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
